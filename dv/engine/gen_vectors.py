#!/usr/bin/env python3
"""Write threshold engine test vectors from the reference model."""

import argparse
import pathlib
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from hnlmodel import constants as pkg  # noqa: E402
from hnlmodel.channel import seed_of  # noqa: E402
from hnlmodel.decoder import run_call  # noqa: E402
from hnlmodel.encoder import component_parity  # noqa: E402
from hnlmodel.profile import default_profile  # noqa: E402
from hnlmodel.taps import build_taps, closest_taps  # noqa: E402

LANE_IN_BITS = 14
LANE_OUT_BITS = 9
PAR_WORD_STEPS = 32
LLR_MASK = (1 << pkg.LLR_W) - 1
EXT_MASK = (1 << pkg.EXT_W) - 1


def wide_profile():
    """k=4, J=6, m=63 with the model's closest tap set (self-orthogonal sets need m >= 64)."""
    taps, _, _ = closest_taps(4, 6, pkg.M_MAX, seed=0)
    return default_profile(k=4, j=6, m=pkg.M_MAX, taps=taps, t_len=1024, w=4)


def built_profile(k, j, t_len, seed=0, **changes):
    taps, m = build_taps(k, j, seed=seed)
    return default_profile(k=k, j=j, m=m, taps=taps, t_len=t_len, **changes)


