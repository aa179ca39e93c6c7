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
        self.definite = self.result
        if profile.feedback:
            self.definite = run_call(profile.replace(feedback=0), self.channel, self.apriori, self.known,
                                     self.parity)

    def decision_changed(self):
        """Positions whose decision feedback changed from the definite one."""
        return (self.result.x_hat != self.definite.x_hat) & self.result.flags.written

    def zero_weight_checks(self):
        """Erased parity steps that leave their check's min1 at 0."""
        return int(np.sum(self.parity == 0))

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
                  row_cycles, rate_cycles, p.feedback] + taps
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
            erased = 0
            for step in range(PAR_WORD_STEPS):
                n = index * PAR_WORD_STEPS + step
                if n < g.n_par:
                    word |= (int(self.parity[n]) & LLR_MASK) << (pkg.LLR_W * step)
                    erased |= int(self.parity[n] == 0)
            out.append(f"P {word:048x} {erased}")
        ext = self.result.extrinsic
        xhat = self.result.x_hat
        written = self.result.flags.written
        changed = self.decision_changed()
        for group in range(p.t_len // pkg.LANES):
            word = 0
            mask = 0
            for lane in range(pkg.LANES):
                pos = group * pkg.LANES + lane
                value = (int(written[pos]) << 8) | (int(xhat[pos]) << 7) | (int(ext[pos]) & EXT_MASK)
                word |= value << (LANE_OUT_BITS * lane)
                mask |= int(changed[pos]) << lane
            out.append(f"E {word:036x} {mask:04x}")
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


def noiseless_calls(rng, feedback=0):
    """Codeword columns sent with BPSK and no noise: every decision stays as sent."""
    calls = []
    for index, profile in enumerate((default_profile(feedback=feedback), built_profile(3, 4, 400, feedback=feedback))):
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


def sign_changes(call):
    """Messages whose sign feedback changed, counted by a flipped member in the row before and m steps back."""
    p = call.profile
    g = p.geometry
    flags = call.result.flags
    flip = flags.flip.astype(bool)
    row_before = 0
    m_back = 0
    for slot, position in zip(*np.nonzero(flags.corrected)):
        step = position // p.k
        group = step // pkg.STEPS_PER_ROW
        members = g.member_index[:, g.message_check[slot, position]]
        members = members[members < p.t_len]
        members = members[flip[members]]
        member_steps = members // p.k
        member_groups = member_steps // pkg.STEPS_PER_ROW
        row_before += int(np.any(member_groups == group - 1))
        m_back += int(np.any((step - member_steps == p.m) & (member_groups < group)))
    return row_before, m_back


class Tally:
    """Feedback events in the calls of the feedback cases; every count must end above zero."""

    def __init__(self):
        self.counts = dict(row_before=0, m_back=0, decisions=0, zero_votes=0, zero_weight=0, mode_changes=0)

    def add(self, calls):
        counts = dict.fromkeys(self.counts, 0)
        previous = None
        for call in calls:
            if call.profile.feedback:
                row_before, m_back = sign_changes(call)
                counts["row_before"] += row_before
                counts["m_back"] += m_back
                counts["decisions"] += int(call.decision_changed().sum())
                flags = call.result.flags
                corrected = flags.corrected.any(axis=0)
                counts["zero_votes"] += int(np.sum((flags.vote == 0) & flags.written & corrected))
                counts["zero_weight"] += call.zero_weight_checks()
            if previous is not None and previous != call.profile.feedback:
                counts["mode_changes"] += 1
            previous = call.profile.feedback
        print("  sign changes from the row before {row_before}, from m steps back {m_back}, decisions changed "
              "{decisions}, zero votes after correction {zero_votes}, erased parity steps {zero_weight}, "
              "mode changes {mode_changes}".format(**counts))
        for name, count in counts.items():
            self.counts[name] += count
        return calls

    def check(self):
        print("  feedback: " + ", ".join(f"{name} {count}" for name, count in self.counts.items()))
        missing = [name for name, count in self.counts.items() if count == 0]
        if missing:
            raise SystemExit(f"engine vectors: no feedback case holds {', '.join(missing)}")


def feedback_profiles(wide):
    return {
        "default": default_profile(feedback=1),
        "k3": built_profile(3, 4, 400, feedback=1),
        "wide": wide.replace(feedback=1),
    }


def feedback_random_calls(profile, rng, count):
    return [random_call(profile, n % 2, (n // 2) % 2, rng) for n in range(count)]


def mixed_mode_calls(rng, first_feedback, count, wide=None):
    """Back-to-back calls of two slots, one in feedback mode, the other definite."""
    calls = []
    base = default_profile()
    other = wide if wide is not None else base
    for index in range(count):
        slot = index % 2
        feedback = int(slot == 0) if first_feedback else int(slot == 1)
        profile = (base if slot == 0 else other).replace(feedback=feedback)
        calls.append(random_call(profile, slot, (index // 2) % 2, rng))
    return calls


def feedback_erased_calls(rng):
    """Punctured parity in feedback calls, including a check with zero weight beside flipped bits."""
    calls = []
    profile = default_profile(feedback=1)
    n_par = profile.geometry.n_par
    steps = np.arange(n_par)
    for index, erased in enumerate((steps % 2 == 1, steps % 4 != 0, steps % 7 == 3)):
        parity = np.where(erased, 0, rng.integers(-pkg.LLR_MAX, pkg.LLR_MAX + 1, n_par))
        calls.append(random_call(profile, index & 1, index % 2, rng, parity=parity))
    wide = built_profile(3, 6, 400, feedback=1)
    steps = np.arange(wide.geometry.n_par)
    parity = np.where(steps % 3 == 0, 0, rng.integers(-pkg.LLR_MAX, pkg.LLR_MAX + 1, steps.size))
    calls.append(random_call(wide, 1, pkg.COMP_LOWER, rng, parity=parity))
    return calls


def feedback_zero_vote_calls(rng, wanted=20):
    """Small LLRs with no offset, kept only when a corrected vote sums to exactly zero."""
    profile = default_profile(offset=0, scale=16, feedback=1)
    calls = []
    zeros = 0
    while zeros < wanted:
        call = random_call(profile, len(calls) & 1, pkg.COMP_LOWER, rng, llr_max=3, apriori_max=2)
        flags = call.result.flags
        count = int(np.sum((flags.vote == 0) & flags.written & flags.corrected.any(axis=0)))
        if count:
            calls.append(call)
            zeros += count
    print(f"  zero votes after correction: {zeros} in {len(calls)} calls")
    return calls


def feedback_noiseless_calls(rng):
    calls = noiseless_calls(rng, feedback=1)
    for call in calls:
        if call.result.flags.flip.any():
            raise SystemExit("noiseless column flipped a decision in feedback mode")
    return calls


def feedback_known_zero_calls(rng):
    calls = []
    base = default_profile(feedback=1)
    for index, blocks in enumerate(((0,), (1,))):
        calls.append(random_call(base, index, pkg.COMP_LOWER, rng, known=subblock_known(base, blocks)))
    three = built_profile(3, 4, 400, msc=2, feedback=1)
    calls.append(random_call(three, 0, pkg.COMP_UPPER, rng, known=subblock_known(three, (0, 1))))
    return calls


def feedback_odd_k_calls(rng):
    calls = []
    for slot, (k, j, t_len) in enumerate(((1, 4, 256), (3, 6, 400), (4, 4, 208), (2, 6, 512), (1, 6, 1024))):
        profile = built_profile(k, j, t_len, offset=slot % 3, scale=(8 + 5 * slot) % 32, feedback=1)
        calls.append(random_call(profile, slot & 1, slot % 2, rng))
    return calls


def feedback_short_calls(rng, wide):
    profiles = (default_profile(t_len=32, feedback=1), wide.replace(t_len=32, feedback=1),
                built_profile(3, 4, 48, feedback=1), built_profile(1, 6, 32, feedback=1))
    return [random_call(profiles[n % len(profiles)], n % 2, n % 2, rng) for n in range(8)]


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

    # feedback cases
    tally = Tally()
    fed = feedback_profiles(wide)
    feedback_cases = [
        write_case(folder, "fb_default", tally.add(feedback_random_calls(fed["default"], rng("fb_default"), 4))),
        write_case(folder, "fb_k3", tally.add(feedback_random_calls(fed["k3"], rng("fb_k3"), 4)), mode="stream"),
        write_case(folder, "fb_wide", tally.add(feedback_random_calls(fed["wide"], rng("fb_wide"), 3)),
                   mode="stream"),
        write_case(folder, "fb_noiseless", tally.add(feedback_noiseless_calls(rng("fb_noiseless")))),
        write_case(folder, "fb_b2b_first", tally.add(mixed_mode_calls(rng("fb_b2b_first"), True, 8)),
                   mode="stream", measure=1),
        write_case(folder, "fb_b2b_second", tally.add(mixed_mode_calls(rng("fb_b2b_second"), False, 8)),
                   mode="stream", measure=1),
        write_case(folder, "fb_b2b_mixed", tally.add(mixed_mode_calls(rng("fb_b2b_mixed"), True, 6, wide)),
                   mode="stream", measure=1),
        write_case(folder, "fb_b2b_stalls",
                   tally.add(mixed_mode_calls(rng("fb_b2b_stalls"), False, 6, wide.replace(t_len=512))),
                   mode="stream", in_stall=30, par_stall=30, call_gap=20),
        write_case(folder, "fb_erased_parity", tally.add(feedback_erased_calls(rng("fb_erased_parity"))),
                   mode="stream"),
        write_case(folder, "fb_zero_votes", tally.add(feedback_zero_vote_calls(rng("fb_zero_votes"))),
                   mode="stream"),
        write_case(folder, "fb_known_zero", tally.add(feedback_known_zero_calls(rng("fb_known_zero"))),
                   mode="stream"),
        write_case(folder, "fb_short_calls", tally.add(feedback_short_calls(rng("fb_short_calls"), wide)),
                   mode="stream", in_stall=20, par_stall=20),
        write_case(folder, "fb_odd_k", tally.add(feedback_odd_k_calls(rng("fb_odd_k"))), mode="stream",
                   in_stall=10, par_stall=10),
        write_case(folder, "fb_reset_mid_call",
                   tally.add(mixed_mode_calls(rng("fb_reset"), True, 4, wide.replace(t_len=256))), mode="reset"),
    ]
    tally.check()
    (folder / "cases.txt").write_text("".join(f"{path}\n" for path in cases))
    (folder / "cases_feedback.txt").write_text("".join(f"{path}\n" for path in feedback_cases))
    print(f"engine vectors: {len(cases)} definite and {len(feedback_cases)} feedback cases in {folder}")


if __name__ == "__main__":
    main()
