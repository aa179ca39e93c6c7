"""Top-level cases of decision feedback"""

import numpy as np

from hnlmodel import job_model as jm
from hnlmodel.channel import Channel
from hnlmodel.decoder import run_call
from hnlmodel.encoder import encode
from hnlmodel.profile import default_profile
from hnlmodel.taps import build_taps

# Generator module, for its case helpers
top = None

MARKS_FILE = "feedback_marks.txt"
MARK_DECISION = 1
MARK_ZERO_WEIGHT = 2

ET_EBN0 = 3.741


def feedback_profile(**changes):
    return default_profile(feedback=1, **changes)


def call_marks(case, tags):
    """Mark the model's feedback calls in which feedback changed a decision or a check had zero weight.

    Each call is run again in both modes from its recorded inputs. Returns the totals and
    adds the marks to the file that the feedback cover module reads.
    """
    totals = {"calls": 0, "decision_calls": 0, "decisions": 0, "zero_calls": 0, "zero_checks": 0, "flips": 0}
    lines = case.files.setdefault(MARKS_FILE, [])
    for tag in tags:
        for profile, records in case.model.calls.get(tag, []):
            if not profile.feedback:
                continue
            definite = profile.replace(feedback=0)
            for index, record in enumerate(records):
                inputs = (record.channel, record.apriori, record.known, record.parity)
                result = run_call(profile, *inputs)
                written = result.flags.written

                # The model's own call must reproduce what its decode recorded
                if not (np.array_equal(result.extrinsic[written], record.extrinsic[written])
                        and np.array_equal(result.x_hat[written], record.x_hat[written])):
                    raise ValueError(f"job {tag:#x} call {index}: the model's call differs from its decode")
                plain = run_call(definite, *inputs)
                changed = int(((result.flags.e_hat != plain.flags.e_hat) & written).sum())
                zero = int((np.asarray(record.parity) == 0).sum())
                totals["calls"] += 1
                totals["flips"] += int((result.flags.flip.astype(bool) & written).sum())
                bits = 0
                if changed:
                    bits |= MARK_DECISION
                    totals["decision_calls"] += 1
                    totals["decisions"] += changed
                if zero:
                    bits |= MARK_ZERO_WEIGHT
                    totals["zero_calls"] += 1
                    totals["zero_checks"] += zero
                if bits:
                    lines.append(f"{tag:08x} {index:x} {bits:x}")
    return totals


def describe_marks(totals):
    return (f"{totals['calls']} feedback calls, {totals['flips']} flips, {totals['decisions']} decisions in "
            f"{totals['decision_calls']} calls changed by feedback, {totals['zero_checks']} checks of zero weight "
            f"in {totals['zero_calls']} calls")


def noisy_llr(case, profile, length, ebn0, seed):
    payload = case.payload(profile, length)
    codeword = encode(profile, payload)
    return Channel(ebn0, codeword.layout.rate).transmit(codeword.bits, f"{case.name}-{seed}")


def outcome_check(case, jobs):
    entries = top.record_decodes(case, jobs)
    case.checks.append({"type": "decode_outcome", "jobs": entries})
    return entries


