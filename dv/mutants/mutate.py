#!/usr/bin/env python3
"""Candidate lines and one-line faults for the mutation table."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.sh applies to a "
    "copy of the tree under build/mutants/, never to the product."
)
COLUMNS = ["id", "file", "line", "kind", "operator", "old", "new", "test"]

# Files left out of the draw
PACKAGES = re.compile(r"_pkg\.sv$")
GENERATED = ("rtl/mzg_recip_table.sv",)

CONTROL_WORDS = {
    "state", "valid", "enable", "en", "count", "cnt", "busy", "pending", "lock", "locked", "seal",
    "sealed", "armed", "running", "run", "phase", "ptr", "active", "fire", "fired", "sticky", "flag",
    "slot", "flush", "flushed", "ready", "accept", "allowed", "arm", "cancel", "swap", "select", "split",
    "first", "last", "named", "request", "err", "overflow", "mask", "take", "pass",
}
# Lint sinks gather unread bits for the unused-signal check and drive nothing
LINT_SINK = re.compile(r"^(unused|lint)(_\w*)?$")
COMPARE = re.compile(r"(==|!=|<=|>=|(?<![<>=])<(?![<=])|(?<![<>=-])>(?![>=]))")
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|localparam|parameter|typedef|module|endmodule"
    r"|import|genvar|function|endfunction|task|endtask|package|endpackage|\)|#\(|`)"
)
CHECK_WORDS = re.compile(r"(assert|assume|cover|property|\$past|\$rose|\$fell|\$stable|\$fatal|\$error"
                         r"|\$info|\$warning|\$display|\$isunknown|\|->|\|=>|##|disable iff)")
OPERATORS = ("invert", "equality", "constant", "operator", "stick")
# From either heading to endmodule the lines drive only the module's own assertions
CHECK_SECTION = re.compile(r"^\s*//\s*ASSERTION(S| STATE)\s*$")
# One item of a concatenation written one item a line, such as a status bit
ITEM = re.compile(r"^(\s*)([A-Za-z_]\w*)(\[\d+\])?(\s*,?)\s*$")


def code_part(text):
    return text.split("//")[0].rstrip()


def listed_rtl(root, path):
    """RTL files of a file list, with the lists it includes by -f."""
    files = []
    with open(os.path.join(root, path)) as src:
        for line in src:
            word = line.strip()
            if word.startswith("-f "):
                files += listed_rtl(root, word[3:].strip())
            elif word.startswith("rtl/"):
                files.append(word)
    return list(dict.fromkeys(files))


def unit_tests(root):
    """Unit bench of every RTL file: the smallest bench whose tb.f lists it."""
    owner = {}
    benches = []
    for path in sorted(glob.glob(os.path.join(root, "dv/unit/*/tb.f"))):
        name = os.path.basename(os.path.dirname(path))
        files = listed_rtl(root, os.path.relpath(path, root))
        benches.append((len(files), name, files))
    for _, name, files in sorted(benches):
        for f in files:
            owner.setdefault(f, f"unit-{name}")
    return owner


# OPERATORS
def _matching_paren(text, start):
    depth = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def op_invert(text):
    m = re.search(r"\bif\s*\(", text)
    if not m:
        return None
    open_at = m.end() - 1
    close_at = _matching_paren(text, open_at)
    if close_at < 0:
        return None
    inner = text[open_at + 1 : close_at]
    return text[: open_at + 1] + "!(" + inner + ")" + text[close_at:]


def op_equality(text):
    code = code_part(text)
    m = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not m:
        return None
    swapped = "!=" if m.group(1) == "==" else "=="
    return text[: m.start()] + swapped + text[m.end() :]


def _outside_brackets(code, pos):
    return code[:pos].count("[") == code[:pos].count("]")


def op_constant(text):
    code = code_part(text)
    for m in re.finditer(r"(\d+)'([dDhH])([0-9a-fA-F_]+)|(?<![\w'.$])(\d+)(?![\w'.])", code):
        if not _outside_brackets(code, m.start()):
            continue
        if m.group(4) is not None:
            value = int(m.group(4)) + 1
            new = str(value)
        else:
            base = 16 if m.group(2) in "hH" else 10
            value = int(m.group(3).replace("_", ""), base) + 1
            if value >= 1 << int(m.group(1)):
                continue
            digits = format(value, "x") if base == 16 else str(value)
            new = f"{m.group(1)}'{m.group(2)}{digits}"
        return text[: m.start()] + new + text[m.end() :]
    return None


SWAPS = [
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=\s)>=(?=\s)", ">"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<=\s)\^(?=\s)", "&"),
]


def op_operator(text):
    code = code_part(text)
    best = None
    for pattern, replacement in SWAPS:
        m = re.search(pattern, code)
        if m and _outside_brackets(code, m.start()) and (best is None or m.start() < best[0].start()):
            best = (m, replacement)
    if best is None:
        return None
    m, replacement = best
    return text[: m.start()] + replacement + text[m.end() :]


def op_stick(text, enums=None, bits=None):
    code = code_part(text)
    item = ITEM.match(code)
    if item and bits and bits(item.group(2), item.group(3) is not None):
        return item.group(1) + "1'b0" + item.group(4) + text[len(code) :]
    m = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]: +\-*]+?\s*(?:<=|=)\s*)(.+);\s*$", code)
    if not m or re.search(r"\b(if|for|case|return)\b", m.group(1)):
        return None
    value = m.group(2).strip()
    members = enums(m.group(1)) if enums else None
    if members:
        # An enum takes only its own members, so the fault holds another one
        stuck = members[(members.index(value) + 1) % len(members)] if value in members else members[0]
    else:
        stuck = "'1" if value in ("'0", "1'b0", "'b0") else "'0"
    return m.group(1) + stuck + ";" + text[len(code) :]


APPLY = {
    "invert": op_invert,
    "equality": op_equality,
    "constant": op_constant,
    "operator": op_operator,
    "stick": op_stick,
}


def mutate(text, start, enums=None, bits=None):
    """First operator from position start of the fixed list that changes the line."""
    for step in range(len(OPERATORS)):
        name = OPERATORS[(start + step) % len(OPERATORS)]
        new = op_stick(text, enums, bits) if name == "stick" else APPLY[name](text)
        if new is not None and new != text:
            return name, new
    return None, None


# ENUM TYPES
ENUM = re.compile(r"typedef\s+enum\b[^{]*\{(.*?)\}\s*(\w+)\s*;", re.S)


def enum_lookup(root, path):
    """Members of the enum type of an assignment's target, or None, for the lines of path."""
    sources = [os.path.join(root, path)] + sorted(glob.glob(os.path.join(root, "rtl/*_pkg.sv")))
    text = ""
    for source in sources:
        with open(source) as src:
            text += "\n".join(code_part(line) for line in src.read().split("\n")) + "\n"
    types = {}
    for m in ENUM.finditer(text):
        names = [item.split("=")[0].strip() for item in m.group(1).split(",")]
        types[m.group(2)] = [name for name in names if name]
    declared = {}
    for m in re.finditer(r"\b(" + "|".join(map(re.escape, types)) + r")\b\s*(?:\[[^\]]*\]\s*)*([^;()=]*);",
                         text) if types else []:
        for name in re.findall(r"\b([A-Za-z_]\w*)\b", re.sub(r"\[[^\]]*\]", "", m.group(2))):
            declared.setdefault(name, types[m.group(1)])

    def lookup(left):
        target = re.sub(r"^\s*assign\s+", "", left.split("<=")[0].split("=")[0])
        target = re.sub(r"\[[^\]]*\]", "", target).strip()
        parts = target.split(".")
        return declared.get(parts[-1]) if len(parts) > 1 else declared.get(parts[0])

    return lookup