class Call:
    """One engine call: profile, slot, component and the model's inputs."""

    def __init__(self, profile, slot, comp, channel, apriori, known, parity):
        self.profile = profile
        self.slot = slot
        self.comp = comp
        self.channel = np.asarray(channel, np.int64)
        self.apriori = np.asarray(apriori, np.int64)
        self.known = np.asarray(known, bool)
        self.parity = np.asarray(parity, np.int64)
        self.result = run_call(profile, self.channel, self.apriori, self.known, self.parity)

    def lines(self):
        p = self.profile
        g = p.geometry
        taps = [0] * (pkg.K_MAX * pkg.J_MAX)
        for i in range(p.k):
            for jj in range(p.j):
                taps[i * pkg.J_MAX + jj] = p.taps[i][jj]
        row_cycles = -(-g.n_par // 8)
        rate_cycles = row_cycles if p.k <= 2 else -(-g.n_par * p.k // 16)
        fields = [self.slot, self.comp, p.k, p.m, p.j, p.offset, p.scale, p.t_len, g.steps, g.n_par,
                  row_cycles, rate_cycles] + taps
        out = ["C " + " ".join(str(f) for f in fields)]
        for group in range(p.t_len // pkg.LANES):
            word = 0
            for lane in range(pkg.LANES):
                pos = group * pkg.LANES + lane
                value = (int(self.known[pos]) << 13) | ((int(self.channel[pos]) & LLR_MASK) << 7) \
                    | (int(self.apriori[pos]) & EXT_MASK)
                word |= value << (LANE_IN_BITS * lane)
            out.append(f"I {word:056x}")
        for index in range(-(-g.n_par // PAR_WORD_STEPS)):
            word = 0
            for step in range(PAR_WORD_STEPS):
                n = index * PAR_WORD_STEPS + step
                if n < g.n_par:
                    word |= (int(self.parity[n]) & LLR_MASK) << (pkg.LLR_W * step)
            out.append(f"P {word:048x}")
        ext = self.result.extrinsic
        xhat = self.result.x_hat
        written = self.result.flags.written
        for group in range(p.t_len // pkg.LANES):
            word = 0
            for lane in range(pkg.LANES):
                pos = group * pkg.LANES + lane
                value = (int(written[pos]) << 8) | (int(xhat[pos]) << 7) | (int(ext[pos]) & EXT_MASK)
                word |= value << (LANE_OUT_BITS * lane)
            out.append(f"E {word:036x}")
        return out


def random_call(profile, slot, comp, rng, llr_max=pkg.LLR_MAX, apriori_max=pkg.EXT_MAX, known=None,
                parity=None):
    g = profile.geometry
    channel = rng.integers(-llr_max, llr_max + 1, profile.t_len)
    apriori = rng.integers(-apriori_max, apriori_max + 1, profile.t_len)
    if known is None:
        known = np.zeros(profile.t_len, bool)
    if parity is None:
        parity = rng.integers(-llr_max, llr_max + 1, g.n_par)
    return Call(profile, slot, comp, channel, apriori, known, parity)


def noiseless_calls(rng):
    """Codeword columns sent with BPSK and no noise: every decision stays as sent."""
    calls = []
    for index, profile in enumerate((default_profile(), built_profile(3, 4, 400))):
        bits = rng.integers(0, 2, profile.t_len).astype(np.uint8)
        parity_bits = component_parity(profile, bits[None, :])[0]
        amplitude = rng.integers(4, pkg.LLR_MAX + 1, profile.t_len)
        channel = np.where(bits == 1, -amplitude, amplitude)
        parity_amplitude = rng.integers(4, pkg.LLR_MAX + 1, profile.geometry.n_par)
        parity = np.where(parity_bits == 1, -parity_amplitude, parity_amplitude)
        for comp, apriori in ((pkg.COMP_UPPER, np.zeros(profile.t_len, np.int64)),
                              (pkg.COMP_LOWER, np.where(bits == 1, -20, 20))):
            call = Call(profile, index & 1, comp, channel, apriori, np.zeros(profile.t_len, bool), parity)
            if np.any(call.result.flags.syndrome) or np.any(call.result.x_hat != bits):
                raise SystemExit("noiseless column did not decode unchanged in the model")
            calls.append(call)
    return calls


def subblock_known(profile, blocks):
    g = profile.geometry
    known = np.zeros(profile.t_len, bool)
    for block in blocks:
        known[g.sub_start[block]:g.sub_start[block + 1]] = True
    return known


def known_zero_calls(rng):
    calls = []
    base = default_profile()
    for blocks in ((0,), (1,)):
        calls.append(random_call(base, 0, pkg.COMP_UPPER, rng, known=subblock_known(base, blocks)))
    calls.append(random_call(base, 1, pkg.COMP_LOWER, rng, known=subblock_known(base, (0, 1))))
    three = default_profile(msc=2)
    for blocks in ((0, 1), (2,)):
        calls.append(random_call(three, 1, pkg.COMP_LOWER, rng, known=subblock_known(three, blocks)))
    odd = built_profile(3, 6, 400, msc=2)
    calls.append(random_call(odd, 0, pkg.COMP_LOWER, rng, known=subblock_known(odd, (1,))))
    return calls


def erased_parity_calls(rng):
    """Punctured parity enters as zero, so each such check has a zero-reliability member."""
    calls = []
    base = default_profile()
    n_par = base.geometry.n_par
    steps = np.arange(n_par)
    patterns = (steps % 2 == 1, (steps % 4) != 0, steps >= 0)
    for index, erased in enumerate(patterns):
        parity = np.where(erased, 0, rng.integers(-pkg.LLR_MAX, pkg.LLR_MAX + 1, n_par))
        calls.append(random_call(base, index & 1, pkg.COMP_UPPER, rng, parity=parity))
    known = subblock_known(base, (1,))
    parity = np.where(steps >= base.geometry.sub_start[1] // base.k, 0,
                      rng.integers(-pkg.LLR_MAX, pkg.LLR_MAX + 1, n_par))
    calls.append(random_call(base, 1, pkg.COMP_LOWER, rng, known=known, parity=parity))
    return calls


def zero_vote_calls(rng, wanted=20):
    """Small LLRs with no offset give votes of exactly zero, which decide no error."""
    profile = default_profile(offset=0, scale=16)
    calls = []
    zeros = 0
    while zeros < wanted:
        call = random_call(profile, len(calls) & 1, pkg.COMP_LOWER, rng, llr_max=3, apriori_max=2)
        count = int(np.sum((call.result.flags.vote == 0) & call.result.flags.written))
        if count:
            calls.append(call)
            zeros += count
    print(f"  zero votes: {zeros} in {len(calls)} calls")
    return calls


def odd_k_calls(rng):
    calls = []
    for slot, (k, j, t_len) in enumerate(((1, 4, 256), (3, 4, 400), (1, 6, 1024), (3, 6, 400),
                                          (4, 4, 208), (2, 6, 512))):
        profile = built_profile(k, j, t_len, offset=slot % 3, scale=(8 + 5 * slot) % 32)
        calls.append(random_call(profile, slot & 1, slot % 2, rng))
    return calls


def short_calls(rng, wide):
    """Columns of two and three beats, whose calls are mostly tail rows."""
    calls = []
    profiles = (default_profile(t_len=32), wide.replace(t_len=32), built_profile(3, 4, 32),
                built_profile(1, 6, 32), wide.replace(t_len=48), built_profile(3, 6, 48))
    for index in range(12):
        calls.append(random_call(profiles[index % len(profiles)], index % 2, index % 2, rng))
    return calls


def back_to_back_calls(rng, count, wide, t_len=None):
    calls = []
    base = default_profile()
    other = wide.replace(t_len=t_len) if t_len else wide
    for index in range(count):
        profile = base if index % 2 == 0 else other
        calls.append(random_call(profile, index % 2, (index // 2) % 2, rng))
    return calls


def write_case(folder, name, calls, mode="single", in_stall=0, par_stall=0, call_gap=0, measure=0):
    path = folder / f"{name}.vec"
    lines = [f"case {name} {mode} {in_stall} {par_stall} {call_gap} {measure} {len(calls)}"]
    for call in calls:
        lines += call.lines()
    path.write_text("\n".join(lines) + "\n")
    print(f"  {name}: {len(calls)} calls")
    return path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/engine", help="output folder")
    args = parser.parse_args()
    folder = pathlib.Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)

    def rng(name):
        return np.random.default_rng(seed_of("engine/" + name))

    print("engine vectors: building the k=4, J=6, m=63 tap set")
    wide = wide_profile()
    default = default_profile()
    cases = [
        write_case(folder, "default_single",
                   [random_call(default, n % 2, n % 2, rng(f"default/{n}")) for n in range(4)]),
        write_case(folder, "noiseless", noiseless_calls(rng("noiseless"))),
        write_case(folder, "known_zero", known_zero_calls(rng("known_zero")), mode="stream"),
        write_case(folder, "erased_parity", erased_parity_calls(rng("erased_parity")), mode="stream"),
        write_case(folder, "zero_votes", zero_vote_calls(rng("zero_votes")), mode="stream"),
        write_case(folder, "odd_k", odd_k_calls(rng("odd_k")), mode="stream", in_stall=10, par_stall=10),
        write_case(folder, "b2b_default", back_to_back_calls(rng("b2b_default"), 10, default),
                   mode="stream", measure=1),
        write_case(folder, "b2b_mixed", back_to_back_calls(rng("b2b_mixed"), 6, wide),
                   mode="stream", measure=1),
        write_case(folder, "b2b_mixed_stalls", back_to_back_calls(rng("b2b_stalls"), 8, wide, t_len=512),
                   mode="stream", in_stall=30, par_stall=30, call_gap=20),
        write_case(folder, "short_calls", short_calls(rng("short_calls"), wide), mode="stream",
                   in_stall=20, par_stall=20),
        write_case(folder, "reset_mid_call", back_to_back_calls(rng("reset"), 4, wide, t_len=256),
                   mode="reset"),
        write_case(folder, "default_stalls",
                   [random_call(default, n % 2, (n // 2) % 2, rng(f"stalls/{n}")) for n in range(6)],
                   mode="stream", in_stall=30, par_stall=30, call_gap=20),
    ]
    (folder / "cases.txt").write_text("".join(f"{path}\n" for path in cases))
    print(f"engine vectors: {len(cases)} cases in {folder}")


if __name__ == "__main__":
    main()