def case_feedback_decode(case):
    """Decode chains with the feedback profile, and a punctured one whose checks reach zero weight."""
    profile = feedback_profile()
    sparse = feedback_profile(punct_period=8, punct_mask=(0x01, 0x11))
    top.bring_up(case)
    for slot, item in enumerate((profile, sparse)):
        assert not jm.validate(item), jm.validate(item)
        case.echo(f"commit profile slot {slot}, SH_SCHED {top.sched_of(item):#010x}")
        case.load_profile(slot, item)
        case.check(jm.REG_SH_SCHED)
    assert top.sched_of(profile) & (1 << 15)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    top.record_checks(case, 0, cpl_base, 4)
    case.emit("ENGINE_LOG 1")

    case.echo("feedback chains at 3.0 and 3.5 dB, and a punctured feedback chain at 6.0 dB")
    plan = [(0, profile, 4, 3.0), (0, profile, 3, 3.5), (1, sparse, 3, 6.0)]
    jobs = []
    for index, (slot, item, length, ebn0) in enumerate(plan):
        tag = 0xFB100000 + index
        descriptor = case.decode_job(item, slot, length, tag=tag, ebn0=ebn0, skew=(7 * index) % 32)
        jobs.append((descriptor, f"profile slot {slot}, SH_SCHED {top.sched_of(item):#010x}, L {length}, "
                                 f"early termination off, {ebn0} dB, noise seed {case.name}-{tag}"))
    case.post(0, [descriptor for descriptor, _ in jobs])
    case.settle()

    totals = call_marks(case, [descriptor.tag for descriptor, _ in jobs])
    case.echo(f"the model's calls hold {describe_marks(totals)}")
    assert totals["decisions"] > 0, "feedback changed no decision"
    assert totals["zero_checks"] > 0, "no check of zero weight in a feedback call"
    (_, records), = case.model.calls[jobs[2][0].tag]
    erased = top.erased_checks(sparse, records)
    case.echo(f"the punctured chain's calls hold {erased} checks whose parity was erased")
    assert erased > 0, "no erased parity in the punctured chain"
    outcome_check(case, jobs)
    top.calls_seen_check(case, "feedback decode", [descriptor for descriptor, _ in jobs])
    return 800_000


def case_feedback_mixed_core(case):
    """One core with a feedback job in one slot and a definite job in the other, on the same input."""
    definite = default_profile()
    profile = feedback_profile()
    top.bring_up(case)
    case.load_profile(0, definite)
    case.load_profile(1, profile)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    top.record_checks(case, 0, cpl_base, 4)
    case.emit("ENGINE_LOG 1")

    # Jobs posted in pairs land on the two slots of one core
    case.echo("pairs of a definite and a feedback job on the same input, both orders")
    plan = [(0, 1, 3, 3.0, False), (1, 0, 2, 3.2, False), (0, 1, 2, 3.5, True)]
    jobs = []
    pairs = []
    for number, (first, second, length, ebn0, early) in enumerate(plan):
        llr = noisy_llr(case, definite, length, ebn0, f"pair{number}")
        pair = []
        for slot in (first, second):
            tag = 0xFB200000 + 2 * number + len(pair)
            mode = "feedback" if slot else "definite"
            descriptor = case.decode_job((definite, profile)[slot], slot, length, tag=tag, llr=llr,
                                         early=early, skew=(5 * tag) % 32)
            jobs.append((descriptor, f"{mode}, L {length}, early termination {'on' if early else 'off'}, "
                                     f"{ebn0} dB, noise seed {case.name}-pair{number}"))
            pair.append(descriptor.tag)
        pairs.append(pair)
    case.post(0, [descriptor for descriptor, _ in jobs])
    case.settle()

    # With one core only the first pair is sure to start side by side
    case.emit(f"MIXED_SLOTS {len(plan) if case.model.num_cores >= len(plan) else 1:x}")

    # The two modes must part somewhere in the model, or the pairs prove nothing
    differing = 0
    for pair in pairs:
        (_, calls_a), = case.model.calls[pair[0]]
        (_, calls_b), = case.model.calls[pair[1]]
        for a, b in zip(calls_a, calls_b):
            differing += int(np.count_nonzero(a.extrinsic != b.extrinsic))
    totals = call_marks(case, [tag for pair in pairs for tag in pair])
    case.echo(f"the model's calls hold {describe_marks(totals)}, and {differing} extrinsics that differ "
              "between the jobs of a pair")
    assert differing > 0 and totals["decisions"] > 0, "the two modes decode alike"
    outcome_check(case, jobs)
    top.calls_seen_check(case, "mixed modes", [descriptor for descriptor, _ in jobs])
    return 800_000


