"""Fixed-point against floating-point study"""

import csv
import os
import time

from common import add_counts, crossing, report, run_tasks, study_parser

from hnlmodel import QUANT_GAIN, default_profile

TARGET_DB = 0.25


def measure(profile, gain, grid, chain_length, batch, batches, workers, label):
    modes = [("fixed", False, None), ("float", False, None)]
    tasks = [(profile, chain_length, batch, ebn0, f"study-fixed/{ebn0:.2f}/{index}", gain, modes)
             for ebn0 in grid for index in range(batches)]
    results = run_tasks(tasks, workers)
    rows = []
    for point, ebn0 in enumerate(grid):
        chunk = results[point * batches:(point + 1) * batches]
        fixed = add_counts([r[0] for r in chunk])
        floating = add_counts([r[1] for r in chunk])
        rows.append((ebn0, fixed["bit_errors"] / fixed["bits"], floating["bit_errors"] / floating["bits"],
                     fixed["bits"], fixed["bit_errors"], floating["bit_errors"]))
        print(f"  {label} {ebn0:.2f} dB: fixed BER {rows[-1][1]:.3e}, float BER {rows[-1][2]:.3e} "
              f"({fixed['bits']} bits)", flush=True)
    fixed_db = crossing([(r[0], r[1]) for r in rows])
    float_db = crossing([(r[0], r[2]) for r in rows])
    return rows, fixed_db, float_db


def main():
    parser = study_parser("BER of the fixed-point and floating-point decoders.")
    parser.add_argument("--batches", type=int, default=8, help="tasks per Eb/N0 point")
    parser.add_argument("--gain", type=float, default=QUANT_GAIN)
    parser.add_argument("--grid", default="2.6,2.8,3.0,3.2,3.4,3.6")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    profile = default_profile()
    grid = [float(x) for x in args.grid.split(",")]
    print(f"study-fixed: default profile, offset {profile.offset}, scale {profile.scale}/16, "
          f"gain {args.gain}, {args.chain * args.batch * args.batches} blocks per point", flush=True)
    start = time.time()
    rows, fixed_db, float_db = measure(profile, args.gain, grid, args.chain, args.batch, args.batches,
                                       args.workers, "default")

    # write the curve and the summary
    with open(os.path.join(args.out, "study_fixed.csv"), "w", newline="") as out:
        writer = csv.writer(out)
        writer.writerow(["ebn0_db", "ber_fixed", "ber_float", "bits", "errors_fixed", "errors_float"])
        writer.writerows(rows)
    if fixed_db is None or float_db is None:
        raise SystemExit("study-fixed: MISS, BER 1e-3 not crossed on the grid")
    gap = fixed_db - float_db
    verdict = "PASS" if abs(gap) <= TARGET_DB else "MISS"
    summary = (f"study-fixed: BER 1e-3 at {fixed_db:.3f} dB fixed, {float_db:.3f} dB float, "
               f"gap {gap:+.3f} dB against {TARGET_DB} dB: {verdict} "
               f"(gain {args.gain}, offset {profile.offset}, scale {profile.scale}/16, "
               f"{time.time() - start:.0f} s)")
    report(summary, os.path.join(args.out, "study_fixed.txt"), verdict)


if __name__ == "__main__":
    main()
