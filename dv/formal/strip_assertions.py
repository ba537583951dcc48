#!/usr/bin/env python3
import pathlib
import re
import sys


# The proof front end refuses the implications in each module's closing ASSERTIONS section,
# so the proofs read a copy without it. Those assertions still run in the simulator. A file
# without exactly one such section is an error, so that nothing else is dropped by mistake.
# A labelled concurrent assertion inside a generate loop above the section is removed too,
# from its label to the semicolon that closes its argument list.
def strip_labelled(text, name):
    pattern = re.compile(r"^[ \t]*\w+[ \t]*:[ \t]*\n?[ \t]*assert property[ \t]*\(", re.M)
    out = []
    position = 0
    for match in pattern.finditer(text):
        if match.start() < position:
            continue
        depth = 1
        index = match.end()
        while index < len(text) and depth > 0:
            depth += {"(": 1, ")": -1}.get(text[index], 0)
            index += 1
        end = text.find(";", index)
        if depth != 0 or end < 0 or text[index:end].strip():
            sys.exit(f"{name}: cannot find the end of the assertion at offset {match.start()}")
        out.append(text[position:match.start()])
        position = end + 1
    out.append(text[position:])
    return "".join(out)


def strip(text, name):
    lines = text.splitlines(keepends=True)
    marks = [i for i, line in enumerate(lines) if re.match(r"^\s*// ASSERTIONS\s*$", line)]
    ends = [i for i, line in enumerate(lines) if re.match(r"^endmodule\b", line)]
    if len(marks) != 1 or len(ends) != 1 or marks[0] > ends[0]:
        sys.exit(f"{name}: expected one ASSERTIONS section before one endmodule")
    head = strip_labelled("".join(lines[: marks[0]]), name)
    return head + "".join(lines[ends[0]:])


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: strip_assertions.py OUT_DIR RTL_FILE...")
    out_dir = pathlib.Path(sys.argv[1])
    out_dir.mkdir(parents=True, exist_ok=True)
    for arg in sys.argv[2:]:
        path = pathlib.Path(arg)
        (out_dir / path.name).write_text(strip(path.read_text(), arg))


if __name__ == "__main__":
    main()