def case_feedback_et(case):
    """Early termination on with feedback: every block's calls, sweeps and stop against the model."""
    profile = feedback_profile(**top.ET_CHOSEN)
    assert top.sched_of(profile) == top.ET_CHOSEN_SCHED | (1 << 15)
    top.bring_up(case)
    case.echo(f"commit the chosen early-termination profile with feedback, SH_SCHED {top.sched_of(profile):#010x}")
    case.load_profile(0, profile)
    case.check(jm.REG_SH_SCHED)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    top.record_checks(case, 0, cpl_base, 4)
    case.emit("ENGINE_LOG 1")

    lengths = (8, 6, 8, 7)
    case.echo(f"{len(lengths)} chains at {ET_EBN0} and 3.0 dB with early termination and feedback")
    jobs = []
    for index, length in enumerate(lengths):
        tag = 0xFB300000 + index
        ebn0 = 3.0 if index == 3 else ET_EBN0
        descriptor = case.decode_job(profile, 0, length, tag=tag, ebn0=ebn0, early=True, skew=(9 * index) % 32)
        jobs.append((descriptor, f"L {length}, SH_SCHED {top.sched_of(profile):#010x}, early termination on, "
                                 f"{ebn0} dB, noise seed {case.name}-{tag}"))
    case.post(0, [descriptor for descriptor, _ in jobs])
    top.slots_busy(case, len(jobs))
    case.settle(2_000_000)
    entries = outcome_check(case, jobs)
    top.calls_seen_check(case, "feedback with early termination", [descriptor for descriptor, _ in jobs])

    # Blocks must stop after different sweep counts, on the CRC and after all sweeps
    fields = [jm.pkg.status_fields(word) for entry in entries for word in entry["status"]]
    calls = sorted({f["calls"] for f in fields})
    stops = [sum(1 for f in fields if f["stop"] == reason) for reason in (0, 1, 2)]
    assert stops[1] > 0 and len(calls) >= 2, f"the chains give too few stops: {stops}, calls {calls}"
    totals = call_marks(case, [descriptor.tag for descriptor, _ in jobs])
    assert totals["decisions"] > 0, "feedback changed no decision"
    case.echo(f"model: of {len(fields)} windows {stops[0]} ran every sweep, {stops[1]} stopped on the CRC and "
              f"{stops[2]} on no change, with calls per block {calls}, and {describe_marks(totals)}")
    return 1_500_000


def case_feedback_abort_window(case):
    """Abort feedback jobs while their windows hold unfinished target blocks."""
    profile = feedback_profile()
    short = feedback_profile(msc=2, w=3, t_len=192, ih=3)
    definite = default_profile()
    top.bring_up(case)
    for slot, item in enumerate((profile, short, definite)):
        case.load_profile(slot, item)
    cpl_base = case.setup_queue(0, desc_log2=3, cpl_log2=3, irq_count=0)
    top.record_checks(case, 0, cpl_base, 3)
    case.emit("ENGINE_LOG 1")
    jobs = [case.decode_job(short, 1, 8, tag=0xFB400000, ebn0=3.5, skew=3),
            case.decode_job(profile, 0, 8, tag=0xFB400001, ebn0=3.5, skew=9),
            case.decode_job(short, 1, 2, tag=0xFB400002, ebn0=3.5, skew=12)]
    case.post(0, jobs)
    case.poll(jm.REG_SLOT_BUSY, 3, 3, 20_000)

    # Feedback keeps the definite call timing, so the abort falls at the same point as in
    # the definite case: in the second window of each chain
    case.echo("abort with both feedback windows holding unfinished target blocks")
    case.wait(1800)
    top.abort_queue(case, 0, jm.Q_CTRL_ABORT | jm.Q_CTRL_IRQ_ENABLE)

    by_tag = {expect.record.tag: expect for expect in case.model.expects}
    case.checks.append({"type": "stop_in_window", "jobs": [
        {"tag": d.tag, "block_calls": list(by_tag[d.tag].block_calls)} for d in jobs[:2]]})

    case.echo("the slots take a feedback and a definite job after the abort")
    case.write(jm.queue_reg(0, jm.Q_CTRL), jm.Q_CTRL_ENABLE | jm.Q_CTRL_IRQ_ENABLE)
    case.ack(0)
    after = [case.decode_job(short, 1, 2, tag=0xFB400010, ebn0=3.0, skew=1),
             case.decode_job(definite, 2, 2, tag=0xFB400011, ebn0=3.0, skew=2)]
    case.post(0, after)
    case.settle()
    top.calls_seen_check(case, "after the abort", after)
    return 600_000


