#!/usr/bin/env python3
import os
import pathlib
import re
import signal
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import prepare  # noqa: E402
import strip_assertions  # noqa: E402

TIMEOUT_S = 1800


def main():
    build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/formal/planted")
    only = set(sys.argv[2:])
    rows = []
    for line in pathlib.Path("dv/formal/planted_faults.tsv").read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 5:
            sys.exit(f"planted_faults.tsv: expected five fields in: {line}")
        rows.append(fields)

    results = []
    for fault_id, unit_task, fault_file, original, replacement in rows:
        if only and fault_id not in only:
            continue
        # A unit may name its proof task after a colon, for example crossing:prove_ensemble1
        unit, _, task = unit_task.partition(":")
        work = build / fault_id
        fault_dir = work / "fault"
        fault_dir.mkdir(parents=True, exist_ok=True)
        # An RTL file is read without its assertions, a proof harness as it is
        in_rtl = fault_file.startswith("rtl/")
        text = pathlib.Path(fault_file).read_text()
        if in_rtl:
            text = strip_assertions.strip(text, fault_file)
        if text.count(original) != 1:
            results.append((fault_id, "not applied", "original text not found exactly once"))
            continue
        name = pathlib.Path(fault_file).name
        copy = fault_dir / name
        copy.write_text(text.replace(original, replacement))

        stock_sby = pathlib.Path(f"dv/formal/{unit}/{unit}.sby")
        stock_text = stock_sby.read_text()
        if in_rtl and name not in prepare.stripped_names(stock_text):
            results.append((fault_id, "not applied", f"{name} is not read by {unit}.sby"))
            continue
        if not in_rtl and not re.search(r"^" + re.escape(fault_file) + r"\s*$", stock_text, re.M):
            results.append((fault_id, "not applied", f"{fault_file} is not read by {unit}.sby"))
            continue
        sby_file = prepare.prepare(stock_sby, work, {name: copy} if in_rtl else {})
        if not in_rtl:
            sby_file.write_text(re.sub(r"^" + re.escape(fault_file) + r"\s*$", str(copy),
                                       sby_file.read_text(), flags=re.M))
        # The verdict needs no waveform, and the crossing proof wrote its induction trace for
        # more than 15 minutes after the failure was known, so traces stay off. An abc engine
        # names the failed assertion only from a replayed trace, so those proofs keep the trace
        # and have it written by simulating the witness, which takes seconds.
        sby_text = sby_file.read_text()
        engines = re.search(r"^\[engines\]\n(.*?)\n\n", sby_text, re.M | re.S)
        uses_abc = engines and re.search(r"^(\S+:\s*)?abc\s", engines.group(1), re.M)
        trace_option = "vcd_sim on" if uses_abc else "vcd off"
        if not re.search(r"^vcd(_sim)?\s", sby_text, re.M):
            sby_file.write_text(sby_text.replace("[options]\n", f"[options]\n{trace_option}\n", 1))

        # The first task that is not the cover run is the proof (prove, or bmc for a bound)
        tasks = re.search(r"^\[tasks\]\n(.*?)\n\n", sby_file.read_text(), re.M | re.S)
        names = [t.strip() for t in tasks.group(1).splitlines() if t.strip()] if tasks else []
        proofs = [t for t in names if t != "cover"]
        if task:
            proofs = [t for t in proofs if t.split()[0] == task]
        if not proofs:
            results.append((fault_id, "not applied", f"no proof task {task} in {unit}.sby"))
            continue
        proof = proofs[0].split()[0]
        # A task that expects a failure, such as a reach check of a bound, catches the bug by
        # passing: its assumptions could not be met to the last step
        expects_fail = re.search(r"^(" + re.escape(proof) + r":\s*)?expect\s+fail\s*$",
                                 sby_file.read_text(), re.M)
        command = ["sby", "-f", "-d", str(work / "run"), str(sby_file), proof]
        # The proof runs in a session of its own, so a time-out also stops its solver processes
        run = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
                               start_new_session=True)
        try:
            log, _ = run.communicate(timeout=TIMEOUT_S)
        except subprocess.TimeoutExpired:
            os.killpg(run.pid, signal.SIGKILL)
            run.communicate()
            results.append((fault_id, "time-out", f"no verdict after {TIMEOUT_S} s"))
            continue
        # A counterexample (FAIL) or an induction failure (UNKNOWN) on a named assertion
        # catches the bug. A pass misses it, and an error or a time-out is no verdict.
        done = re.search(r"DONE \((\w+)", log)
        status = done.group(1) if done else "no status"
        failed = sorted(set(re.findall(r"failed assertion \S+ at (\S+)", log)))
        if expects_fail:
            if status == "PASS":
                results.append((fault_id, "caught", "PASS: the bound is not reached"))
            elif status == "FAIL" and failed:
                results.append((fault_id, "missed", "bound reached: " + ", ".join(failed[:3])))
            else:
                results.append((fault_id, "error", status))
        elif status in ("FAIL", "UNKNOWN") and failed:
            results.append((fault_id, "caught", f"{status}: " + ", ".join(failed[:3])))
        elif status == "PASS":
            results.append((fault_id, "missed", "proof passed"))
        else:
            results.append((fault_id, "error", status))

    width = max(len(r[0]) for r in results) if results else 0
    for fault_id, verdict, detail in results:
        print(f"{fault_id:<{width}}  {verdict:<11}  {detail}")
    caught = sum(1 for r in results if r[1] == "caught")
    print(f"{caught} of {len(results)} planted bugs caught")
    return 0 if results and caught == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
