"""Early termination study"""

import csv
import itertools
import os
import time

from common import add_counts, crossing, report, run_tasks, study_parser

from hnlmodel import QUANT_GAIN, default_profile
from hnlmodel.decoder import SCOPE_NEXT, SCOPE_TARGET, SCOPE_WINDOW, StopRule

CALLS_TARGET = 0.6 * 24
ERROR_RATIO_TARGET = 1.1
MARGIN_DB = 0.5
FULL_BLOCKS = 96000

SCOPE_NAMES = {None: "off", SCOPE_TARGET: "target", SCOPE_NEXT: "target+next", SCOPE_WINDOW: "window"}

# Chosen rule as profile settings
CHOSEN = dict(min_sweeps=1, change_window=1, crc_next=1, first_reverse=1)


class Variant:
    """A stop rule and the sweep direction it runs with."""

    def __init__(self, rule, first_reverse=0):
        self.rule = rule
        self.first_reverse = first_reverse

    def __eq__(self, other):
        return (self.rule, self.first_reverse) == (other.rule, other.first_reverse)

    def mode(self):
        changes = {"first_reverse": self.first_reverse} if self.first_reverse else None
        return ("fixed", True, changes, self.rule)

    def __str__(self):
        rule = self.rule
        return (f"min {rule.min_sweeps}, change {SCOPE_NAMES[rule.change_scope]} from {rule.change_delay + 1}, "
                f"CRC {SCOPE_NAMES[rule.crc_scope]}, {'reverse' if rule.reverse_only else 'every'} sweep, "
                f"floor {rule.next_floor}, first sweep {'reverse' if self.first_reverse else 'forward'}")


def screen_variants(profile):
    """Variants of the screening run, a factorial in four parts."""
    variants = []

    def add(minimum, scope, delay, crc, reverse=False, floor=0, first_reverse=0):
        variant = Variant(StopRule(minimum, scope, delay, crc, reverse, floor), first_reverse)
        if variant not in variants:
            variants.append(variant)

    # the watched decisions and their first sweep at every minimum count, CRC of the target
    for minimum in range(1, profile.ih + 1):
        for scope, start in itertools.product((SCOPE_TARGET, SCOPE_NEXT, SCOPE_WINDOW), (1, 2)):
            add(minimum, scope, start - 1, SCOPE_TARGET)
        add(minimum, None, 0, SCOPE_TARGET)

    # the same with the CRC of the target and the next block, and verdicts after reverse sweeps only
    for minimum, reverse in ((1, False), (2, False), (1, True)):
        for scope, start in itertools.product((SCOPE_TARGET, SCOPE_NEXT, SCOPE_WINDOW), (1, 2)):
            add(minimum, scope, start - 1, SCOPE_NEXT, reverse)
        add(minimum, None, 0, SCOPE_NEXT, reverse)

    # a floor on the sweeps of the next block
    for crc, floor in itertools.product((SCOPE_TARGET, SCOPE_NEXT), (4, 6)):
        add(1, SCOPE_NEXT, 1, crc, False, floor)
        add(1, None, 0, crc, False, floor)

    # the first sweep of every window in reverse
    for scope, start in ((None, 1), (SCOPE_NEXT, 1), (SCOPE_NEXT, 2), (SCOPE_WINDOW, 1), (SCOPE_WINDOW, 2)):
        add(1, scope, start - 1, SCOPE_NEXT, first_reverse=1)
    add(1, None, 0, SCOPE_TARGET, first_reverse=1)
    return variants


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


def measure(profile, variants, ebn0, args, batches):
    """Counts of the fixed schedule and of every variant over the same chains."""
    modes = [("fixed", False, None)] + [variant.mode() for variant in variants]
    tasks = [(profile, args.chain, args.batch, ebn0, f"study-et/run/{index}", QUANT_GAIN, modes)
             for index in range(batches)]
    results = run_tasks(tasks, args.workers)
    return [add_counts([r[mode] for r in results]) for mode in range(len(modes))]


def rows_of(stage, variants, totals):
    fixed = totals[0]
    rows = []
    for variant, counts in zip(variants, totals[1:]):
        calls = counts["calls"] / counts["blocks"]
        ratio = counts["block_errors"] / fixed["block_errors"] if fixed["block_errors"] else float("inf")
        meets = calls <= CALLS_TARGET and counts["block_errors"] <= ERROR_RATIO_TARGET * fixed["block_errors"]
        rows.append({"stage": stage, "variant": variant, "calls": calls, "errors": counts["block_errors"],
                     "fixed_errors": fixed["block_errors"], "ratio": ratio, "blocks": counts["blocks"],
                     "meets": meets, "counts": counts})
    return rows


def print_rows(rows):
    for row in rows:
        counts = row["counts"]
        print(f"  {row['variant']}: {row['calls']:.2f} calls, {row['errors']} block errors "
              f"({row['ratio']:.2f} x), CRC stops {counts['crc_stops']} ({counts['crc_wrong']} wrong), "
              f"no-change stops {counts['no_change_stops']} ({counts['no_change_wrong']} wrong)"
              f"{', meets' if row['meets'] else ''}", flush=True)