# ONE-BIT SIGNALS
def bit_lookup(root, path):
    """Whether a name of path, alone or with one constant index, is a single bit."""
    vectors = set()
    scalars = set()
    with open(os.path.join(root, path)) as src:
        for line in src:
            m = re.match(r"^\s*(?:(?:input|output|inout)\s+)?(?:logic|wire|bit|reg)\s+(\[[^\]]*\]\s*)?(\w+)\s*[,;)]?\s*$",
                         code_part(line))
            if m:
                (vectors if m.group(1) else scalars).add(m.group(2))

    def lookup(name, indexed):
        return name in (vectors if indexed else scalars)

    return lookup


# CANDIDATE LINES
def changed_lines(root, path, revision):
    """Line numbers of path that are new or changed since revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], cwd=root, check=True,
                          capture_output=True, text=True).stdout
    numbers = set()
    for m in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start = int(m.group(1))
        count = 1 if m.group(2) is None else int(m.group(2))
        numbers.update(range(start, start + count))
    return numbers


def line_kind(code, lhs, block_line, registered):
    """control or datapath for the first line of a statement, or sink for a lint sink."""
    if lhs is None:
        branch = re.match(r"^\s*(end\s+)?(else\s+)?(if|case)\s*\(", code)
        return "control" if block_line and branch else "datapath"
    target = lhs.group(1)
    if LINT_SINK.match(re.sub(r"\[[^\]]*\]", "", target).split(".")[0]):
        return "sink"
    right = code[lhs.end():]
    words = set(re.split(r"[_.\[\]]+", target.lower()))
    counter = block_line and registered and re.match(r"\s*" + re.escape(target) + r"\s*[+-]", right)
    # A mux whose select is a compare steers the data, so its line is control
    compare_select = "?" in right and COMPARE.search(right.split("?")[0])
    if words & CONTROL_WORDS or counter or compare_select:
        return "control"
    return "datapath"


def parse_ranges(picks):
    """Line ranges per file from FILE:FIRST-LAST or FILE:LINE arguments."""
    ranges = {}
    for pick in picks or []:
        path, span = pick.rsplit(":", 1)
        first, _, last = span.partition("-")
        ranges.setdefault(path, []).append((int(first), int(last or first)))
    return ranges


def candidates(root, patterns=None, since=None, ranges=None):
    owner = unit_tests(root)
    rows = []
    for path in sorted(owner):
        if PACKAGES.search(path) or path in GENERATED:
            continue
        if patterns and not any(fnmatch.fnmatch(path, pattern) for pattern in patterns):
            continue
        if ranges and path not in ranges:
            continue
        with open(os.path.join(root, path)) as src:
            lines = src.read().split("\n")
        changed = changed_lines(root, path, since) if since else None
        enums = enum_lookup(root, path)
        bits = bit_lookup(root, path)
        in_checks = False
        in_block = False
        registered = False
        depth = 0
        in_check = False
        carried = None  # kind of a statement that goes on to the next line, or "sink"
        for number, text in enumerate(lines, 1):
            code = code_part(text)
            stripped = code.strip()
            if CHECK_SECTION.match(text):
                in_checks = True
            elif re.match(r"^\s*endmodule\b", code):
                in_checks = False
            if in_checks:
                continue
            if in_check:
                if ";" in code:
                    in_check = False
                continue
            if CHECK_WORDS.search(code):
                if ";" not in code:
                    in_check = True
                continue
            if re.match(r"^\s*always_(ff|comb)\b", code):
                in_block = True
                registered = "always_ff" in code
                depth = 0
            if in_block:
                depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            block_line = in_block
            if in_block and depth <= 0 and not re.match(r"^\s*always_(ff|comb)\b.*\bbegin\b", code):
                in_block = False
            if not stripped:
                continue
            statement = carried
            lhs = re.match(r"^\s*(?:assign\s+)?([\w.\[\]]+)\s*(<=|=)(?!=)", code)
            if statement is None:
                statement = line_kind(code, lhs, block_line, registered)
            carried = statement if (statement is not None and not stripped.endswith(";")
                                    and (lhs or carried is not None)) else None
            if statement == "sink" or DECLARATION.match(code) or "\t" in text:
                continue
            if mutate(text, 0, enums, bits)[0] is None:
                continue
            if changed is not None and number not in changed:
                continue
            if ranges and not any(first <= number <= last for first, last in ranges[path]):
                continue
            rows.append((path, number, statement, owner[path]))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    lines_cmd = sub.add_parser("lines", help="list candidate lines as file:line per kind")
    lines_cmd.add_argument("kind", choices=["control", "datapath"])
    lines_cmd.add_argument("--files", nargs="+", metavar="PATTERN",
                           help="draw only from RTL files matching these patterns, such as 'rtl/mzg_monitor*.sv'")
    lines_cmd.add_argument("--since", metavar="REVISION",
                           help="draw only lines that are new or changed since this git revision")
    lines_cmd.add_argument("--lines", nargs="+", metavar="FILE:FIRST-LAST",
                           help="draw only from these line ranges, such as rtl/mzg_regfile.sv:578-614")
    table_cmd = sub.add_parser("table", help="append rows for drawn file:line picks read on stdin")
    table_cmd.add_argument("table")
    table_cmd.add_argument("--kind", required=True)
    table_cmd.add_argument("--count", type=int, required=True)
    args = parser.parse_args()
    root = os.getcwd()

    if args.command == "lines":
        picked = candidates(root, args.files, args.since, parse_ranges(args.lines))
        if (args.files or args.lines) and not picked:
            print(f"no candidate lines in {' '.join((args.files or []) + (args.lines or []))}", file=sys.stderr)
            return 1
        for path, number, kind, _ in picked:
            if kind == args.kind:
                print(f"{path}:{number}")
        return 0

    owner = unit_tests(root)
    existing = []
    if os.path.exists(args.table):
        with open(args.table) as src:
            existing = [line.rstrip("\n").split("\t") for line in src if not line.startswith(("#", "id\t"))]
    # A line is drawn once: by its number, or by its text where it moved since its row was drawn
    used = {(row[1], int(row[2])) for row in existing}
    used_text = {(row[1], row[5]) for row in existing}
    next_id = 1 + max((int(row[0][1:]) for row in existing), default=0)
    # Rows that left the table stay drawn, so a later draw never picks their lines again
    removed = os.path.join(os.path.dirname(args.table), "removed.tsv")
    if os.path.exists(removed):
        with open(removed) as src:
            gone = [line.rstrip("\n").split("\t") for line in src if not line.startswith(("#", "id\t"))]
        used |= {(row[1], int(row[2])) for row in gone}
        used_text |= {(row[1], row[5]) for row in gone}
        next_id = max(next_id, 1 + max((int(row[0][1:]) for row in gone), default=0))
    added = []
    for pick in sys.stdin:
        if len(added) == args.count:
            break
        path, number = pick.strip().rsplit(":", 1)
        number = int(number)
        with open(os.path.join(root, path)) as src:
            text = src.read().split("\n")[number - 1]
        if (path, number) in used or (path, text.strip()) in used_text:
            continue
        operator, new = mutate(text, next_id + len(added), enum_lookup(root, path), bit_lookup(root, path))
        if operator is None:
            continue
        added.append(
            [f"m{next_id + len(added):02d}", path, str(number), args.kind, operator, text.strip(), new.strip(),
             owner[path]]
        )
    if len(added) < args.count:
        print(f"only {len(added)} {args.kind} lines left to draw", file=sys.stderr)
        return 1
    fresh = not os.path.exists(args.table)
    with open(args.table, "a") as out:
        if fresh:
            out.write(HEADER + "\n")
            out.write("\t".join(COLUMNS) + "\n")
        for row in added:
            out.write("\t".join(row) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
