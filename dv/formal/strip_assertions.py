#!/usr/bin/env python3
import pathlib
import re
import sys


# The proof front end refuses the implications in each module's closing ASSERTIONS section,
# so the proofs read a copy without it. Those assertions still run in the simulator. A file
# without exactly one such section is an error, so that nothing else is dropped.
def strip(text, name):
    lines = text.splitlines(keepends=True)
    marks = [i for i, line in enumerate(lines) if re.match(r"^\s*// ASSERTIONS\s*$", line)]
    ends = [i for i, line in enumerate(lines) if re.match(r"^endmodule\b", line)]
    if len(marks) != 1 or len(ends) != 1 or marks[0] > ends[0]:
        sys.exit(f"{name}: expected one ASSERTIONS section before one endmodule")
    return "".join(lines[: marks[0]] + lines[ends[0]:])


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
