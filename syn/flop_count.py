#!/usr/bin/env python3
# A netlist that merged the copies of a bit, or folded their vote, is still equal to the RTL, so
# this count is the check that every copy survived synthesis. Flops are the cells that the Liberty
# files model with an ff or latch group, and the copies of a bit are matched by name.
import argparse
import gzip
import re
import sys
from collections import defaultdict

CELL_GROUP = re.compile(r'^\s*cell\s*\(\s*"?([^")\s]+)"?\s*\)')
STATE_GROUP = re.compile(r"^\s*(ff|latch|ff_bank|latch_bank)\s*\(")
MODULE = re.compile(r"^\s*module\s+(\\\S+|[\w$]+)")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "endmodule", "reg", "supply0", "supply1"}


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


def sequential_cells(libraries):
    cells = set()
    for path in libraries:
        current = None
        with open_text(path) as lib:
            for line in lib:
                found = CELL_GROUP.match(line)
                if found:
                    current = found.group(1)
                elif current and STATE_GROUP.match(line):
                    cells.add(current)
    return cells


def read_netlist(path):
    """Instances of every module: a list of (cell or module, instance name)."""
    modules = defaultdict(list)
    current = None
    with open(path) as netlist:
        for line in netlist:
            found = MODULE.match(line)
            if found:
                current = found.group(1)
                continue
            if current is None:
                continue
            found = INSTANCE.match(line)
            if found and found.group(1) not in KEYWORDS:
                name = found.group(2)
                modules[current].append((found.group(1), name[1:] if name.startswith("\\") else name))
    return modules


def flops_below(modules, module, seq, prefix=""):
    """Hierarchical names of every flop under a module."""
    for kind, name in modules[module]:
        if kind in seq:
            yield prefix + name
        elif kind in modules:
            yield from flops_below(modules, kind, seq, prefix + name + "/")


def main():
    parser = argparse.ArgumentParser(description="flop count of a module with the copies of its triplicated bits")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True, help="module name; variants module$... count alike")
    parser.add_argument("--lib", action="append", required=True, help="Liberty file, given once a file")
    parser.add_argument("--copy", action="append", required=True,
                        help="regular expression of a copy's name, with one group (?P<copy>...) for the index")
    parser.add_argument("--bits", type=int, required=True, help="triplicated bits, each needing three copies")
    args = parser.parse_args()

    seq = sequential_cells(args.lib)
    if not seq:
        sys.exit("flop count: no flop cell in the Liberty files")
    modules = read_netlist(args.netlist)
    names = sorted(m for m in modules if m == args.module or m.startswith(args.module + "$")
                   or m.startswith(args.module + "__"))
    if not names:
        print(f"FAIL flops: module {args.module} not in {args.netlist}")
        sys.exit(1)
    patterns = [re.compile(p) for p in args.copy]

    failed = False
    for module in names:
        copies = defaultdict(set)
        per_copy = defaultdict(int)
        total = 0
        for name in flops_below(modules, module, seq):
            total += 1
            for pattern in patterns:
                found = pattern.search(name)
                if found:
                    copy = found.group("copy")
                    # The cell kind that synthesis adds after the register name ($_DFF_...) is left out
                    bit = re.sub(r"\$_[A-Z0-9_]+_?$", "", name[:found.start("copy")] + "*" + name[found.end("copy"):])
                    copies[bit].add(copy)
                    per_copy[copy] += 1
                    break
        triples = sum(1 for held in copies.values() if len(held) == 3)
        incomplete = [bit for bit, held in copies.items() if len(held) != 3]
        rest = total - sum(per_copy.values())
        ok = not incomplete and triples >= args.bits and set(per_copy) == {"0", "1", "2"}
        failed = failed or not ok
        counts = " ".join(f"copy{c} {per_copy[c]}" for c in sorted(per_copy))
        print(f"{'PASS' if ok else 'FAIL'} flops {module} total {total} {counts} triples {triples} "
              f"expected_triples {args.bits} incomplete {len(incomplete)} rest {rest} "
              f"lowest_allowed {3 * args.bits + rest}")
        for bit in sorted(incomplete)[:20]:
            print(f"incomplete {bit} copies {','.join(sorted(copies[bit]))}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
