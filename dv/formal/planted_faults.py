#!/usr/bin/env python3
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import strip_assertions  # noqa: E402

TIMEOUT_S = 600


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
    for fault_id, unit, rtl_file, original, replacement in rows:
        if only and fault_id not in only:
            continue
        work = build / fault_id
        rtl_dir = work / "rtl"
        rtl_dir.mkdir(parents=True, exist_ok=True)
        text = strip_assertions.strip(pathlib.Path(rtl_file).read_text(), rtl_file)
        if text.count(original) != 1:
            results.append((fault_id, "not applied", "original text not found exactly once"))
            continue
        copy = rtl_dir / pathlib.Path(rtl_file).name
        copy.write_text(text.replace(original, replacement))

        sby_text = pathlib.Path(f"dv/formal/{unit}/{unit}.sby").read_text()
        stock = f"build/formal/rtl/{pathlib.Path(rtl_file).name}"
        if stock not in sby_text:
            results.append((fault_id, "not applied", f"{stock} not in {unit}.sby"))
            continue
        sby_text = sby_text.replace(stock, str(copy))
        # Other stripped sources the configuration reads are made here too, so the run does
        # not depend on an earlier proof run
        for other in sorted(set(re.findall(r"build/formal/rtl/(\S+\.sv)", sby_text))):
            helper = rtl_dir / other
            helper.write_text(strip_assertions.strip(pathlib.Path(f"rtl/{other}").read_text(), other))
            sby_text = sby_text.replace(f"build/formal/rtl/{other}", str(helper))
        sby_file = work / f"{unit}.sby"
        sby_file.write_text(sby_text)

        command = ["sby", "-f", "-d", str(work / "run"), str(sby_file), "prove"]
        try:
            run = subprocess.run(command, capture_output=True, text=True, timeout=TIMEOUT_S)
            log = run.stdout
        except subprocess.TimeoutExpired:
            results.append((fault_id, "time-out", f"no verdict after {TIMEOUT_S} s"))
            continue
        # A counterexample (FAIL) or an induction failure (UNKNOWN) on a named assertion
        # catches the bug. A pass misses it, and an error or a time-out is no verdict.
        done = re.search(r"DONE \((\w+)", log)
        status = done.group(1) if done else "no status"
        failed = sorted(set(re.findall(r"failed assertion \S+ at (\S+)", log)))
        if status in ("FAIL", "UNKNOWN") and failed:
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
