"""Decoder schedule tests"""

import functools
import os
import time

import numpy as np

from hnlmodel import Channel, Decoder, buffer_rows, decode, default_profile, encode, run_call
from hnlmodel import constants as pkg
from hnlmodel.dump import read_calls, write_calls
from chains import chain as coded_chain
from reference import reference_call


chain = functools.partial(coded_chain, stream="decoder-test")


def expected_order(profile, chain_length, sweeps):
    """(target, sweep, column, exchange, component) of every call, from the schedule rules."""
    order = []
    for target in range(chain_length):
        last = min(target + profile.w - 1, chain_length + profile.msc - 1)
        for sweep in range(1, sweeps[target] + 1):
            columns = list(range(target, last + 1))
            if sweep % 2 == 0:
                columns.reverse()
            for column in columns:
                for exchange in range(profile.iv):
                    order += [(target, sweep, column, exchange, 0), (target, sweep, column, exchange, 1)]
    return order


def replay(profile, chain_length, decoder_input, result, check_every=1):
    """Rebuild the stores from the call records alone and check every record against them."""
    t_len, msc = profile.t_len, profile.msc
    groups = t_len // 16
    start = [16 * ((s * groups) // (msc + 1)) for s in range(msc + 1)] + [t_len]
    subblock = np.searchsorted(start, np.arange(t_len), side="right") - 1
    perm = np.array(profile.perm)
    systematic = decoder_input.systematic
    stores = [np.zeros((chain_length, t_len), int), np.zeros((chain_length, t_len), int)]
    decisions = (systematic < 0).astype(int)
    outputs = {}
    for index, record in enumerate(result.records):
        column, component = record.column, record.component
        block = column - subblock
        live = (block >= 0) & (block < chain_length)
        bit = np.arange(t_len) if component == 0 else perm
        rows, cols = block[live], bit[live]
        assert np.array_equal(record.known, ~live)
        for name in ("channel", "apriori", "extrinsic", "x_hat"):
            assert not getattr(record, name)[~live].any(), name
        assert np.array_equal(record.channel[live], systematic[rows, cols])
        assert np.array_equal(record.apriori[live], stores[1 - component][rows, cols])
        assert np.array_equal(record.parity, decoder_input.parity[component, column])
        if index % check_every == 0:
            channel = np.where(live, record.channel, 0)
            apriori = np.where(live, record.apriori, 0)
            extrinsic, x_hat, _, _, _ = reference_call(profile, channel, apriori, ~live, record.parity)
            assert record.extrinsic.tolist() == extrinsic
            assert record.x_hat.tolist() == x_hat
        stores[component][rows, cols] = record.extrinsic[live]
        if component == 1:
            mine = live & (block == record.target)
            old = decisions[block[mine], bit[mine]]
            assert record.changed == bool((old != record.x_hat[mine]).any())
            decisions[rows, cols] = record.x_hat[live]
        outputs[record.target] = decisions[record.target].copy()
    return outputs


def test_dump_replays_against_independent_stores():
    profile = default_profile(t_len=128, w=4, iv=2, ih=3, msc=1)
    chain_length = 4
    payload, codeword, decoder_input = chain(profile, chain_length, 2.5, 31)
    result = Decoder(profile, chain_length).decode(decoder_input.systematic, decoder_input.parity, dump=True)
    order = [(r.target, r.sweep, r.column, r.exchange, r.component) for r in result.records]
    assert order == expected_order(profile, chain_length, [3] * chain_length)
    outputs = replay(profile, chain_length, decoder_input, result, check_every=3)
    for target in range(chain_length):
        assert np.array_equal(result.x_hat[0, target], outputs[target])
    print(f"{len(result.records)} calls replayed, {int((result.payload[0] != payload).sum())} bit errors")


def test_dump_file_round_trip(tmp_path):
    profile = default_profile(t_len=64, crc_len=0)
    payload, codeword, decoder_input = chain(profile, 2, 2.0, 8)
    result = Decoder(profile, 2).decode(decoder_input.systematic, decoder_input.parity, dump=True)
    path = os.path.join(tmp_path, "calls.txt")
    write_calls(path, profile, result.records)
    records = read_calls(path)
    assert len(records) == len(result.records)
    for read, record in zip(records, result.records):
        for name in ("channel", "apriori", "extrinsic", "x_hat", "parity", "known"):
            assert np.array_equal(read[name], getattr(record, name)), name
        assert (read["target"], read["sweep"], read["column"], read["exchange"], read["component"]) == \
            (record.target, record.sweep, record.column, record.exchange, record.component)


def test_noiseless_chain_stops_after_one_sweep():
    profile = default_profile(min_sweeps=1)
    chain_length = 5
    payload, codeword, decoder_input = chain(profile, chain_length, 0, 4, noiseless=True)
    result = decode(profile, decoder_input.systematic, decoder_input.parity, early=True, dump=True)
    assert np.array_equal(result.payload[0], payload)
    assert (result.crc == pkg.BLK_CRC_PASS).all()
    assert (result.stop == pkg.BLK_STOP_CRC).all()
    assert (result.sweeps == 1).all()
    for record in result.records:
        rerun = run_call(profile, record.channel, record.apriori, record.known, record.parity)
        assert not rerun.flags.syndrome.any()
        assert not rerun.flags.e_hat.any()
    print("status", [format(int(x), "08x") for x in result.status[0]])


def test_chain_ends_with_msc2_and_minimum_window():
    profile = default_profile(msc=2, w=3, t_len=48, crc_len=16)
    chain_length = 4
    payload, codeword, decoder_input = chain(profile, chain_length, 0, 12, noiseless=True)
    result = decode(profile, decoder_input.systematic, decoder_input.parity)
    assert np.array_equal(result.payload[0], payload)

    payload, codeword, decoder_input = chain(profile, chain_length, 4.0, 12)
    result = decode(profile, decoder_input.systematic, decoder_input.parity, dump=True)
    print(f"{int((result.payload[0] != payload).sum())} bit errors at 4 dB")
    columns = {r.column for r in result.records}
    assert columns == set(range(chain_length + 2))
    first = [r for r in result.records if r.column == 0][0]
    last = [r for r in result.records if r.column == chain_length + 1][0]
    subblock = profile.geometry.subblock
    assert np.array_equal(first.known, subblock >= 1)
    assert np.array_equal(last.known, subblock <= 1)
    assert (result.calls == 2 * 3 * profile.iv * profile.ih).all()
    replay(profile, chain_length, decoder_input, result, check_every=7)


def test_window_shrinks_at_chain_end():
    profile = default_profile(msc=1, w=5, t_len=64)
    chain_length = 5
    _, _, decoder_input = chain(profile, chain_length, 4.0, 13)
    result = decode(profile, decoder_input.systematic, decoder_input.parity)
    widths = [min(t + 4, chain_length) - t + 1 for t in range(chain_length)]
    assert result.calls[0].tolist() == [2 * w * profile.ih for w in widths]
    assert widths == [5, 5, 4, 3, 2]


def test_early_termination_without_crc():
    profile = default_profile(crc_len=0, min_sweeps=2)
    chain_length = 4
    payload, codeword, decoder_input = chain(profile, chain_length, 0, 14, noiseless=True)
    result = decode(profile, decoder_input.systematic, decoder_input.parity, early=True)
    assert (result.crc == pkg.BLK_CRC_NONE).all()
    assert (result.stop == pkg.BLK_STOP_NO_CHANGE).all()
    assert (result.sweeps == 2).all()
    assert result.calls[0].tolist() == [12, 12, 12, 8]

    # noisy: the CRC rule never fires without a CRC
    payload, codeword, decoder_input = chain(profile, 6, 3.0, 15)
    result = decode(profile, decoder_input.systematic, decoder_input.parity, early=True)
    assert (result.crc == pkg.BLK_CRC_NONE).all()
    assert (result.stop != pkg.BLK_STOP_CRC).all()
    assert (result.sweeps >= 2).all()
    print("stop reasons", result.stop[0].tolist(), "sweeps", result.sweeps[0].tolist())


def test_disagreeing_votes_stop_on_no_change():
    profile = default_profile(crc_len=0, min_sweeps=1)
    chain_length = 3
    _, codeword, decoder_input = chain(profile, chain_length, 0, 16, noiseless=True)
    systematic = np.full_like(decoder_input.systematic, 20)
    parity = np.full_like(decoder_input.parity, 20)

    # a weak bit of block 0 whose upper checks all carry a strong wrong parity
    position = 60
    stream, step = position % profile.k, position // profile.k
    systematic[0, position] = 2
    for b in profile.taps[stream]:
        parity[0, 0, step + b] = -20
    result = decode(profile, systematic, parity, early=True, dump=True)

    exchanges = [r for r in result.records if r.target == 0 and r.column == 0]
    upper = [r.x_hat[position] for r in exchanges if r.component == 0]
    lower = [r.x_hat[position] for r in exchanges if r.component == 1]
    print("upper decisions", upper, "lower decisions", lower)
    assert upper and all(x == 1 for x in upper)
    assert lower and all(x == 0 for x in lower)
    assert result.stop[0, 0] == pkg.BLK_STOP_NO_CHANGE
    assert result.sweeps[0, 0] == 1
    assert result.calls[0, 0] == 2 * profile.w * profile.iv
    assert result.x_hat[0, 0, position] == 0


def test_status_word_layout():
    profile = default_profile(min_sweeps=2)
    _, _, decoder_input = chain(profile, 4, 3.2, 18)
    result = decode(profile, decoder_input.systematic, decoder_input.parity, early=True)
    for word, crc, stop, sweeps, calls in zip(result.status[0], result.crc[0], result.stop[0], result.sweeps[0],
                                             result.calls[0]):
        assert pkg.status_fields(int(word)) == {"crc": crc, "stop": stop, "sweeps": sweeps, "calls": calls}
        assert int(word) == pkg.status_word(crc, stop, sweeps, calls)
        assert int(word) & ~0x01FF0F0F == 0


def test_float_mode_decodes_clean_chain():
    profile = default_profile()
    payload = np.random.default_rng(19).integers(0, 2, (3, profile.payload_bits), dtype=np.uint8)
    codeword = encode(profile, payload)
    llr = Channel(4.5, codeword.layout.rate).llr(codeword.bits, "float-clean")
    from hnlmodel import front_end_float
    decoder_input = front_end_float(profile, 3, llr)
    result = decode(profile, decoder_input.systematic, decoder_input.parity, arithmetic="float")
    assert np.array_equal(result.payload[0], payload)


def test_batch_equals_single_chains():
    profile = default_profile(min_sweeps=1)
    inputs = [chain(profile, 3, 3.0, 40 + x)[2] for x in range(3)]
    systematic = np.stack([x.systematic for x in inputs])
    parity = np.stack([x.parity for x in inputs])
    batch = decode(profile, systematic, parity, early=True)
    for index, decoder_input in enumerate(inputs):
        single = decode(profile, decoder_input.systematic, decoder_input.parity, early=True)
        assert np.array_equal(batch.x_hat[index], single.x_hat[0])
        assert np.array_equal(batch.status[index], single.status[0])


def test_default_chain_speed():
    profile = default_profile()
    _, _, decoder_input = chain(profile, 100, 3.0, 20)
    start = time.time()
    decode(profile, decoder_input.systematic, decoder_input.parity)
    elapsed = time.time() - start
    print(f"400 x 100 chain decoded in {elapsed:.2f} s")
    assert elapsed < 10.0


def legal_profiles():
    for msc in (1, 2):
        for t_len in range(16 * (msc + 1), 1025, 16):
            for w in range(msc + 1, 7):
                if w * t_len <= 4096:
                    yield t_len, w, msc


def test_window_buffers_fit_the_store():
    count = 0
    for t_len, w, msc in legal_profiles():
        rows = (w + msc + 1) * buffer_rows(t_len)
        assert rows == (w + msc + 1) * 8 * -(-t_len // 128)
        assert rows <= pkg.STORE_ROWS_PER_SLOT, (t_len, w, msc, rows)
        count += 1
    print(f"{count} legal (T, w, m_sc) fit in {pkg.STORE_ROWS_PER_SLOT} rows")
