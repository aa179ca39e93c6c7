#!/usr/bin/env python3
"""Front-end test cases with expected store writes and HARQ bytes"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

try:
    from hnlmodel.profile import ChainLayout, Profile
except ImportError:
    ChainLayout = None
    Profile = None

LANES = 16
PAR_STEPS = 32
LLR_MAX = 31
HARQ_MAX = 127
BLOCK = 512
CORES = 8
SLOTS = 2
ROWS = 1024
XHAT_ROWS = 512
PAR_WORDS = 1024
INPUT_BASE = 0x03_0000_0000
HARQ_IN_BASE = 0x04_0000_0000
HARQ_OUT_BASE = 0x05_0000_0000
JOB_SPAN = 0x0010_0000


def kept_steps(mask, period, n_par):
    step = np.arange(n_par)
    return ((mask >> (step % period)) & 1).astype(bool)


def depuncture_own(stream, t_len, n_par, chain, msc, keep):
    """Depunctured (HARQ layout) bytes of a whole chain, one transmission after another."""
    out = []
    offset = 0
    for t in range(chain + msc):
        if t < chain:
            out.append(stream[offset:offset + t_len])
            offset += t_len
        for c in range(2):
            column = np.zeros(n_par, np.int64)
            kept = int(keep[c].sum())
            column[keep[c]] = stream[offset:offset + kept]
            offset += kept
            out.append(column)
    assert offset == stream.size
    return np.concatenate(out)


def depuncture_model(stream, profile_fields, chain):
    """The same through the Python model, where it provides the chain layout."""
    if ChainLayout is None:
        return None
    profile = Profile(**profile_fields)
    layout = ChainLayout(profile, chain)
    return np.asarray(layout.depuncture(stream), np.int64)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * index)
    return word


def hex_lines(tag, addr, data, out):
    for start in range(0, len(data), 64):
        chunk = bytes(int(x) & 0xFF for x in data[start:start + 64])
        out.append(f"{tag} {addr + start:x} {len(chunk)} {int.from_bytes(chunk, 'little'):x}")


def draw_bytes(rng, count):
    """LLR bytes with extra weight on the saturation edges."""
    values = rng.integers(-128, 128, count)
    edges = rng.choice(np.array([-128, -127, -32, -31, 31, 32, 127]), count)
    pick = rng.random(count) < 0.25
    return np.where(pick, edges, values).astype(np.int64)


def draw_profile(rng, throughput, period=None):
    if throughput:
        return dict(k=2, m=13, t_len=400, msc=1, period=1, masks=(0xFFFFFFFF, 0xFFFFFFFF))
    k = int(rng.integers(1, 5))
    msc = int(rng.integers(1, 3))
    t_len = int(rng.choice([32, 48, 64, 96, 160, 400, 512, 1024]))
    t_len = max(t_len, LANES * (msc + 1))
    m = int(rng.integers(3, 64))
    if period is not None:
        # Masks of a given period keep some steps of every component
        masks = (int(rng.integers(1, 1 << 32)), int(rng.integers(1, 1 << 32)))
        return dict(k=k, m=m, t_len=t_len, msc=msc, period=period, masks=masks)
    period = int(rng.choice([1, 2, 3, 5, 7, 8, 13, 16, 17, 31, 32]))
    kind = rng.integers(0, 6)
    full = (1 << 32) - 1
    if kind == 0:
        masks = (full, full)
    elif kind == 1:
        masks = (0, int(rng.integers(1, 1 << 32)))
    elif kind == 2:
        masks = (0, 0)
    else:
        masks = (int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 32)))
    return dict(k=k, m=m, t_len=t_len, msc=msc, period=period, masks=masks)


class Case:
    def __init__(self, rng, throughput):
        self.rng = rng
        self.throughput = throughput
        self.lines = []
        self.errors = set()
        self.reference = "own" if ChainLayout is None else "own and model"

    def error_in(self, addr, count):
        if count == 0:
            return False
        return any(b in self.errors for b in range(addr // BLOCK, (addr + count - 1) // BLOCK + 1))

    def add_error(self, addr, resp):
        block = addr // BLOCK
        self.errors.add(block)
        self.lines.append(f"E {block * BLOCK:x} {resp}")

    def job(self, job_id, core, slot_id, rounds_left, period=None):
        rng = self.rng
        shape = draw_profile(rng, self.throughput, period)
        t_len, msc, period = shape["t_len"], shape["msc"], shape["period"]
        steps = -(-t_len // shape["k"])
        n_par = steps + shape["m"]
        keep = [kept_steps(mask, period, n_par) for mask in shape["masks"]]
        kept = [int(x.sum()) for x in keep]
        chain = 12 if self.throughput else int(rng.integers(1, 4))
        combine = 0 if self.throughput else int(rng.integers(0, 2))
        store = 0 if self.throughput else int(rng.integers(0, 2))
        columns = chain + msc

        in_addr = INPUT_BASE + job_id * JOB_SPAN + int(rng.integers(0, 64))
        harq_in = HARQ_IN_BASE + job_id * JOB_SPAN + int(rng.integers(0, 64))
        harq_out = HARQ_OUT_BASE + job_id * JOB_SPAN + int(rng.integers(0, 64))
        stream_len = chain * t_len + columns * sum(kept)
        harq_len = chain * t_len + columns * 2 * n_par
        stream = draw_bytes(rng, stream_len)
        stored = draw_bytes(rng, harq_len)

        # Depuncture the chain, by the model where it exists and by this script
        own = depuncture_own(stream, t_len, n_par, chain, msc, keep)
        fields = dict(k=shape["k"], m=shape["m"], j=4, taps=tuple(tuple(range(4)) for _ in range(shape["k"])),
                      msc=msc, w=msc + 1, t_len=t_len, punct_period=period, punct_mask=shape["masks"],
                      crc_len=0)
        model = depuncture_model(stream, fields, chain)
        if model is not None and not np.array_equal(model, own):
            raise SystemExit(f"job {job_id}: the model's depuncture disagrees with this script")

        hex_lines("M", in_addr, stream, self.lines)
        hex_lines("M", harq_in, stored, self.lines)

        # Error responses on some jobs
        if not self.throughput and rng.random() < 0.3:
            target = int(rng.integers(0, 3))
            base, length = [(in_addr, stream_len), (harq_in, harq_len), (harq_out, harq_len)][target]
            self.add_error(base + int(rng.integers(0, max(length, 1))), int(rng.choice([2, 3])))

        self.lines.append(f"B {job_id} {harq_out:x} {harq_len}")
        self.lines.append(
            f"C {core} {slot_id} {job_id} {in_addr:x} {harq_in:x} {harq_out:x} {chain} {combine} {store} "
            f"{t_len} {n_par} {kept[0]} {kept[1]} {period} {shape['masks'][0]:x} {shape['masks'][1]:x}")

        # Loads of the transmissions in a random order
        order = rng.permutation(columns) if not self.throughput else np.arange(columns)
        return dict(job_id=job_id, core=core, slot_id=slot_id, t_len=t_len, n_par=n_par, kept=kept,
                    chain=chain, msc=msc, combine=combine, store=store, in_addr=in_addr, harq_in=harq_in,
                    harq_out=harq_out, depunctured=own, stored=stored, order=list(order))

    def loads(self, job, bases):
        t_len, n_par, chain = job["t_len"], job["n_par"], job["chain"]
        groups = t_len // LANES
        words = -(-n_par // PAR_STEPS)
        for t in job["order"]:
            t = int(t)
            has_sys = t < chain
            sys_bytes = t_len if has_sys else 0
            need_rows = groups if has_sys else 0
            slot = job["slot_id"] & 1
            if (bases["row"][slot] + need_rows > ROWS or bases["xhat"][slot] + need_rows > XHAT_ROWS
                    or bases["par"] + 2 * words > PAR_WORDS):
                continue
            row, xhat, par = bases["row"][slot], bases["xhat"][slot], bases["par"]
            bases["row"][slot] += need_rows
            bases["xhat"][slot] += need_rows
            bases["par"] += 2 * words
            in_offset = min(t, chain) * t_len + t * sum(job["kept"])
            in_bytes = sys_bytes + sum(job["kept"])
            harq_offset = min(t, chain) * t_len + t * 2 * n_par
            harq_bytes = sys_bytes + 2 * n_par

            received = job["depunctured"][harq_offset:harq_offset + harq_bytes]
            stored = job["stored"][harq_offset:harq_offset + harq_bytes] if job["combine"] else 0
            # Only a sum saturates; without combine the received byte is stored as it came
            combined = np.clip(received + stored, -HARQ_MAX, HARQ_MAX) if job["combine"] else received
            llr = np.clip(combined, -LLR_MAX, LLR_MAX)

            error = self.error_in(job["in_addr"] + in_offset, in_bytes)
            error |= bool(job["combine"]) and self.error_in(job["harq_in"] + harq_offset, harq_bytes)
            error |= bool(job["store"]) and self.error_in(job["harq_out"] + harq_offset, harq_bytes)
            core, slot_id = job["core"], job["slot_id"]
            self.lines.append(
                f"L {core} {slot_id} {t} {int(has_sys)} {row} {xhat} {par} {par + words} {int(error)}")

            for g in range(need_rows):
                self.lines.append(f"S {core} {slot} {row + g} {xhat + g} {pack(llr[16 * g:16 * g + 16], 6):x}")
            for c in range(2):
                part = llr[sys_bytes + c * n_par:sys_bytes + (c + 1) * n_par]
                for w in range(words):
                    self.lines.append(
                        f"P {core} {par + c * words + w} {pack(part[32 * w:32 * w + 32], 6):x}")
            if job["store"]:
                out_addr = job["harq_out"] + harq_offset
                for start in range(0, harq_bytes, 64):
                    chunk = combined[start:start + 64]
                    keep = [not self.error_in(out_addr + start + i, 1) for i in range(len(chunk))]
                    if all(keep):
                        hex_lines("H", out_addr + start, chunk, self.lines)
                    else:
                        for i, value in enumerate(chunk):
                            if keep[i]:
                                hex_lines("H", out_addr + start + i, [value], self.lines)


def generate(seed, rounds, throughput, periods=False):
    rng = np.random.default_rng(seed)
    case = Case(rng, throughput)
    job_id = 0
    for round_index in range(rounds):
        case.lines.append(f"R {round_index}")
        jobs = []
        for core in range(CORES):
            for slot in range(SLOTS):
                slot_id = core * SLOTS + slot
                if periods:
                    # Every puncture period once, on every slot in turn
                    period = 1 + (round_index * CORES * SLOTS + slot_id) % PAR_STEPS
                    jobs.append(case.job(job_id % 32, core, slot_id, rounds - round_index, period))
                    job_id += 1
                    continue
                if not throughput and rng.random() < 0.15:
                    continue
                jobs.append(case.job(job_id % 32, core, slot_id, rounds - round_index))
                job_id += 1
        for core in range(CORES):
            bases = {"row": [0, 0], "xhat": [0, 0], "par": 0}
            for job in jobs:
                if job["core"] == core:
                    case.loads(job, bases)
    case.lines.append("X")
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rounds", type=int, default=2)
    parser.add_argument("--throughput", action="store_true")
    parser.add_argument("--periods", action="store_true", help="every puncture period from 1 to 32 over two rounds")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.periods and args.rounds * CORES * SLOTS < PAR_STEPS:
        raise SystemExit("--periods needs at least two rounds to reach every period")
    case = generate(args.seed, args.rounds, args.throughput, args.periods)
    with open(args.out, "w") as handle:
        handle.write("\n".join(case.lines) + "\n")
    kinds = {}
    for line in case.lines:
        kinds[line[0]] = kinds.get(line[0], 0) + 1
    print(f"gen_fe_cases: {args.out}: reference {case.reference}, "
          f"{kinds.get('C', 0)} jobs, {kinds.get('L', 0)} loads, {kinds.get('S', 0)} SYS rows, "
          f"{kinds.get('P', 0)} PAR words, {kinds.get('E', 0)} error blocks")


if __name__ == "__main__":
    main()
