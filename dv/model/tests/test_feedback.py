"""Decision feedback tests"""

import hashlib

import numpy as np
import pytest

from hnlmodel import Channel, Decoder, default_profile, encode, front_end, front_end_float, run_call
from hnlmodel import job_model as jm
from reference import reference_call
from test_call import profiles, random_inputs

# Digest of definite decoding taken before feedback entered the model
DEFINITE_DIGEST = "b49b2a5659b9171c92c817e3b0134ea4d0a37c852e2789a3518805ed93ffcfd5"


def tiny_profile(**changes):
    return default_profile(t_len=48, **changes)


def position(profile, step, stream):
    return step * profile.k + stream


@pytest.mark.parametrize("name", ["default", "k3j4", "k4j6", "k1j4"])
def test_feedback_call_matches_scalar_reference(name):
    # The k1j4 offset of 15 clears most messages, so every profile also runs with offset 1
    base = profiles()[name].replace(feedback=1)
    rng = np.random.default_rng(100 + len(name))
    negated = 0
    for profile, style in [(p, s) for p in (base, base.replace(offset=1)) for s in ("uniform", "extreme", "edge")]:
        channel, apriori, known, parity = random_inputs(profile, rng, style)
        result = run_call(profile, channel, apriori, known, parity)
        extrinsic, x_hat, e_hat, syndrome, vote = reference_call(profile, channel, apriori, known, parity)
        negated += int(result.flags.corrected.sum())
        print(f"{name} offset {profile.offset} {style}: {int(result.flags.flip.sum())} flips, "
              f"{negated} message signs changed so far")
        assert result.extrinsic.tolist() == extrinsic
        assert result.x_hat.tolist() == x_hat
        assert result.flags.e_hat.tolist() == e_hat
        assert result.flags.syndrome.tolist() == syndrome
        live = ~known
        assert result.flags.vote[live].tolist() == [v for v, k in zip(vote, known) if not k]
        assert not result.flags.flip[known].any()
    assert negated > 0


def test_feedback_float_call_matches_scalar_reference():
    profile = default_profile(feedback=1)
    rng = np.random.default_rng(15)
    channel = rng.normal(1.0, 2.0, profile.t_len)
    apriori = rng.normal(0.0, 3.0, profile.t_len)
    parity = rng.normal(1.0, 2.0, profile.geometry.n_par)
    known = rng.random(profile.t_len) < 0.1
    result = run_call(profile, channel, apriori, known, parity, arithmetic="float")
    extrinsic, x_hat, _, _, _ = reference_call(profile, channel, apriori, known, parity, arithmetic="float")
    assert result.flags.corrected.any()
    assert np.allclose(result.extrinsic, extrinsic)
    assert result.x_hat.tolist() == x_hat


def test_feedback_batch_equals_single_calls():
    profile = default_profile(feedback=1)
    rng = np.random.default_rng(19)
    inputs = [random_inputs(profile, rng, "uniform") for _ in range(4)]
    batch = run_call(profile, *[np.stack(x) for x in zip(*inputs)])
    for index, single in enumerate(inputs):
        result = run_call(profile, *single)
        assert np.array_equal(batch.extrinsic[index], result.extrinsic)
        assert np.array_equal(batch.x_hat[index], result.x_hat)


def test_noiseless_codeword_decodes_unchanged_with_feedback():
    for name, profile in profiles().items():
        profile = profile.replace(feedback=1)
        rng = np.random.default_rng(3)
        payload = rng.integers(0, 2, (1, 3, profile.payload_bits), dtype=np.uint8)
        codeword = encode(profile, payload)
        llr = np.where(codeword.bits == 1, -31, 31)
        decoder_input = front_end(profile, 3, llr)
        result = Decoder(profile, 3).decode(decoder_input.systematic, decoder_input.parity, dump=True)
        print(f"{name}: {len(result.records)} calls")
        assert np.array_equal(result.payload, payload)
        for record in result.records:
            rerun = run_call(profile, record.channel, record.apriori, record.known, record.parity)
            assert not rerun.flags.syndrome.any()
            assert not rerun.flags.e_hat.any()
            assert not rerun.flags.flip.any()