def case_feedback_commit_running(case):
    """Commits that switch a profile slot between the modes while a job of that slot runs."""
    definite = default_profile()
    profile = feedback_profile()
    top.bring_up(case)
    case.load_profile(0, definite)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    top.record_checks(case, 0, cpl_base, 4)
    case.emit("ENGINE_LOG 1")

    jobs = []
    tag = 0xFB600000
    for before, after in ((definite, profile), (profile, definite)):
        running = case.decode_job(before, 0, 8, tag=tag, ebn0=3.0, skew=tag % 32)
        case.echo(f"job {tag:#x} on profile slot 0 with feedback {before.feedback}, then a commit of feedback "
                  f"{after.feedback} to profile slot 0 while it runs")
        case.post(0, [running])

        # Run the job in the model before the commit, since the job keeps its own copy
        case.model.settle()
        case.poll(jm.REG_SLOT_BUSY, 1, 1, 20_000)
        case.wait(2000)
        for addr, value in jm.profile_writes(after):
            case.write(addr, value)
        case.write(jm.REG_COMMIT, 0)
        case.model.settle()
        case.poll(jm.REG_COMMIT_STATUS, 0, jm.COMMIT_STATUS_BUSY)
        case.check(jm.REG_COMMIT_STATUS)
        case.check(jm.REG_SH_SCHED)

        # The model has already run the job, so the harness only waits briefly for it
        case.poll(jm.REG_SLOT_BUSY, 1, 1, 16)

        # A job posted now copies the new profile and runs on the other job slot of the core
        following = case.decode_job(after, 0, 2, tag=tag + 1, ebn0=3.0, skew=(tag + 1) % 32)
        case.post(0, [following])
        case.settle()
        case.ack(0)
        jobs += [(running, f"L 8, feedback {before.feedback}, committed over during the run, 3.0 dB"),
                 (following, f"L 2, feedback {after.feedback}, posted after the commit, 3.0 dB")]
        tag += 0x10

    totals = call_marks(case, [d.tag for d, _ in jobs])
    case.echo(f"the model's calls hold {describe_marks(totals)}")
    assert totals["decisions"] > 0, "feedback changed no decision"
    outcome_check(case, jobs)
    top.calls_seen_check(case, "commit under a running job", [d for d, _ in jobs])
    return 1_000_000


