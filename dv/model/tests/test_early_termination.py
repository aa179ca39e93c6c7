"""Early termination tests"""

import functools

import numpy as np
import pytest

from hnlmodel import Decoder, default_profile
from hnlmodel import constants as pkg
from hnlmodel.crc import crc_bits
from hnlmodel.decoder import SCOPE_NEXT, SCOPE_TARGET, SCOPE_WINDOW, StopRule

from chains import chain as coded_chain

CHOSEN = dict(min_sweeps=1, change_window=1, crc_next=1, first_reverse=1)


chain = functools.partial(coded_chain, stream="et-test")


def crc_passes(profile, bits):
    if not profile.crc_len:
        return False
    payload = bits[:profile.payload_bits]
    expected = crc_bits(payload, profile.crc_len, profile.crc_poly, profile.crc_init)
    return bool((expected == bits[profile.payload_bits:]).all())


def expected_stops(profile, rule, chain_length, decoder_input, records):
    """Stop reason and sweeps of every window, rebuilt from the call records alone.

    A lower call writes the decisions of the target and later blocks only.
    """
    t_len, msc, w = profile.t_len, profile.msc, profile.w
    groups = t_len // 16
    start = [16 * ((s * groups) // (msc + 1)) for s in range(msc + 1)] + [t_len]
    subblock = np.searchsorted(start, np.arange(t_len), side="right") - 1
    perm = np.array(profile.perm)
    decisions = (decoder_input.systematic < 0).astype(int)
    stops, sweeps = [], []
    flags = set()

    # sweep ends are where the sweep or the target changes
    ends = [index for index in range(len(records))
            if index + 1 == len(records) or (records[index + 1].target, records[index + 1].sweep)
            != (records[index].target, records[index].sweep)]
    for index, record in enumerate(records):
        if record.component == 1:
            block = record.column - subblock
            live = (block >= record.target) & (block < chain_length)
            old = decisions[block[live], perm[live]]
            for owner in set(block[live][old != record.x_hat[live]].tolist()):
                flags.add(owner)
            decisions[block[live], perm[live]] = record.x_hat[live]
        if index not in ends:
            continue

        target, sweep = record.target, record.sweep
        if len(stops) == target:
            stops.append(pkg.BLK_STOP_ALL_SWEEPS)
            sweeps.append(0)
        sweeps[target] = sweep
        changed = {SCOPE_TARGET: target in flags, SCOPE_NEXT: bool(flags & {target, target + 1}),
                   SCOPE_WINDOW: bool(flags)}
        flags = set()
        reverse = (sweep % 2 == 0) != bool(profile.first_reverse)
        due = sweep >= rule.min_sweeps and (reverse or not rule.reverse_only)
        if not due:
            continue
        present = target + 1 < chain_length
        received = sum(sweeps[max(0, target + 2 - w):target]) + sweep
        if present and received < rule.next_floor:
            continue
        passed = crc_passes(profile, decisions[target])
        if rule.crc_scope == SCOPE_NEXT and present:
            passed = passed and crc_passes(profile, decisions[target + 1])
        unchanged = rule.change_scope is not None and sweep > rule.change_delay and not changed[rule.change_scope]
        stops[target] = pkg.BLK_STOP_CRC if passed else pkg.BLK_STOP_NO_CHANGE if unchanged else \
            pkg.BLK_STOP_ALL_SWEEPS
    return stops, sweeps


def check_against_records(profile, chain_length, ebn0_db, seed, rule=None, noiseless=False):
    payload, _, decoder_input = chain(profile, chain_length, ebn0_db, seed, noiseless)
    decoder = Decoder(profile, chain_length, rule=rule)
    result = decoder.decode(decoder_input.systematic, decoder_input.parity, early=True, dump=True)
    stops, sweeps = expected_stops(profile, decoder.rule, chain_length, decoder_input, result.records)
    assert result.stop[0].tolist() == stops
    assert result.sweeps[0].tolist() == sweeps
    widths = [min(t + profile.w, chain_length + profile.msc) - t for t in range(chain_length)]
    assert result.calls[0].tolist() == [2 * width * profile.iv * s for width, s in zip(widths, sweeps)]
    print(f"L={chain_length} m_sc={profile.msc} {ebn0_db} dB: stops {stops}, sweeps {sweeps}")
    return payload, result


def chosen_profile(**changes):
    return default_profile(**CHOSEN, **changes)


def test_chosen_rule_stops_on_crc_pass():
    profile = chosen_profile()
    payload, result = check_against_records(profile, 4, 0, 51, noiseless=True)
    assert np.array_equal(result.payload[0], payload)
    assert (result.stop == pkg.BLK_STOP_CRC).all()
    assert (result.sweeps == profile.min_sweeps).all()


def test_chosen_rule_stops_on_no_change():
    profile = chosen_profile(crc_len=0)
    payload, result = check_against_records(profile, 4, 0, 52, noiseless=True)
    assert np.array_equal(result.payload[0], payload)
    assert (result.stop == pkg.BLK_STOP_NO_CHANGE).all()
    assert (result.sweeps == profile.min_sweeps).all()
    assert (result.crc == pkg.BLK_CRC_NONE).all()


def test_chosen_rule_runs_all_sweeps_on_a_bad_channel():
    profile = chosen_profile()
    _, result = check_against_records(profile, 4, 0.5, 53)
    assert (result.stop == pkg.BLK_STOP_ALL_SWEEPS).any()
    assert (result.sweeps[result.stop == pkg.BLK_STOP_ALL_SWEEPS] == profile.ih).all()


def test_every_stop_reason_at_the_operating_point():
    profile = chosen_profile()
    _, result = check_against_records(profile, 12, 3.0, 54)
    reasons = set(result.stop[0].tolist())
    print("stop reasons seen", sorted(reasons))
    assert reasons >= {pkg.BLK_STOP_CRC, pkg.BLK_STOP_ALL_SWEEPS}


@pytest.mark.parametrize("msc", [1, 2])
@pytest.mark.parametrize("chain_length", [1, 2, 3])
@pytest.mark.parametrize("ebn0_db", [None, 2.5, 3.5])
def test_chosen_rule_at_chain_starts_and_ends(msc, chain_length, ebn0_db):
    profile = chosen_profile(msc=msc, w=msc + 1, t_len=96)
    noiseless = ebn0_db is None
    payload, result = check_against_records(profile, chain_length, ebn0_db or 0, 60 + 10 * msc + chain_length,
                                            noiseless=noiseless)
    if noiseless:
        assert np.array_equal(result.payload[0], payload)
        assert (result.stop == pkg.BLK_STOP_CRC).all()


@pytest.mark.parametrize("rule", [
    StopRule(1, SCOPE_TARGET, 0, SCOPE_TARGET, False, 0),
    StopRule(2, SCOPE_WINDOW, 1, SCOPE_TARGET, True, 0),
    StopRule(1, SCOPE_NEXT, 1, SCOPE_NEXT, False, 5),
    StopRule(1, None, 0, SCOPE_NEXT, True, 4),
])
@pytest.mark.parametrize("msc", [1, 2])
def test_study_variants_follow_their_rule(rule, msc):
    profile = default_profile(msc=msc, w=3, t_len=128)
    check_against_records(profile, 6, 3.0, 70 + msc, rule=rule)


def test_chosen_profile_survives_the_registers():
    from hnlmodel import job_model as jm
    model = jm.JobModel()
    profile = chosen_profile()
    for addr, value in jm.profile_writes(profile):
        model.write(addr, value)
    assert model.read(jm.REG_SH_SCHED)[0] == 0x0C017141
    shadow = model.shadow_profile()
    for name in ("min_sweeps", "change_window", "crc_next", "first_reverse"):
        assert getattr(shadow, name) == getattr(profile, name), name
    print("SH_SCHED", hex(model.read(jm.REG_SH_SCHED)[0]))


def subblock_of(profile):
    groups = profile.t_len // 16
    start = [16 * ((s * groups) // (profile.msc + 1)) for s in range(profile.msc + 1)] + [profile.t_len]
    return np.searchsorted(start, np.arange(profile.t_len), side="right") - 1, start


@pytest.mark.parametrize("msc,w", [(1, 2), (1, 3), (2, 3)])
def test_lower_calls_write_only_window_blocks(msc, w):
    profile = chosen_profile(msc=msc, w=w, t_len=128)
    _, _, decoder_input = chain(profile, 6, 3.0, 80 + 10 * msc + w)
    decoder = Decoder(profile, 6)
    result = decoder.decode(decoder_input.systematic, decoder_input.parity, early=True, dump=True)
    subblock, _ = subblock_of(profile)
    decisions = (decoder_input.systematic < 0).astype(np.uint8)
    perm = np.array(profile.perm)
    for record in result.records:
        if record.component != pkg.COMP_LOWER:
            continue
        block = record.column - subblock
        live = (block >= record.target) & (block < 6)
        owners = set(block[live].tolist())
        assert owners <= set(range(record.target, record.target + w)), (record.target, owners)
        decisions[block[live], perm[live]] = record.x_hat[live]
    print(f"m_sc={msc} w={w}: {len(result.records)} calls, decisions of blocks t to t+w-1 only")


@pytest.mark.parametrize("msc", [1, 2])
def test_next_block_crc_reads_h_at_last_subblock(msc):
    """With w = m_sc+1, block t+1 still holds h at positions Pi(p), p in its last sub-block."""
    profile = chosen_profile(msc=msc, w=msc + 1, t_len=96)
    chain_length = 4
    _, _, decoder_input = chain(profile, chain_length, 2.5, 90 + msc)
    decoder = Decoder(profile, chain_length)
    result = decoder.decode(decoder_input.systematic, decoder_input.parity, early=True, dump=True)
    subblock, start = subblock_of(profile)
    perm = np.array(profile.perm)
    hard = (decoder_input.systematic < 0).astype(np.uint8)
    decisions = hard.copy()
    last = np.arange(start[msc], profile.t_len)
    checked = 0
    for index, record in enumerate(result.records):
        if record.component == pkg.COMP_LOWER:
            block = record.column - subblock
            live = (block >= record.target) & (block < chain_length)
            decisions[block[live], perm[live]] = record.x_hat[live]
        following = result.records[index + 1] if index + 1 < len(result.records) else None
        sweep_end = following is None or (following.target, following.sweep) != (record.target, record.sweep)
        if sweep_end and record.target + 1 < chain_length:
            nxt = record.target + 1
            assert np.array_equal(decisions[nxt, perm[last]], hard[nxt, perm[last]])
            checked += 1
    assert checked > 0
    print(f"m_sc={msc}: block t+1 held h at Pi(last sub-block) in {checked} verdicts")


def test_first_reverse_needs_early_termination():
    plain = default_profile(t_len=128)
    reverse = default_profile(t_len=128, **CHOSEN)
    _, _, decoder_input = chain(plain, 5, 3.0, 95)
    runs = [Decoder(p, 5).decode(decoder_input.systematic, decoder_input.parity, early=False, dump=True)
            for p in (plain, reverse)]
    assert np.array_equal(runs[0].x_hat, runs[1].x_hat)
    assert np.array_equal(runs[0].status, runs[1].status)
    assert [r.column for r in runs[0].records] == [r.column for r in runs[1].records]
    early = Decoder(reverse, 5).decode(decoder_input.systematic, decoder_input.parity, early=True, dump=True)
    assert early.records[0].column == reverse.w - 1
    print("first sweep reverse: no effect with early termination off, reverse first column with it on")


@pytest.mark.parametrize("msc,ebn0_db", [(1, 3.0), (1, 3.741), (2, 4.0)])
def test_verdict_records_follow_the_windows(msc, ebn0_db):
    profile = chosen_profile(msc=msc, w=msc + 2)
    chain_length = 8
    _, _, decoder_input = chain(profile, chain_length, ebn0_db, 100 + msc)
    result = Decoder(profile, chain_length).decode(decoder_input.systematic, decoder_input.parity, early=True,
                                                   dump=True)
    ends = np.cumsum(result.calls[0])
    seen_next = 0
    for verdict in result.verdicts:
        record = result.records[verdict.calls - 1]
        assert (record.target, record.sweep) == (verdict.target, verdict.sweep)
        assert verdict.calls == len(result.records) or \
            (result.records[verdict.calls].target, result.records[verdict.calls].sweep) != (record.target, record.sweep)
        assert verdict.next_checked == (verdict.target_pass and verdict.target + 1 < chain_length)
        assert not verdict.next_pass or verdict.next_checked
        last = verdict.sweep == result.sweeps[0, verdict.target]
        assert verdict.stop == (result.stop[0, verdict.target] if last else pkg.BLK_STOP_ALL_SWEEPS)
        if verdict.stop == pkg.BLK_STOP_CRC:
            assert verdict.target_pass and (verdict.next_pass or not verdict.next_checked)
        assert (verdict.calls == ends[verdict.target]) == last
        seen_next += verdict.next_checked
    assert seen_next > 0
    print(f"m_sc={msc} {ebn0_db} dB: {len(result.verdicts)} verdicts, {seen_next} read block t+1")


def test_stop_in_a_verdict_writes_only_the_windows_it_ends():
    from hnlmodel import job_model as jm
    profile = chosen_profile()
    chain_length = 6
    _, _, decoder_input = chain(profile, chain_length, 3.741, 110)
    result = Decoder(profile, chain_length).decode(decoder_input.systematic, decoder_input.parity, early=True,
                                                   dump=True)
    calls = result.calls[0].tolist()
    passes = (result.crc[0] == pkg.BLK_CRC_PASS).tolist()
    for verdict in result.verdicts:
        blocks, crc_passes = jm.stopped_decode(calls, passes, verdict.calls)
        ends_window = verdict.sweep == result.sweeps[0, verdict.target]
        assert blocks == verdict.target + int(ends_window)
        assert crc_passes == sum(passes[:blocks])
    assert jm.stopped_decode(calls, passes, 0) == (0, 0)
    assert jm.stopped_decode(calls, passes, sum(calls))[0] == chain_length
    print(f"{len(result.verdicts)} verdicts, sweeps {result.sweeps[0].tolist()}")