def hand_inputs(profile, strong, flipped, parity_llr):
    """Strong zeros everywhere except weak ones at the flipped (step, stream) bits."""
    channel = np.full(profile.t_len, strong)
    for step, stream in flipped:
        channel[position(profile, step, stream)] = -2
    apriori = np.zeros(profile.t_len, np.int64)
    known = np.zeros(profile.t_len, bool)
    parity = np.full(profile.geometry.n_par, parity_llr)
    return channel, apriori, known, parity


def test_hand_worked_flips_change_message_signs():
    # Default taps, T = 48 (24 steps, groups 0 to 2). Bits A = (step 0, stream 0) and
    # B = (step 3, stream 1) have channel -2, so their checks have syndrome 1 and both flip:
    # A gets -19 -19 -19 +1 (check 3 holds both), vote 2 - 56 = -54.
    definite = tiny_profile()
    feedback = tiny_profile(feedback=1)
    inputs = hand_inputs(definite, 20, ((0, 0), (3, 1)), 20)
    plain = run_call(definite, *inputs)
    fed = run_call(feedback, *inputs)
    a, b = position(definite, 0, 0), position(definite, 3, 1)
    assert fed.flags.flip[[a, b]].tolist() == [1, 1]
    assert fed.flags.flip.sum() == 2
    assert plain.flags.message_sum[a] == fed.flags.message_sum[a] == -56

    # Row before: bit (8, 0) in group 1 reads check 12 (tap 4), which holds A from group 0.
    # Definite message -1 (min others |r_A| = 2, offset 1), corrected to +1, so 19+19+19+1.
    row_before = position(definite, 8, 0)
    assert plain.flags.message_sum[row_before] == 56
    assert fed.flags.message_sum[row_before] == 58
    assert fed.flags.corrected[:, row_before].tolist() == [False, False, True, False]
    assert fed.flags.vote[row_before] == 78
    assert fed.extrinsic[row_before] == 44 and plain.extrinsic[row_before] == 42

    # m steps back: bit (16, 1) in group 2 reads check 16 (tap 0), whose member B sits
    # 13 = m steps before it, two groups back.
    m_back = position(definite, 16, 1)
    assert plain.flags.message_sum[m_back] == 56
    assert fed.flags.message_sum[m_back] == 58
    assert fed.flags.corrected[:, m_back].tolist() == [True, False, False, False]

    # Own group: bit (5, 1) reads checks 5 and 12, holding B and A of its own group 0.
    own = position(definite, 5, 1)
    assert plain.flags.message_sum[own] == fed.flags.message_sum[own] == 36
    assert not fed.flags.corrected[:, own].any()

    # Only the later-group members of checks 10, 12 and 16 change. Check 3 holds both A and B,
    # so its feedback parity is 0, and checks 0, 4 and 5 have members in group 0 alone.
    later = ((8, 0), (8, 1), (9, 0), (9, 1), (10, 0), (10, 1), (12, 0), (12, 1), (13, 0), (14, 1), (16, 0),
             (16, 1))
    changed = fed.flags.message_sum != plain.flags.message_sum
    assert set(np.flatnonzero(changed).tolist()) == {position(definite, *bit) for bit in later}
    assert np.array_equal(fed.flags.syndrome, plain.flags.syndrome)


def test_zero_vote_after_correction_decides_no_error():
    # Strong bits at 10 give messages of 9. Bit (8, 0) has r = 10 - 38 = -28 and the messages
    # +9 +9 +9 and -1 from check 12, which feedback from A turns into +1: V = -28 + 28 = 0.
    definite = tiny_profile()
    feedback = tiny_profile(feedback=1)
    channel, apriori, known, parity = hand_inputs(definite, 10, ((0, 0), (3, 1)), 10)
    target = position(definite, 8, 0)
    apriori[target] = -38
    plain = run_call(definite, channel, apriori, known, parity)
    fed = run_call(feedback, channel, apriori, known, parity)
    assert fed.flags.flip[position(definite, 0, 0)] == 1
    assert plain.flags.vote[target] == -2 and plain.flags.e_hat[target] == 1
    assert fed.flags.vote[target] == 0 and fed.flags.e_hat[target] == 0
    assert fed.x_hat[target] == 0
    assert fed.flags.flip[target] == 1
    _, x_hat, e_hat, _, vote = reference_call(feedback, channel, apriori, known, parity)
    assert vote[target] == 0 and e_hat[target] == 0 and x_hat[target] == 0