def case_feedback_next_job(case):
    """A slot's next job of the other mode joins it while its last job still runs."""
    definite = default_profile()
    profile = feedback_profile()
    top.bring_up(case)
    case.load_profile(0, definite)
    case.load_profile(1, profile)
    bases = [case.setup_queue(q, irq_count=0, irq=False) for q in range(3)]
    for q, base in enumerate(bases):
        top.record_checks(case, q, base, 4)
    case.emit("ENGINE_LOG 1")

    joined = []
    decodes = []
    for round_index, (old_profile, new_profile) in enumerate(((definite, profile), (profile, definite))):
        old_slot, new_slot = old_profile.feedback, new_profile.feedback
        case.echo(f"a next job with feedback {new_profile.feedback} joins slot 0 of core 0 beside a job with "
                  f"feedback {old_profile.feedback}")
        tag = 0xFBA00000 + (round_index << 4)

        # The old job and the filler take the old mode, the next job the other
        old = case.decode_job(old_profile, old_slot, 6, tag=tag, ebn0=3.0, skew=1)
        filler = case.decode_job(old_profile, old_slot, 10, tag=tag + 1, ebn0=3.0, skew=2)
        case.post(0, [old])
        case.poll(jm.REG_SLOT_BUSY, 1, 1, 20_000)
        case.wait(2000)
        case.post(1, [filler])
        case.poll(jm.REG_SLOT_BUSY, 3, 3, 20_000)
        top.wait_loaded(case, old_profile, [old])
        new = case.decode_job(new_profile, new_slot, 3, tag=tag + 2, ebn0=3.0, skew=3)
        case.post(2, [new])
        case.settle()
        for q in range(3):
            case.ack(q)
        joined.append(new.tag)
        decodes += [old, filler, new]

    case.checks.append({"type": "overlap", "label": "next job of the other mode joins a running slot",
                        "tags": joined})
    totals = call_marks(case, [d.tag for d in decodes])
    case.echo(f"the model's calls hold {describe_marks(totals)}")
    assert totals["decisions"] > 0, "feedback changed no decision"
    top.calls_seen_check(case, "next job of the other mode", decodes)
    return 1_000_000


def case_feedback_reset(case):
    """A reset in the middle of feedback calls, then feedback jobs from the reset state."""
    profile = feedback_profile()
    definite = default_profile()
    top.bring_up(case)
    case.load_profile(0, profile)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    case.dont_care.append((cpl_base, 16 * jm.CPL_BYTES))
    cut = [case.decode_job(profile, 0, 3, tag=0xFB700000 + index, ebn0=3.0, skew=index) for index in range(3)]
    for d in cut:
        case.dont_care += [(d.out_addr, d.out_len), (d.status_addr, d.status_len)]
    case.post(0, cut)

    case.echo("reset while both slots of core 0 run feedback calls")
    case.poll(jm.REG_SLOT_BUSY, 3, 3, 20_000)
    case.wait(1500)
    case.emit("RESET 10 1")
    case.model.reset()
    case.emit("CLEAR_ALLOW")
    case.check(jm.REG_SLOT_BUSY)
    case.check(jm.REG_PROFILE_VALID)

    case.echo("feedback and definite jobs from the reset state")
    case.write(jm.REG_CTRL, 1)
    case.load_profile(0, profile)
    case.load_profile(1, definite)
    cpl_base = case.setup_queue(1, irq_count=0, irq=False)
    top.record_checks(case, 1, cpl_base, 4)
    case.emit("ENGINE_LOG 1")
    jobs = [case.decode_job(profile, 0, 3, tag=0xFB700010, ebn0=3.0, skew=5),
            case.decode_job(definite, 1, 2, tag=0xFB700011, ebn0=3.0, skew=6),
            case.decode_job(profile, 0, 2, tag=0xFB700012, ebn0=3.5, early=True, skew=7)]
    case.post(1, jobs)
    case.settle()
    totals = call_marks(case, [d.tag for d in jobs])
    case.echo(f"the model's calls after the reset hold {describe_marks(totals)}")
    assert totals["decisions"] > 0, "feedback changed no decision"
    top.calls_seen_check(case, "after the reset", jobs)
    return 800_000


def case_feedback_random_init(case):
    """A feedback and a definite decode from a random start state."""
    profile = feedback_profile()
    top.bring_up(case)
    case.load_profile(0, profile)
    case.load_profile(1, default_profile())
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    top.record_checks(case, 0, cpl_base, 4)
    jobs = [case.decode_job(profile, 0, 2, tag=0xFB800000, ebn0=3.0),
            case.decode_job(default_profile(), 1, 2, tag=0xFB800001, ebn0=3.0)]
    case.post(0, jobs)
    case.settle()
    totals = call_marks(case, [d.tag for d in jobs])
    assert totals["decisions"] > 0, "feedback changed no decision"
    case.echo(f"the model's calls hold {describe_marks(totals)}")
    return 300_000


