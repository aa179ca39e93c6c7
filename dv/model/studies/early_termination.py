"""Early termination study"""

import argparse
import csv
import os
import time

from common import add_counts, crossing, run_tasks

from hnlmodel import QUANT_GAIN, default_profile

CALLS_TARGET = 0.6 * 24
ERROR_RATIO_TARGET = 1.1
MARGIN_DB = 0.5


def ber_point(profile, grid, chain_length, batch, batches, workers):
    """Eb/N0 of BER 1e-3 for the fixed schedule of the fixed-point decoder."""
    modes = [("fixed", False, None)]
    tasks = [(profile, chain_length, batch, ebn0, f"study-et/ber/{ebn0:.2f}/{index}", QUANT_GAIN, modes)
             for ebn0 in grid for index in range(batches)]
    results = run_tasks(tasks, workers)
    points = []
    for point, ebn0 in enumerate(grid):
        counts = add_counts([r[0] for r in results[point * batches:(point + 1) * batches]])
        points.append((ebn0, counts["bit_errors"] / counts["bits"]))
        print(f"  fixed schedule {ebn0:.2f} dB: BER {points[-1][1]:.3e}", flush=True)
    return crossing(points)


def main():
    parser = argparse.ArgumentParser(description="Calls and block errors with early termination.")
    parser.add_argument("--out", default="build/model")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--chain", type=int, default=50, help="blocks per chain")
    parser.add_argument("--batch", type=int, default=32, help="chains per task")
    parser.add_argument("--batches", type=int, default=60, help="tasks at the operating point")
    parser.add_argument("--ebn0", type=float, default=None, help="BER 1e-3 point, measured when not given")
    parser.add_argument("--grid", default="3.0,3.2,3.4")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    start = time.time()
    profile = default_profile()

    # operating point
    reference = args.ebn0
    if reference is None:
        reference = ber_point(profile, [float(x) for x in args.grid.split(",")], args.chain, args.batch, 4,
                              args.workers)
        if reference is None:
            raise SystemExit("study-et: BER 1e-3 not crossed on the grid")
    ebn0 = reference + MARGIN_DB
    print(f"study-et: fixed schedule BER 1e-3 at {reference:.3f} dB, running at {ebn0:.3f} dB, "
          f"{args.chain * args.batch * args.batches} blocks", flush=True)

    # fixed schedule, every minimum sweep count, and the CRC rule alone, on the same noise
    choices = list(range(1, profile.ih + 1))
    crc_only = [1, 2, 3]
    modes = [("fixed", False, None)] + [("fixed", True, {"min_sweeps": s}) for s in choices]
    modes += [("fixed", True, {"min_sweeps": s}, False) for s in crc_only]
    tasks = [(profile, args.chain, args.batch, ebn0, f"study-et/run/{index}", QUANT_GAIN, modes)
             for index in range(args.batches)]
    results = run_tasks(tasks, args.workers)
    totals = [add_counts([r[mode] for r in results]) for mode in range(len(modes))]
    fixed = totals[0]
    rows = []
    print(f"  fixed schedule: {fixed['calls'] / fixed['blocks']:.2f} calls per block, "
          f"{fixed['block_errors']} block errors, BER {fixed['bit_errors'] / fixed['bits']:.2e}")
    for sweeps, counts in zip(choices, totals[1:1 + len(choices)]):
        calls = counts["calls"] / counts["blocks"]
        ratio = counts["block_errors"] / fixed["block_errors"] if fixed["block_errors"] else float("inf")
        ok = calls <= CALLS_TARGET and counts["block_errors"] <= ERROR_RATIO_TARGET * fixed["block_errors"]
        rows.append((sweeps, calls, counts["block_errors"], fixed["block_errors"], ratio, counts["blocks"], ok))
        print(f"  min sweeps {sweeps}: {calls:.2f} calls per block, {counts['block_errors']} block errors "
              f"({ratio:.2f} x fixed), {'meets' if ok else 'misses'} both targets")
        print(f"    {counts['no_change_stops']} no-change stops, {counts['no_change_wrong']} of them in error, "
              f"{counts['no_change_lost']} of those decoded by the fixed schedule")

    # the CRC rule alone, for comparison only
    alone = []
    for sweeps, counts in zip(crc_only, totals[1 + len(choices):]):
        calls = counts["calls"] / counts["blocks"]
        ratio = counts["block_errors"] / fixed["block_errors"] if fixed["block_errors"] else float("inf")
        alone.append((sweeps, calls, counts["block_errors"], ratio))
        print(f"  CRC rule alone, min sweeps {sweeps}: {calls:.2f} calls per block, "
              f"{counts['block_errors']} block errors ({ratio:.2f} x fixed)")

    with open(os.path.join(args.out, "study_et.csv"), "w", newline="") as out:
        writer = csv.writer(out)
        writer.writerow(["min_sweeps", "calls_per_block", "block_errors_et", "block_errors_fixed",
                         "error_ratio", "blocks", "meets"])
        writer.writerows(rows)
        writer.writerows([("crc-only-%d" % a[0], a[1], a[2], fixed["block_errors"], a[3], fixed["blocks"], "")
                          for a in alone])

    # pick the cheapest count meeting both targets, else the one nearest to both
    meeting = [row for row in rows if row[6]]
    if meeting:
        best = min(meeting, key=lambda row: row[1])
        verdict = "PASS"
    else:
        best = min(rows, key=lambda row: max(row[1] / CALLS_TARGET, row[4] / ERROR_RATIO_TARGET))
        verdict = "MISS"
    summary = (f"study-et: at {ebn0:.3f} dB (BER 1e-3 point {reference:.3f} dB + {MARGIN_DB} dB), "
               f"min sweeps {best[0]}: {best[1]:.2f} calls per block against {CALLS_TARGET:.1f}, "
               f"{best[2]} block errors against {fixed['block_errors']} fixed "
               f"(ratio {best[4]:.2f} against {ERROR_RATIO_TARGET}), {best[5]} blocks: {verdict} "
               f"({time.time() - start:.0f} s)")
    with open(os.path.join(args.out, "study_et.txt"), "w") as out:
        out.write(summary + "\n")
    print(summary)
    if verdict != "PASS":
        raise SystemExit(1)


if __name__ == "__main__":
    main()
