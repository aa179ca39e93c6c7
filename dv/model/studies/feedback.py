"""Decision feedback study"""

import csv
import os
import time

from common import add_counts, crossing, report, run_tasks, study_parser

from hnlmodel import QUANT_GAIN, default_profile

TARGET_DB = 0.25
MODES = (
    ("feedback fixed", ("fixed", False, {"feedback": 1})),
    ("feedback float", ("float", False, {"feedback": 1})),
    ("definite fixed", ("fixed", False, None)),
)


def main():
    parser = study_parser("BER of decision feedback against definite decoding, and its fixed-point gap.")
    parser.add_argument("--batches", type=int, default=16, help="tasks per Eb/N0 point")
    parser.add_argument("--grid", default="2.4,2.6,2.8,3.0,3.2,3.4")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    profile = default_profile()
    grid = [float(x) for x in args.grid.split(",")]
    blocks = args.chain * args.batch * args.batches
    print(f"study-feedback: default profile, early termination off, offset {profile.offset}, "
          f"scale {profile.scale}/16, {blocks} blocks per point", flush=True)
    start = time.time()

    # decode every mode on the same noise
    modes = [mode for _, mode in MODES]
    tasks = [(profile, args.chain, args.batch, ebn0, f"study-feedback/{ebn0:.2f}/{index}", QUANT_GAIN, modes)
             for ebn0 in grid for index in range(args.batches)]
    results = run_tasks(tasks, args.workers)

    # add up each point
    rows = []
    for point, ebn0 in enumerate(grid):
        chunk = results[point * args.batches:(point + 1) * args.batches]
        totals = [add_counts([r[index] for r in chunk]) for index in range(len(MODES))]
        row = {"ebn0_db": ebn0, "bits": totals[0]["bits"], "blocks": totals[0]["blocks"]}
        for (label, _), total in zip(MODES, totals):
            key = label.replace(" ", "_")
            row[f"errors_{key}"] = total["bit_errors"]
            row[f"ber_{key}"] = total["bit_errors"] / total["bits"]
            row[f"block_errors_{key}"] = total["block_errors"]
        rows.append(row)
        print(f"  {ebn0:.2f} dB: " + ", ".join(
            f"{label} BER {row['ber_' + label.replace(' ', '_')]:.3e}" for label, _ in MODES)
            + f" ({row['bits']} bits)", flush=True)

    # write the curves
    with open(os.path.join(args.out, "study_feedback.csv"), "w", newline="") as out:
        writer = csv.DictWriter(out, fieldnames=list(rows[0]))
        writer.writeheader()
        writer.writerows(rows)

    # find BER 1e-3 in each mode
    points = {}
    for label, _ in MODES:
        key = "ber_" + label.replace(" ", "_")
        points[label] = crossing([(row["ebn0_db"], row[key]) for row in rows])
    missing = [label for label, value in points.items() if value is None]
    if missing:
        raise SystemExit(f"study-feedback: MISS, BER 1e-3 not crossed on the grid by {', '.join(missing)}")
    gap = points["feedback fixed"] - points["feedback float"]
    gain = points["definite fixed"] - points["feedback fixed"]
    verdict = "PASS" if abs(gap) <= TARGET_DB else "MISS"
    better = "feedback" if gain > 0 else "definite decoding"
    summary = (f"study-feedback: BER 1e-3 at {points['feedback fixed']:.3f} dB feedback fixed, "
               f"{points['feedback float']:.3f} dB feedback float, {points['definite fixed']:.3f} dB definite fixed; "
               f"fixed-point gap of feedback {gap:+.3f} dB against {TARGET_DB} dB: {verdict}; "
               f"{better} ahead by {abs(gain):.3f} dB ({blocks} blocks per point, {time.time() - start:.0f} s)")
    report(summary, os.path.join(args.out, "study_feedback.txt"), verdict)


if __name__ == "__main__":
    main()
