"""Single call tests"""

import numpy as np
import pytest

from hnlmodel import (Channel, build_taps, closest_taps, default_profile, encode, front_end, front_end_float,
                      run_call)
from reference import reference_call


def profiles():
    k3, m3 = build_taps(3, 4, seed=0)
    k4, m4, _ = closest_taps(4, 6, seed=0)
    return {
        "default": default_profile(),
        "k3j4": default_profile(k=3, m=m3, j=4, taps=k3, t_len=208, offset=3, scale=21),
        "k4j6": default_profile(k=4, m=m4, j=6, taps=k4, t_len=256, w=4, offset=0, scale=31),
        "k1j4": default_profile(k=1, m=8, j=4, taps=((0, 1, 6, 8),), t_len=64, offset=15, scale=0),
    }


def random_inputs(profile, rng, style):
    g = profile.geometry
    if style == "uniform":
        channel = rng.integers(-31, 32, profile.t_len)
        apriori = rng.integers(-63, 64, profile.t_len)
        parity = rng.integers(-31, 32, g.n_par)
    else:
        channel = rng.choice([-31, -1, 0, 1, 2, 31], profile.t_len)
        apriori = rng.choice([-63, -31, -1, 0, 1, 63], profile.t_len)
        parity = rng.choice([-31, -1, 0, 1, 31], g.n_par)
    known = rng.random(profile.t_len) < 0.15
    if style == "edge":
        known |= g.subblock >= 1
    return channel, apriori, known, parity


@pytest.mark.parametrize("name", ["default", "k3j4", "k4j6", "k1j4"])
def test_call_matches_scalar_reference(name):
    profile = profiles()[name]
    rng = np.random.default_rng(len(name))
    for style in ("uniform", "extreme", "edge"):
        channel, apriori, known, parity = random_inputs(profile, rng, style)
        result = run_call(profile, channel, apriori, known, parity)
        extrinsic, x_hat, e_hat, syndrome, vote = reference_call(profile, channel, apriori, known, parity)
        print(f"{name} {style}: {int(result.flags.e_hat.sum())} error decisions")
        assert result.extrinsic.tolist() == extrinsic
        assert result.x_hat.tolist() == x_hat
        assert result.flags.e_hat.tolist() == e_hat
        assert result.flags.syndrome.tolist() == syndrome
        live = ~known
        assert result.flags.vote[live].tolist() == [v for v, k in zip(vote, known) if not k]
        assert (np.abs(result.extrinsic) <= 63).all()


def test_float_call_matches_scalar_reference():
    profile = default_profile()
    rng = np.random.default_rng(5)
    channel = rng.normal(1.0, 2.0, profile.t_len)
    apriori = rng.normal(0.0, 3.0, profile.t_len)
    parity = rng.normal(1.0, 2.0, profile.geometry.n_par)
    known = rng.random(profile.t_len) < 0.1
    result = run_call(profile, channel, apriori, known, parity, arithmetic="float")
    extrinsic, x_hat, _, _, _ = reference_call(profile, channel, apriori, known, parity, arithmetic="float")
    assert np.allclose(result.extrinsic, extrinsic)
    assert result.x_hat.tolist() == x_hat


def test_batch_equals_single_calls():
    profile = default_profile()
    rng = np.random.default_rng(9)
    inputs = [random_inputs(profile, rng, "uniform") for _ in range(4)]
    batch = run_call(profile, *[np.stack(x) for x in zip(*inputs)])
    for index, single in enumerate(inputs):
        result = run_call(profile, *single)
        assert np.array_equal(batch.extrinsic[index], result.extrinsic)
        assert np.array_equal(batch.x_hat[index], result.x_hat)


