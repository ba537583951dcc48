#!/usr/bin/env python3
"""Cluster, jet and total ET under pileup with and without the offsets, and N against the pileup.

Usage: pileup_report.py TABLE TOWERS TRUTH DUMP...

TABLE is the offset table the runs wrote, TOWERS and TRUTH come from pileup_gen.py crossings,
and each DUMP is one run of the pileup_study test. Every frame is checked first: its CRC
against its crossing number, its flags, and N, the bin, the 3x3 ET of each cluster, the jet
ET and the total ET against the values the rules give for the file's towers. ETs are printed
in GeV, at 0.5 GeV a count.
"""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pileup_gen as gen  # noqa: E402

GEV_PER_COUNT = 0.5
WORDS = 9
LANES = 3
SAT16 = 65535
JET_HALF = gen.JET_HALF
STRIP = 3


def frame_crc(crossing, words):
    """CRC-16 0x1021 from 0xFFFF over the crossing number, words 0 to 7 and word 8 bits 15:0."""
    message = (crossing & 0xFFF).to_bytes(2, "big")
    message += b"".join(w.to_bytes(4, "big") for w in words[:8])
    message += (words[8] & 0xFFFF).to_bytes(2, "big")
    crc = 0xFFFF
    for byte in message:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else crc << 1
            crc &= 0xFFFF
    return crc


def read_towers(path):
    with open(path) as towers:
        lines = towers.read().split("\n")
    count = int(lines[0])
    raw = np.zeros((count, gen.ROWS, gen.COLUMNS), dtype=np.int64)
    for n in range(count):
        fields = lines[1 + n].split()
        if len(fields) != 1 + gen.ROWS * gen.COLUMNS or int(fields[0]) != n:
            sys.exit(f"{path}: unparsed crossing {n}")
        raw[n] = np.array([int(f, 16) & 0x3FF for f in fields[1:]]).reshape(gen.ROWS, gen.COLUMNS)
    return raw


