"""Study helpers"""

import argparse
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from hnlmodel import Channel, ChainLayout, Decoder, encode, front_end, front_end_float, seed_of  # noqa: E402


def simulate(task):
    """Decode one batch of chains at one Eb/N0 in each requested mode on the same noise.

    task: (profile, chain_length, batch, ebn0_db, seed name, gain, modes), where a
    mode is ("fixed" or "float", early termination, profile changes) with an
    optional fourth entry, a StopRule that overrides the profile's.
    Returns one dictionary of counts per mode. The *_lost counts hold the blocks
    that stopped on that rule in error while the first mode decoded them.
    """
    profile, chain_length, batch, ebn0_db, name, gain, modes = task
    rng = np.random.default_rng(seed_of(name + "/payload"))
    payload = rng.integers(0, 2, (batch, chain_length, profile.payload_bits), dtype=np.uint8)
    codeword = encode(profile, payload)
    channel = Channel(ebn0_db, codeword.layout.rate, gain)
    llr = channel.llr(codeword.bits, name + "/noise")
    fixed_input = front_end(profile, chain_length, channel.quantize(llr))
    float_input = front_end_float(profile, chain_length, llr)
    counts = []
    reference_wrong = None
    for mode in modes:
        arithmetic, early, changes = mode[:3]
        rule = mode[3] if len(mode) > 3 else None
        used = profile.replace(**changes) if changes else profile
        decoder_input = fixed_input if arithmetic == "fixed" else float_input
        decoder = Decoder(used, chain_length, arithmetic, gain, rule)
        result = decoder.decode(decoder_input.systematic, decoder_input.parity, early)
        wrong = result.payload != payload
        wrong_block = wrong.any(axis=-1)
        if reference_wrong is None:
            reference_wrong = wrong_block
        row = {
            "bits": wrong.size,
            "bit_errors": int(wrong.sum()),
            "blocks": batch * chain_length,
            "block_errors": int(wrong_block.sum()),
            "calls": int(result.calls.sum()),
        }
        for reason, label in ((1, "crc"), (2, "no_change")):
            stopped = result.stop == reason
            row[label + "_stops"] = int(stopped.sum())
            row[label + "_wrong"] = int((stopped & wrong_block).sum())
            row[label + "_lost"] = int((stopped & wrong_block & ~reference_wrong).sum())
        counts.append(row)
    return counts


def study_parser(description):
    """Options that every study takes: output folder, workers and the size of a task."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", default="build/model")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--chain", type=int, default=50, help="blocks per chain")
    parser.add_argument("--batch", type=int, default=32, help="chains per task")
    return parser


def run_tasks(tasks, workers):
    """Run the tasks in order on a pool, reporting progress every tenth of the way."""
    results = []
    step = max(1, len(tasks) // 10)
    with multiprocessing.get_context("fork").Pool(max(1, workers)) as pool:
        for result in pool.imap(simulate, tasks, chunksize=1):
            results.append(result)
            if len(results) % step == 0 or len(results) == len(tasks):
                print(f"    {len(results)}/{len(tasks)} batches done", flush=True)
    return results


def add_counts(rows):
    total = {}
    for row in rows:
        for key, value in row.items():
            total[key] = total.get(key, 0) + value
    return total


def crossing(points, level=1e-3):
    """Eb/N0 where BER falls through level, interpolated in log BER between grid points."""
    points = sorted(points)
    for (x0, y0), (x1, y1) in zip(points, points[1:]):
        if y0 >= level > y1 > 0:
            t = (np.log10(y0) - np.log10(level)) / (np.log10(y0) - np.log10(y1))
            return x0 + t * (x1 - x0)
    return None


def chain_rate(profile, chain_length):
    return ChainLayout(profile, chain_length).rate


def report(summary, path, verdict):
    """Write and print the summary line; any verdict but PASS ends the run with status 1."""
    with open(path, "w") as out:
        out.write(summary + "\n")
    print(summary)
    if verdict != "PASS":
        raise SystemExit(1)
