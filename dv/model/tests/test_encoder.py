"""Encoder and front-end tests"""

import numpy as np

from hnlmodel import (ChainLayout, Channel, crc_register, default_profile, encode, front_end, harq_combine,
                      pack_bits)


def scalar_encode(profile, payload):
    """Transmitted bits of a chain, written out from the construction rules."""
    k, t_len, msc = profile.k, profile.t_len, profile.msc
    chain_length = len(payload)
    groups = t_len // 16
    start = [16 * ((s * groups) // (msc + 1)) for s in range(msc + 1)] + [t_len]
    blocks = []
    for bits in payload:
        bits = [int(b) for b in bits]
        c = profile.crc_len
        if c:
            register = crc_register(bits, c, profile.crc_poly, profile.crc_init)
            bits += [(register >> (c - 1 - i)) & 1 for i in range(c)]
        blocks.append(bits)

    def block_bit(t, position):
        return blocks[t][position] if 0 <= t < chain_length else 0

    steps = -(-t_len // k)
    n_par = steps + profile.m
    stream = []
    for t in range(chain_length + msc):
        if t < chain_length:
            stream += blocks[t]
        for component in range(2):
            column = []
            for position in range(t_len):
                s = max(x for x in range(msc + 1) if start[x] <= position)
                source = position if component == 0 else profile.perm[position]
                column.append(block_bit(t - s, source))
            mask = profile.punct_mask[component]
            for n in range(n_par):
                value = 0
                for i in range(k):
                    for b in profile.taps[i][:profile.j]:
                        step = n - b
                        if 0 <= step < steps and step * k + i < t_len:
                            value ^= column[step * k + i]
                if (mask >> (n % profile.punct_period)) & 1:
                    stream.append(value)
    return np.array(stream, np.uint8)


def test_encoder_matches_construction():
    rng = np.random.default_rng(21)
    cases = [
        default_profile(),
        default_profile(msc=2, w=3, t_len=96, crc_len=24, punct_period=3, punct_mask=(0b101, 0b011)),
        default_profile(k=3, m=35, taps=((0, 1, 6, 8), (0, 3, 12, 16), (0, 10, 21, 35)), t_len=208, crc_len=0),
    ]
    for profile in cases:
        payload = rng.integers(0, 2, (3, profile.payload_bits), dtype=np.uint8)
        codeword = encode(profile, payload)
        expected = scalar_encode(profile, payload)
        print(f"k={profile.k} msc={profile.msc} T={profile.t_len}: {expected.size} bits")
        assert np.array_equal(codeword.bits, expected)
        assert codeword.bits.size == ChainLayout(profile, 3).stream_length


def test_packing_lsb_first():
    bits = np.array([1, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1], np.uint8)
    assert pack_bits(bits).tolist() == [0x01, 0x06]


def test_noiseless_stream_decodes_to_hard_decisions():
    profile = default_profile(punct_period=4, punct_mask=(0b0111, 0b1101))
    payload = np.random.default_rng(3).integers(0, 2, (2, profile.payload_bits), dtype=np.uint8)
    codeword = encode(profile, payload)
    stream = np.where(codeword.bits, -100, 100).astype(np.int8)
    decoder_input = front_end(profile, 2, stream)
    assert np.array_equal(decoder_input.systematic < 0, codeword.blocks)
    assert np.abs(decoder_input.systematic).max() == 31
    layout = ChainLayout(profile, 2)
    g = profile.geometry
    for component in range(2):
        kept = decoder_input.parity[component][:, g.kept[component]]
        assert np.array_equal(kept < 0, codeword.parity[component][:, g.kept[component]])
        assert (decoder_input.parity[component][:, ~g.kept[component]] == 0).all()
    assert decoder_input.harq.size == layout.depunctured_length


def test_harq_combining():
    assert harq_combine(np.array([100, -100, 5, 0]), np.array([100, -100, -7, 0])).tolist() == [127, -127, -2, 0]
    profile = default_profile(punct_period=2, punct_mask=(0b01, 0b10))
    payload = np.zeros((2, profile.payload_bits), np.uint8)
    codeword = encode(profile, payload)
    channel = Channel(1.0, codeword.layout.rate)
    first = channel.transmit(codeword.bits, "harq/first")
    second = channel.transmit(codeword.bits, "harq/second")
    stored = front_end(profile, 2, first).harq
    combined = front_end(profile, 2, second, stored)
    layout = codeword.layout
    expected = np.clip(layout.depuncture(first).astype(int) + layout.depuncture(second).astype(int), -127, 127)
    assert np.array_equal(combined.harq, expected)
    assert np.array_equal(combined.systematic, np.clip(layout.split(expected)[0], -31, 31))


def test_channel_is_fixed_by_seed_name():
    channel = Channel(2.0, 0.5)
    bits = np.zeros(1000, np.uint8)
    assert np.array_equal(channel.transmit(bits, "a"), channel.transmit(bits, "a"))
    assert not np.array_equal(channel.transmit(bits, "a"), channel.transmit(bits, "b"))
    llr = channel.llr(bits, "a")
    assert np.array_equal(channel.quantize(llr), np.clip(np.floor(4.0 * llr + 0.5), -127, 127))