def test_noiseless_codeword_has_zero_syndromes():
    for name, profile in profiles().items():
        payload = np.random.default_rng(1).integers(0, 2, (3, profile.payload_bits), dtype=np.uint8)
        codeword = encode(profile, payload)
        decoder_input = front_end(profile, 3, np.where(codeword.bits, -31, 31))
        for component in range(2):
            for column in range(3 + profile.msc):
                bits = codeword.columns[component, column]
                channel = np.where(bits, -31, 31)
                result = run_call(profile, channel, np.zeros(profile.t_len, int), np.zeros(profile.t_len, bool),
                                  decoder_input.parity[component, column])
                assert not result.flags.syndrome.any()
                assert not result.flags.e_hat.any()
                assert np.array_equal(result.x_hat, bits)
        print(f"{name}: every column has zero syndromes and decodes unchanged")


def test_zero_vote_decides_no_error():
    profile = default_profile()
    g = profile.geometry
    position = 100
    stream, step = position % 2, position // 2
    channel = np.full(profile.t_len, 31)
    channel[position] = 3
    parity = np.full(g.n_par, 31)
    taps = profile.taps[stream]

    # one check says error with weight 3, the other three have erased parity
    parity[step + taps[0]] = -4
    for b in taps[1:]:
        parity[step + b] = 0
    result = run_call(profile, channel, np.zeros(profile.t_len, int), np.zeros(profile.t_len, bool), parity)
    assert result.flags.message_sum[position] == -3
    assert result.flags.vote[position] == 0
    assert result.flags.e_hat[position] == 0
    assert result.x_hat[position] == 0

    # the same with a hard decision of 1 keeps x_hat = 1
    channel[position] = -3
    parity[step + taps[0]] = 4
    result = run_call(profile, channel, np.zeros(profile.t_len, int), np.zeros(profile.t_len, bool), parity)
    assert result.flags.vote[position] == 0
    assert result.x_hat[position] == 1


def test_zero_votes_in_random_calls():
    profile = default_profile(offset=0)
    rng = np.random.default_rng(17)
    found = 0
    for _ in range(20):
        channel = rng.integers(-3, 4, profile.t_len)
        apriori = rng.integers(-3, 4, profile.t_len)
        parity = rng.integers(-3, 4, profile.geometry.n_par)
        known = np.zeros(profile.t_len, bool)
        result = run_call(profile, channel, apriori, known, parity)
        zero = result.flags.vote == 0
        found += int(zero.sum())
        assert not result.flags.e_hat[zero].any()
        assert np.array_equal(result.x_hat[zero], (channel[zero] < 0).astype(np.uint8))
    print(f"{found} zero votes")
    assert found > 0


def test_erased_checks_have_zero_weight():
    profile = default_profile(punct_mask=(0, 0xFFFFFFFF))
    payload = np.random.default_rng(2).integers(0, 2, (2, profile.payload_bits), dtype=np.uint8)
    codeword = encode(profile, payload)
    channel = Channel(2.0, codeword.layout.rate)
    decoder_input = front_end(profile, 2, channel.transmit(codeword.bits, "erased"))
    assert (decoder_input.parity[0] == 0).all()
    rng = np.random.default_rng(4)
    channel_llr = decoder_input.systematic[0]
    apriori = rng.integers(-63, 64, profile.t_len)
    result = run_call(profile, channel_llr, apriori, np.zeros(profile.t_len, bool), decoder_input.parity[0, 0])
    assert (result.flags.message_sum == 0).all()
    assert (result.extrinsic == 0).all()
    assert np.array_equal(result.x_hat, (result.flags.vote < 0) ^ (channel_llr < 0))


def test_fixed_inputs_are_range_checked():
    profile = default_profile()
    zeros = np.zeros(profile.t_len, int)
    with pytest.raises(ValueError):
        run_call(profile, zeros + 32, zeros, zeros.astype(bool), np.zeros(profile.geometry.n_par, int))
    with pytest.raises(ValueError):
        run_call(profile, zeros, zeros - 64, zeros.astype(bool), np.zeros(profile.geometry.n_par, int))


def test_float_front_end_keeps_real_values():
    profile = default_profile()
    codeword = encode(profile, np.zeros((2, profile.payload_bits), np.uint8))
    llr = Channel(2.0, codeword.layout.rate).llr(codeword.bits, "float")
    decoder_input = front_end_float(profile, 2, llr)
    assert np.array_equal(decoder_input.systematic[0], llr[:profile.t_len])
