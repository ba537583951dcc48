#!/usr/bin/env python3
"""Jet ET sent against the jet's own ET under pileup, from the jet bench's dump.

Usage: jet_pileup.py DUMP

Each dump line holds the pileup kind and mean in counts per tower, JET_PU_EN, the jet's
centre, its own ET, the ET the unit sent for a jet seeded within one tower of that centre and
whether one was found. ETs are in counts of 0.5 GeV and the table gives GeV.
"""
import sys

import numpy as np

GEV_PER_COUNT = 0.5
EDGE_ROWS = 7  # rows whose strips reach past the grid
ROWS = 24


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    path = sys.argv[1]
    with open(path) as dump:
        header = dump.readline().split()
        if header != ["kind", "mean", "pu_en", "eta", "phi", "own", "sent", "found"]:
            sys.exit(f"{path}: unexpected header {header}")
        rows = []
        for number, line in enumerate(dump, start=2):
            fields = line.split()
            if len(fields) != 8:
                sys.exit(f"{path}:{number}: unparsed line '{line.rstrip()}'")
            rows.append((fields[0], *map(int, fields[1:])))
    if not rows:
        sys.exit(f"{path}: no jets")

    kind = np.array([r[0] for r in rows])
    mean, pu_en, eta, _, own, sent, found = (np.array([r[i] for r in rows]) for i in range(1, 8))
    edge = (eta < EDGE_ROWS) | (eta >= ROWS - EDGE_ROWS)
    diff = (sent - own) * GEV_PER_COUNT

    print(f"jet ET sent less the jet's own ET, GeV ({len(rows)} crossings from {path})")
    print("inside: seed at eta 7 to 16, every strip in the grid; edge: eta 0 to 6 or 17 to 23")
    print()
    print(f"{'pileup':8} {'mean':>4} {'place':7} {'PU_EN':>5} {'jets':>5} {'found':>5} "
          f"{'mean':>8} {'spread':>7} {'min':>7} {'max':>7}")
    status = 0
    for k in ("flat", "random"):
        for m in sorted(set(mean[kind == k])):
            for place, select in (("inside", ~edge), ("edge", edge)):
                for p in (0, 1):
                    chosen = (kind == k) & (mean == m) & select & (pu_en == p)
                    total = int(chosen.sum())
                    if total == 0:
                        continue
                    hits = chosen & (found == 1)
                    count = int(hits.sum())
                    if count == 0:
                        print(f"{k:8} {m:4d} {place:7} {p:5d} {total:5d} {count:5d}  no jet found")
                        status = 1
                        continue
                    d = diff[hits]
                    print(f"{k:8} {m:4d} {place:7} {p:5d} {total:5d} {count:5d} "
                          f"{d.mean():8.2f} {d.std():7.2f} {d.min():7.1f} {d.max():7.1f}")
    missed = int((found == 0).sum())
    print()
    print(f"jets not found within one tower of their centre: {missed} of {len(rows)}, "
          f"left out of the figures")
    sys.exit(status)


if __name__ == "__main__":
    main()