def test_flips_never_come_from_known_zeros_or_parity():
    # A known zero with a wrong-looking LLR and an erased parity must not change any sign.
    profile = tiny_profile(feedback=1)
    channel, apriori, known, parity = hand_inputs(profile, 20, (), 20)
    known[position(profile, 0, 0)] = True
    channel[position(profile, 0, 0)] = -20
    parity[5] = 0
    result = run_call(profile, channel, apriori, known, parity)
    assert not result.flags.flip.any()
    assert not result.flags.corrected.any()


def definite_outputs():
    """Extrinsics and decisions of definite calls and decodes on fixed inputs."""
    digest = hashlib.sha256()
    for name in ("default", "k3j4", "k4j6", "k1j4"):
        profile = profiles()[name]
        rng = np.random.default_rng(len(name) + 40)
        for style in ("uniform", "extreme", "edge"):
            result = run_call(profile, *random_inputs(profile, rng, style))
            digest.update(result.extrinsic.astype(np.int16).tobytes())
            digest.update(result.x_hat.astype(np.uint8).tobytes())
    profile = default_profile()
    rng = np.random.default_rng(41)
    payload = rng.integers(0, 2, (2, 4, profile.payload_bits), dtype=np.uint8)
    codeword = encode(profile, payload)
    channel = Channel(2.4, codeword.layout.rate)
    llr = channel.llr(codeword.bits, "feedback-definite")
    fixed = front_end(profile, 4, channel.quantize(llr))
    result = Decoder(profile, 4).decode(fixed.systematic, fixed.parity)
    digest.update(result.x_hat.tobytes())
    digest.update(result.status.tobytes())
    floating = front_end_float(profile, 4, llr)
    result = Decoder(profile, 4, "float").decode(floating.systematic, floating.parity)
    digest.update(result.x_hat.tobytes())
    return digest.hexdigest()


def test_definite_results_unchanged():
    digest = definite_outputs()
    print(f"definite digest {digest}")
    assert digest == DEFINITE_DIGEST


def test_feedback_bit_in_sh_sched():
    profile = default_profile(feedback=1)
    writes = dict(jm.profile_writes(profile))
    assert writes[jm.REG_SH_SCHED] >> 15 & 1 == 1
    assert dict(jm.profile_writes(default_profile()))[jm.REG_SH_SCHED] >> 15 & 1 == 0
    model = jm.JobModel(8)
    for addr, value in jm.profile_writes(profile):
        model.write(addr, value)
    shadow = model.shadow_profile()
    assert shadow.feedback == 1
    assert dict(jm.profile_writes(shadow))[jm.REG_SH_SCHED] == writes[jm.REG_SH_SCHED]


def test_feedback_dump_replays_against_independent_stores():
    from test_decoder import chain, replay
    profile = default_profile(t_len=128, w=4, iv=2, ih=3, feedback=1)
    chain_length = 4
    payload, _, decoder_input = chain(profile, chain_length, 2.5, 31)
    result = Decoder(profile, chain_length).decode(decoder_input.systematic, decoder_input.parity, dump=True)
    outputs = replay(profile, chain_length, decoder_input, result, check_every=3)
    for target in range(chain_length):
        assert np.array_equal(result.x_hat[0, target], outputs[target])
    flips = sum(int(run_call(profile, r.channel, r.apriori, r.known, r.parity).flags.flip.sum())
                for r in result.records)
    print(f"{len(result.records)} feedback calls replayed, {flips} flips")
    assert flips > 0


@pytest.mark.parametrize("msc", [1, 2])
def test_feedback_early_termination_follows_the_records(msc):
    from test_early_termination import CHOSEN, check_against_records
    profile = default_profile(msc=msc, w=3, t_len=128, feedback=1, **CHOSEN)
    check_against_records(profile, 6, 4.0, 90 + msc)


@pytest.mark.parametrize("row_steps", [1, 4, 16])
def test_other_group_sizes_give_other_results(row_steps, monkeypatch):
    # A feedback stage that grouped steps differently must fail the engine vectors
    from hnlmodel import constants as pkg
    rng = np.random.default_rng(23)
    inputs = random_inputs(default_profile(), rng, "uniform")
    agreed = run_call(default_profile(feedback=1), *inputs)
    monkeypatch.setattr(pkg, "STEPS_PER_ROW", row_steps)
    other = run_call(default_profile(feedback=1), *inputs)
    differ = int(np.sum(other.extrinsic != agreed.extrinsic))
    print(f"groups of {row_steps} steps: {differ} extrinsics differ")
    assert differ > 0