def case_feedback_profiles(case):
    """Feedback on the profiles at the limits, two profiles on each core at once."""
    profiles = [(label, profile.replace(feedback=1)) for label, profile in top.side_profiles()]
    top.bring_up(case)
    for slot, (label, profile) in enumerate(profiles):
        assert not jm.validate(profile), (label, jm.validate(profile))
        case.echo(f"profile slot {slot}: {label}, with feedback")
        case.load_profile(slot, profile)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    top.record_checks(case, 0, cpl_base, 4)
    case.emit("ENGINE_LOG 1")

    case.echo("one feedback job on each profile, posted in pairs")
    plan = [(0, 3, 3.5, False), (1, 2, 3.0, True), (2, 2, 3.5, False), (3, 2, 4.0, False),
            (4, 1, 3.5, False), (5, 1, 3.0, True), (6, 2, 3.0, False), (7, 2, 6.0, True)]
    jobs = [case.decode_job(profiles[slot][1], slot, length, tag=0xFB500000 + index, ebn0=ebn0, early=early,
                            skew=(3 * index) % 32)
            for index, (slot, length, ebn0, early) in enumerate(plan)]
    case.post(0, jobs)
    case.settle(2_000_000)
    case.emit("MIXED_SLOTS 1")

    changed = 0
    for d, (slot, *_) in zip(jobs, plan):
        totals = call_marks(case, [d.tag])
        changed += totals["decisions"]
        case.echo(f"job {d.tag:#x} ({profiles[slot][0]}): the model's calls hold {describe_marks(totals)}")
    assert changed > 0, "feedback changed no decision"
    top.calls_seen_check(case, "feedback profiles", jobs)
    return 2_000_000


def case_feedback_corners(case):
    """Feedback on the corner profiles, a large offset and a lower component with no parity."""
    profiles = [(label, profile.replace(feedback=1)) for label, profile in top.corner_profiles()]
    profiles += [("offset 15", feedback_profile(offset=15)),
                 ("no lower parity", feedback_profile(punct_period=1, punct_mask=(0x1, 0x0), crc_len=24))]
    top.bring_up(case)
    for slot, (label, profile) in enumerate(profiles):
        assert not jm.validate(profile), (label, jm.validate(profile))
        case.echo(f"profile slot {slot}: {label}, with feedback")
        case.load_profile(slot, profile)
        case.check(jm.REG_SH_SCHED)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    top.record_checks(case, 0, cpl_base, 4)
    case.emit("ENGINE_LOG 1")

    plan = [(0, 6, 4.0, False), (0, 4, 3.5, True), (1, 3, 3.0, False), (2, 2, 3.0, True), (3, 2, 3.0, False),
            (4, 2, 5.0, False)]
    jobs = [case.decode_job(profiles[slot][1], slot, length, tag=0xFB900000 + index, ebn0=ebn0, early=early,
                            skew=(11 * index) % 32)
            for index, (slot, length, ebn0, early) in enumerate(plan)]
    case.post(0, jobs)
    case.settle()

    changed = 0
    for d, (slot, *_) in zip(jobs, plan):
        totals = call_marks(case, [d.tag])
        changed += totals["decisions"]
        case.echo(f"job {d.tag:#x} ({profiles[slot][0]}): the model's calls hold {describe_marks(totals)}")
    assert changed > 0, "feedback changed no decision"
    top.calls_seen_check(case, "feedback corners", jobs)
    return 1_000_000