def write_csv(path, rows):
    with open(path, "w", newline="") as out:
        writer = csv.writer(out)
        writer.writerow(["stage", "min_sweeps", "change_scope", "change_from_sweep", "crc_scope", "verdict",
                         "next_floor", "first_sweep", "calls_per_block", "block_errors", "fixed_block_errors", "error_ratio",
                         "blocks", "meets"])
        for row in rows:
            rule = row["variant"].rule
            writer.writerow([row["stage"], rule.min_sweeps, SCOPE_NAMES[rule.change_scope], rule.change_delay + 1,
                             SCOPE_NAMES[rule.crc_scope], "reverse" if rule.reverse_only else "every",
                             rule.next_floor, "reverse" if row["variant"].first_reverse else "forward",
                             f"{row['calls']:.3f}", row["errors"], row["fixed_errors"],
                             f"{row['ratio']:.3f}", row["blocks"], int(row["meets"])])


def main():
    parser = study_parser("Calls and block errors with early termination.")
    parser.add_argument("--batches", type=int, default=60, help="tasks of a full-size run")
    parser.add_argument("--ebn0", type=float, default=None, help="BER 1e-3 point, measured when not given")
    parser.add_argument("--grid", default="3.0,3.2,3.4")
    parser.add_argument("--all", action="store_true", help="screen every variant, then confirm the finalists")
    parser.add_argument("--screen-batches", type=int, default=3, help="tasks of the screening run")
    parser.add_argument("--finalists", type=int, default=3, help="variants confirmed at full size")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    start = time.time()
    profile = default_profile()
    if args.chain * args.batch * args.batches < FULL_BLOCKS:
        print(f"study-et: a full-size run needs {FULL_BLOCKS} blocks", flush=True)

    # operating point
    reference = args.ebn0
    if reference is None:
        reference = ber_point(profile, [float(x) for x in args.grid.split(",")], args.chain, args.batch, 4,
                              args.workers)
        if reference is None:
            raise SystemExit("study-et: BER 1e-3 not crossed on the grid")
    ebn0 = reference + MARGIN_DB
    print(f"study-et: fixed schedule BER 1e-3 at {reference:.3f} dB, running at {ebn0:.3f} dB", flush=True)

    # screen the variants on fewer chains
    table = []
    chosen_profile = default_profile(**CHOSEN)
    chosen = Variant(StopRule.of(chosen_profile), chosen_profile.first_reverse)
    confirm = [chosen]
    if args.all:
        variants = screen_variants(profile)
        print(f"study-et: screening {len(variants)} variants on {args.chain * args.batch * args.screen_batches} "
              f"blocks", flush=True)
        screened = rows_of("screen", variants, measure(profile, variants, ebn0, args, args.screen_batches))
        print_rows(screened)
        table += screened
        meeting = sorted((row for row in screened if row["meets"]), key=lambda row: row["calls"])
        others = sorted(screened, key=lambda row: max(row["calls"] / CALLS_TARGET,
                                                      row["ratio"] / ERROR_RATIO_TARGET))
        for row in meeting + others:
            if len(confirm) >= args.finalists:
                break
            if row["variant"] not in confirm:
                confirm.append(row["variant"])

    # confirm at full size on the same noise as the fixed schedule
    blocks = args.chain * args.batch * args.batches
    print(f"study-et: running {len(confirm)} variants and the fixed schedule on {blocks} blocks", flush=True)
    totals = measure(profile, confirm, ebn0, args, args.batches)
    fixed = totals[0]
    print(f"  fixed schedule: {fixed['calls'] / fixed['blocks']:.2f} calls per block, "
          f"{fixed['block_errors']} block errors, BER {fixed['bit_errors'] / fixed['bits']:.2e}", flush=True)
    full = rows_of("full", confirm, totals)
    print_rows(full)
    table += full
    write_csv(os.path.join(args.out, "study_et.csv"), table)

    # verdict on the chosen rule, and the cheapest full-size variant that meets both
    row = full[0]
    meeting = sorted((r for r in full if r["meets"]), key=lambda r: r["calls"])
    if meeting and meeting[0]["variant"] != chosen:
        print(f"study-et: the cheapest variant that meets both targets is {meeting[0]['variant']}, "
              f"not the chosen one")
    verdict = "PASS" if row["meets"] else "MISS"
    if blocks < FULL_BLOCKS:
        verdict = f"MISS (fewer than {FULL_BLOCKS} blocks)"
    summary = (f"study-et: at {ebn0:.3f} dB (BER 1e-3 point {reference:.3f} dB + {MARGIN_DB} dB), "
               f"{chosen}: {row['calls']:.2f} calls per block against {CALLS_TARGET:.1f}, "
               f"{row['errors']} block errors against {fixed['block_errors']} fixed "
               f"(ratio {row['ratio']:.3f} against {ERROR_RATIO_TARGET}), {row['blocks']} blocks: {verdict} "
               f"({time.time() - start:.0f} s)")
    report(summary, os.path.join(args.out, "study_et.txt"), verdict)


if __name__ == "__main__":
    main()