def read_truth(path):
    crossings = {}
    clusters = []
    jets = []
    with open(path) as truth:
        for number, line in enumerate(truth, start=1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "crossing" and len(fields) == 7:
                crossings[int(fields[1])] = (float(fields[2]), *map(int, fields[3:]))
            elif fields[0] in ("cluster", "jet") and len(fields) == 6:
                (clusters if fields[0] == "cluster" else jets).append(tuple(map(int, fields[1:])))
            else:
                sys.exit(f"{path}:{number}: unparsed line '{line.rstrip()}'")
    return crossings, clusters, jets


def read_dump(path):
    header = None
    frames = {}
    with open(path) as dump:
        for number, line in enumerate(dump, start=1):
            fields = line.split()
            if number == 1:
                if len(fields) != 13 or fields[0] != "#":
                    sys.exit(f"{path}: unexpected header '{line.rstrip()}'")
                header = {fields[i]: int(fields[i + 1]) for i in range(1, 13, 2)}
                continue
            if len(fields) != 2 + LANES * WORDS or fields[0] != "frame":
                sys.exit(f"{path}:{number}: unparsed line '{line.rstrip()}'")
            words = [int(f, 16) for f in fields[2:]]
            frames[int(fields[1])] = [words[WORDS * i:WORDS * (i + 1)] for i in range(LANES)]
    if header is None:
        sys.exit(f"{path}: empty dump")
    return header, frames


def corrected(raw, thr, edges, offsets, apply):
    """Calibrated and corrected grid of each crossing, with its N and bin."""
    n = gen.count_towers(raw, thr)
    bins = (np.asarray(edges)[None, :] <= n[:, None]).sum(axis=1)
    grid = gen.calibrate(raw)
    if apply:
        offset = offsets[:, bins].T[:, :, None]
        grid = np.where(grid == gen.CALIB_SATURATED, grid, np.maximum(grid - offset, 0))
    return grid, n, bins


def box(grid, eta, phi, rows, columns):
    """Sum over rows eta+rows[0]..eta+rows[1] and columns likewise, phi wrapping, eta clipped."""
    low = max(eta + rows[0], 0)
    high = min(eta + rows[1], gen.ROWS - 1)
    if low > high:
        return 0
    cols = [(phi + dp) % gen.COLUMNS for dp in range(columns[0], columns[1] + 1)]
    return int(grid[low:high + 1][:, cols].sum())


def jet_value(grid, eta, phi, pu_en):
    window = (-JET_HALF, JET_HALF)
    raw_sum = box(grid, eta, phi, window, window)
    if not pu_en:
        return min(raw_sum, SAT16)
    outer = (JET_HALF + 1, JET_HALF + STRIP)
    inner = (-JET_HALF - STRIP, -JET_HALF - 1)
    strips = [box(grid, eta, phi, outer, window), box(grid, eta, phi, inner, window),
              box(grid, eta, phi, window, outer), box(grid, eta, phi, window, inner)]
    pileup = sum(strips) - max(strips)
    return min(max(raw_sum - pileup, 0), SAT16)


def describe_bins(counts):
    return " ".join(f"{b}:{c}" for b, c in enumerate(counts) if c)


def summary(values):
    values = np.asarray(values, dtype=float) * GEV_PER_COUNT
    return f"{values.mean():7.2f} {values.std():6.2f}"


def main():
    if len(sys.argv) < 5:
        sys.exit(__doc__)
    table_path, towers_path, truth_path = sys.argv[1:4]
    thr, _, edges, offsets, classes = gen.read_table(table_path)
    raw = read_towers(towers_path)
    crossings, clusters, jets = read_truth(truth_path)
    count = raw.shape[0]
    if len(crossings) != count:
        sys.exit(f"{truth_path}: {len(crossings)} crossings, {towers_path} holds {count}")
    density = np.array([crossings[i][0] for i in range(count)])
    densities = sorted(set(density))
    status = 0

    runs = []
    for path in sys.argv[4:]:
        header, frames = read_dump(path)
        lead = header["lead"]
        if header["crossings"] != count or header["tower_thr"] != thr:
            sys.exit(f"{path}: run of {header['crossings']} crossings at threshold {header['tower_thr']}, "
                     f"expected {count} at {thr}")
        grid, n_expected, bin_expected = corrected(raw, thr, edges, offsets, header["offsets"])
        problems = {}

        def problem(kind):
            problems[kind] = problems.get(kind, 0) + 1

        n_seen = np.zeros(count, dtype=np.int64)
        bin_seen = np.zeros(count, dtype=np.int64)
        total = np.zeros(count, dtype=np.int64)
        present = np.zeros(count, dtype=bool)
        for i in range(count):
            tag = lead + i
            if tag not in frames:
                problem("frame missing")
                continue
            lanes = frames[tag]
            present[i] = True
            for lane in range(LANES):
                if lanes[lane][8] >> 16 != frame_crc(tag % header["orbit"], lanes[lane]):
                    problem(f"lane {lane} CRC not that of its crossing")
            flags = lanes[1][6]
            if flags & 0x303:
                problem("unlocked lane, bad frame, invalid bank or tag error flagged")
            n_seen[i] = flags >> 22
            bin_seen[i] = (flags >> 10) & 0x7
            total[i] = lanes[0][6] & 0xFFFF
            if n_seen[i] != n_expected[i]:
                problem("N differs from the towers at or above PU_TOWER_THR")
            if bin_seen[i] != bin_expected[i]:
                problem("bin differs from the edges at or below N")
            if total[i] != min(int(grid[i].sum()), SAT16):
                problem("total ET differs from the corrected towers")

        cluster_diff = {d: [] for d in densities}
        cluster_missed = {d: 0 for d in densities}
        for index, eta, phi, true_et, _ in clusters:
            if not present[index]:
                continue
            objects = frames[lead + index][0][:6] + frames[lead + index][1][:6]
            found = [w for w in objects if w >> 31 and (w >> 16) & 0x1F == eta and (w >> 21) & 0x1F == phi]
            if not found:
                cluster_missed[density[index]] += 1
                continue
            seen = found[0] & 0xFFFF
            if seen != min(box(grid[index], eta, phi, (-1, 1), (-1, 1)), SAT16):
                problem("cluster 3x3 ET differs from the corrected towers")
            cluster_diff[density[index]].append(seen - true_et)

        jet_diff = {d: [] for d in densities}
        jet_missed = {d: 0 for d in densities}
        for index, eta, phi, true_et, _ in jets:
            if not present[index]:
                continue
            sent = frames[lead + index][2][:7]
            found = [w for w in sent if w >> 31 and (w >> 16) & 0x1F == eta and (w >> 21) & 0x1F == phi]
            if not found:
                jet_missed[density[index]] += 1
                continue
            seen = found[0] & 0xFFFF
            if seen != jet_value(grid[index], eta, phi, header["jet_pu_en"]):
                problem("jet ET differs from the corrected towers")
            jet_diff[density[index]].append(seen - true_et)

        if problems:
            status = 1
            for kind, times in sorted(problems.items()):
                print(f"{path}: {kind}: {times} times")
        runs.append({"path": path, "header": header, "n": n_seen, "bin": bin_seen, "total": total,
                     "present": present, "cluster": cluster_diff, "cluster_missed": cluster_missed,
                     "jet": jet_diff, "jet_missed": jet_missed})

    signal_total = np.array([crossings[i][3] for i in range(count)])
    pileup_n = np.array([crossings[i][1] for i in range(count)])
    grid_n = np.array([crossings[i][2] for i in range(count)])
    pileup_bin = (np.asarray(edges)[None, :] <= pileup_n[:, None]).sum(axis=1)

    per = count // len(densities)
    print(f"Pileup study: {count} crossings, {per} a density, one jet and four clusters each, "
          f"PU_TOWER_THR {thr}, edges {' '.join(map(str, edges))}")
    print("Densities in mean raw counts a tower (0.5 GeV a count), calibration factor 1.0")
    print()

    # N against the pileup, from the first run; every run writes the same threshold and edges
    first = runs[0]
    print("N and bin (lane 1 word 6) by density")
    print(f"{'density':>7} {'class N':>8} {'N pileup':>9} {'N seen':>7} {'spread':>6} {'signal':>6}  "
          f"bins of the pileup alone   bins seen")
    for d in densities:
        chosen = (density == d) & first["present"]
        klass = [b for b, c in classes.items() if c[0] == d]
        class_n = f"{classes[klass[0]][1]:8.1f}" if klass else f"{'-':>8}"
        alone = np.bincount(pileup_bin[chosen], minlength=gen.BINS)
        seen = np.bincount(first["bin"][chosen], minlength=gen.BINS)
        print(f"{d:7g} {class_n} {pileup_n[chosen].mean():9.1f} {first['n'][chosen].mean():7.1f} "
              f"{first['n'][chosen].std():6.1f} {(grid_n - pileup_n)[chosen].mean():6.1f}  "
              f"{describe_bins(alone):25} {describe_bins(seen)}")
    for run in runs[1:]:
        if not (np.array_equal(run["n"], first["n"]) and np.array_equal(run["bin"], first["bin"])):
            print(f"{run['path']}: N or bin differs from {first['path']}")
            status = 1
    print()

    def label(run):
        h = run["header"]
        return f"{'table' if h['offsets'] else 'zero':5} {h['jet_pu_en']:5d}"

    print("ET sent less the true ET, GeV: mean and spread over the crossings of a density")
    print(f"{'density':>7} {'offs':5} {'PU_EN':>5} {'clusters':>8} {'missed':>6} {'3x3 ET':>14} "
          f"{'jets':>5} {'missed':>6} {'jet ET':>14} {'total ET':>14}")
    for d in densities:
        for run in runs:
            chosen = (density == d) & run["present"]
            cluster = run["cluster"][d]
            jet = run["jet"][d]
            if not cluster or not jet:
                print(f"{d:7g} {label(run)}  no cluster or no jet found")
                status = 1
                continue
            total = summary((run["total"] - signal_total)[chosen])
            print(f"{d:7g} {label(run)} {len(cluster):8d} {run['cluster_missed'][d]:6d} {summary(cluster)} "
                  f"{len(jet):5d} {run['jet_missed'][d]:6d} {summary(jet)} {total}")
    print()
    print("offs: PU_OFFSET zero or the table; PU_EN: JET_PU_EN. Clusters and jets are matched by the "
          "seed at their centre; a missed one is left out of the figures.")
    sys.exit(status)


if __name__ == "__main__":
    main()