def random_feedback_profile(rng, seed):
    """A valid feedback profile with its fields drawn at random, taps from a seeded search."""
    while True:
        k = int(rng.integers(1, 5))
        j = int(rng.choice((4, 6))) if k <= 2 else 4
        taps, m = build_taps(k, j, seed=seed)
        msc = int(rng.integers(1, 3))
        w = int(rng.integers(msc + 1, 7))
        t_len = 16 * int(rng.integers(msc + 1, min(512, 4096 // w) // 16 + 1))
        crc_len = int(rng.choice([c for c in (0, 16, 24, 32) if c < t_len]))
        ih = int(rng.integers(1, 5))
        period = int(rng.integers(1, 9))
        masks = tuple(int(rng.integers(1, 1 << period)) | 1 for _ in range(2))
        profile = default_profile(k=k, m=m, j=j, taps=taps, msc=msc, w=w, t_len=t_len, iv=int(rng.integers(1, 3)),
                                  ih=ih, min_sweeps=int(rng.integers(1, ih + 1)), crc_len=crc_len,
                                  offset=int(rng.integers(0, 4)), scale=int(rng.integers(8, 17)),
                                  punct_period=period, punct_mask=masks, feedback=1,
                                  first_reverse=int(rng.integers(0, 2)), crc_next=int(rng.integers(0, 2)),
                                  change_window=int(rng.integers(0, 2)))
        if not jm.validate(profile):
            return profile


def case_feedback_random(case):
    """Feedback on eight profiles drawn at random on a fixed seed, two on each core at once."""
    rng = np.random.default_rng(7)
    profiles = [random_feedback_profile(rng, seed) for seed in range(jm.NUM_PROFILES)]
    top.bring_up(case)
    for slot, profile in enumerate(profiles):
        label = (f"k {profile.k}, J {profile.j}, m {profile.m}, m_sc {profile.msc}, w {profile.w}, "
                 f"T {profile.t_len}, I_V {profile.iv}, I_H {profile.ih}, CRC {profile.crc_len}, "
                 f"puncture period {profile.punct_period}, SH_SCHED {top.sched_of(profile):#010x}")
        case.echo(f"profile slot {slot}: {label}")
        case.load_profile(slot, profile)
    cpl_base = case.setup_queue(0, irq_count=0, irq=False)
    top.record_checks(case, 0, cpl_base, 4)
    case.emit("ENGINE_LOG 1")

    jobs = []
    for slot, profile in enumerate(profiles):
        length = int(rng.integers(1, 4))
        ebn0 = float(np.round(rng.uniform(2.5, 4.5), 2))
        jobs.append(case.decode_job(profile, slot, length, tag=0xFBB00000 + slot, ebn0=ebn0,
                                    early=bool(rng.integers(0, 2)), skew=int(rng.integers(0, 32))))
    case.post(0, jobs)
    case.settle(2_000_000)

    changed = 0
    for d in jobs:
        totals = call_marks(case, [d.tag])
        changed += totals["decisions"]
        case.echo(f"job {d.tag:#x}: L {d.chain_length}, early termination {int(d.early)}, the model's calls hold "
                  f"{describe_marks(totals)}")
    assert changed > 0, "feedback changed no decision"
    top.calls_seen_check(case, "random feedback profiles", jobs)
    return 2_000_000


def case_throughput_feedback(case, length=12):
    """The throughput case with the feedback profile."""
    return top.case_throughput(case, length, profile=feedback_profile(), tag_base=0x7100)


def cases(module):
    """The cases by name, given the generator module whose helpers they use."""
    global top
    top = module
    return {
        "feedback_decode": case_feedback_decode,
        "feedback_mixed_core": case_feedback_mixed_core,
        "feedback_et": case_feedback_et,
        "feedback_abort_window": case_feedback_abort_window,
        "feedback_profiles": case_feedback_profiles,
        "feedback_commit_running": case_feedback_commit_running,
        "feedback_reset": case_feedback_reset,
        "feedback_next_job": case_feedback_next_job,
        "feedback_random": case_feedback_random,
        "feedback_corners": case_feedback_corners,
        "feedback_random_init": case_feedback_random_init,
        "throughput_feedback": case_throughput_feedback,
    }
