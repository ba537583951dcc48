#!/usr/bin/env python3

import argparse
import sys

import numpy as np

PHI_COLS = 32
ET_LSB_GEV = 0.5
MET_LSB_GEV = 0.125
MET_MAX_GEV = 65535 * MET_LSB_GEV
PHI_STEP = 2.0 * np.pi / 256.0
MET_FLOOR_GEV = 20.0
MAG_LIMIT = 0.01
PHI_LIMIT_STEPS = 1.0


def read_dump(path):
    rows = []
    try:
        dump = open(path, encoding="ascii")
    except OSError as error:
        sys.exit(f"{path}: cannot read: {error.strerror}")
    with dump:
        for number, line in enumerate(dump, start=1):
            fields = line.split()
            if len(fields) != PHI_COLS + 3:
                sys.exit(f"{path}:{number}: expected {PHI_COLS + 3} fields, found {len(fields)}")
            try:
                rows.append([int(field) for field in fields])
            except ValueError:
                sys.exit(f"{path}:{number}: unparsed line")
    if not rows:
        sys.exit(f"{path}: no crossings")
    return np.array(rows, dtype=np.int64)


def main():
    parser = argparse.ArgumentParser(
        description="Compare the missing ET of the energy-sum testbench with NumPy double precision.")
    parser.add_argument("dump", help="file written by the testbench under +met_dump")
    args = parser.parse_args()

    rows = read_dump(args.dump)
    tags = rows[:, 0]
    columns = rows[:, 1 : PHI_COLS + 1].astype(np.float64) * ET_LSB_GEV
    met_rtl = rows[:, PHI_COLS + 1] * MET_LSB_GEV
    phi_rtl = rows[:, PHI_COLS + 2] * PHI_STEP

    centres = (np.arange(PHI_COLS) + 0.5) * 2.0 * np.pi / PHI_COLS
    ex = columns @ np.cos(centres)
    ey = columns @ np.sin(centres)
    met_true = np.hypot(ex, ey)
    phi_true = np.arctan2(-ey, -ex)

    judged = (met_true >= MET_FLOOR_GEV) & (met_true < MET_MAX_GEV)
    out_of_range = int(np.count_nonzero(met_true >= MET_MAX_GEV))
    if not np.any(judged):
        sys.exit("no crossing with missing ET in the judged range")

    mag_error = np.abs(met_rtl - met_true) / np.where(judged, met_true, 1.0)
    phi_error = np.abs(np.angle(np.exp(1j * (phi_rtl - phi_true)))) / PHI_STEP
    mag_error[~judged] = 0.0
    phi_error[~judged] = 0.0

    worst_mag = int(np.argmax(mag_error))
    worst_phi = int(np.argmax(phi_error))
    print(f"crossings read: {len(rows)}, judged at {MET_FLOOR_GEV:.0f} GeV and above: "
          f"{int(np.count_nonzero(judged))}, above the 16-bit range: {out_of_range}")
    print(f"worst magnitude error: {100.0 * mag_error[worst_mag]:.4f} % "
          f"(tag {tags[worst_mag]}, true {met_true[worst_mag]:.4f} GeV, "
          f"RTL {met_rtl[worst_mag]:.3f} GeV)")
    print(f"worst phi error: {phi_error[worst_phi]:.4f} steps "
          f"(tag {tags[worst_phi]}, true {phi_true[worst_phi]:.5f} rad, "
          f"RTL {phi_rtl[worst_phi]:.5f} rad)")

    failed = False
    if mag_error[worst_mag] > MAG_LIMIT:
        print(f"FAIL: magnitude error above {100.0 * MAG_LIMIT:.0f} %")
        failed = True
    if phi_error[worst_phi] > PHI_LIMIT_STEPS:
        print(f"FAIL: phi error above {PHI_LIMIT_STEPS:.0f} step")
        failed = True
    if failed:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
