"""Windowed threshold decoder"""

import collections
import dataclasses

import numpy as np

from . import constants as pkg
from .channel import QUANT_GAIN
from .encoder import column_sources

CallFlags = collections.namedtuple("CallFlags", "written e_hat syndrome vote message_sum flip corrected")
CallResult = collections.namedtuple("CallResult", "extrinsic x_hat flags")

FLOAT_INF = 1.0e30


def _member_view(geometry, values, fill):
    """Gather member values (..., k*J, N) of every check from per-position values (..., T)."""
    pad = geometry.positions + 1 - values.shape[-1]
    padded = np.concatenate([values, np.full(values.shape[:-1] + (pad,), fill, values.dtype)], axis=-1)
    return padded[..., geometry.member_index]


def _feedback(geometry, messages, reliability, known):
    """Decide the groups of a feedback call in order: returns sum, vote, e_hat, flip, sign changed."""
    g = geometry
    register = np.zeros(reliability.shape[:-1] + (g.n_par,), bool)
    corrected = np.zeros(messages.shape, bool)
    total = np.zeros(reliability.shape, messages.dtype)
    for start, stop, low, incidence in g.feedback_rows:
        # correct the row's message signs from the earlier rows' flips
        correct = register[..., g.message_check[:, start:stop]]
        corrected[..., start:stop] = correct
        row = messages[..., start:stop]
        total[..., start:stop] = np.where(correct, -row, row).sum(axis=-2, dtype=messages.dtype)

        # decide the row and add its flips to the checks it belongs to
        vote = reliability[..., start:stop] + total[..., start:stop]
        live = ~known[..., start:stop]
        flip = ((vote < 0) ^ (reliability[..., start:stop] < 0)) & live
        counts = flip.astype(np.float32) @ incidence
        register[..., low:low + incidence.shape[1]] ^= (counts.astype(np.int32) & 1).astype(bool)
    vote = reliability + total
    e_hat = (vote < 0) & ~known
    flip = e_hat ^ ((reliability < 0) & ~known)
    return total, vote, e_hat, flip, corrected & (messages != 0)


def _kernel(profile, channel, apriori, known, parity, arithmetic, gain):
    """One call over a batch: returns extrinsic, e_hat, hard, syndrome, vote, sum, flip, corrected."""
    g = profile.geometry
    fixed = arithmetic == "fixed"
    known = np.broadcast_to(known, channel.shape)
    if fixed:
        channel = channel.astype(np.int16)
        apriori = apriori.astype(np.int16)
        parity = parity.astype(np.int16)
        inf, offset = np.int16(pkg.MAG_INF), np.int16(profile.offset)
    else:
        inf, offset = FLOAT_INF, profile.offset / gain

    # member reliabilities in the error domain
    hard = (channel < 0) & ~known
    reliability = np.abs(channel) + apriori * (1 - 2 * hard.astype(channel.dtype))
    member = _member_view(g, reliability, 0)
    member_known = _member_view(g, known, True)
    member_hard = _member_view(g, hard, False)
    magnitude = np.maximum(np.abs(member), member_known * inf)
    negative = (member < 0) & ~member_known

    # syndrome and sign product over the members and the parity bit
    parity_hard = parity < 0
    syndrome = np.logical_xor.reduce(member_hard, axis=-2) ^ parity_hard
    product = syndrome ^ np.logical_xor.reduce(negative, axis=-2)

    # min1, and min2 equal to min1 when two members hold it
    parity_magnitude = np.abs(parity)
    min1 = np.minimum(magnitude.min(axis=-2), parity_magnitude)
    holds = magnitude == min1[..., None, :]
    parity_holds = parity_magnitude == min1
    holders = holds.view(np.int8).sum(axis=-2, dtype=np.int8) + parity_holds
    rest = np.maximum(magnitude, holds * inf).min(axis=-2)
    rest = np.minimum(rest, np.maximum(parity_magnitude, parity_holds * inf))
    min2 = np.where(holders > 1, min1, rest)

    # offset min-sum message to every member
    base = min1[..., None, :] + holds * (min2 - min1)[..., None, :]
    message = np.maximum(base - offset, 0)
    message = message * (1 - 2 * (negative ^ product[..., None, :]).astype(message.dtype))

    # vote and extrinsic per position
    flat = message.reshape(message.shape[:-2] + (-1,))
    gathered = flat[..., g.message_index].astype(np.int16 if fixed else np.float64)
    if profile.feedback:
        total, vote, e_hat, flip, corrected = _feedback(g, gathered, reliability, known)
    else:
        total = gathered.sum(axis=-2)
        vote = reliability + total
        e_hat = (vote < 0) & ~known
        flip = np.zeros(known.shape, bool)
        corrected = np.zeros(gathered.shape, bool)
    if fixed:
        scaled = total.astype(np.int32) * profile.scale
        extrinsic = np.clip((scaled + (1 << (pkg.SCALE_FRAC - 1))) >> pkg.SCALE_FRAC,
                            -pkg.EXT_MAX, pkg.EXT_MAX).astype(np.int16)
    else:
        extrinsic = total * (profile.scale / (1 << pkg.SCALE_FRAC))
    extrinsic = np.where(known, 0, np.where(hard, -extrinsic, extrinsic))
    return extrinsic, e_hat, hard, syndrome.astype(np.uint8), vote, total, flip, corrected


def run_call(profile, channel, apriori, known, parity, arithmetic="fixed", gain=QUANT_GAIN):
    """Run one engine call on a column, or a batch of them on the leading axis.

    channel, apriori and known are per column position (T), parity per step (N);
    apriori is the other component's extrinsic in the bit domain. Returns the
    extrinsic (bit domain, 0 where known) and x_hat = h XOR e_hat per position,
    with the written mask, e_hat, syndromes, votes and message sums as flags.
    With the profile's feedback bit, the flags also give each position's flip and,
    per message (J, T), whether feedback changed its sign.
    """
    channel = np.asarray(channel)
    single = channel.ndim == 1
    channel = np.atleast_2d(channel)
    apriori = np.atleast_2d(np.asarray(apriori))
    known = np.atleast_2d(np.asarray(known, bool))
    parity = np.atleast_2d(np.asarray(parity))
    g = profile.geometry
    if channel.shape[-1] != profile.t_len or parity.shape[-1] != g.n_par:
        raise ValueError("column inputs must hold T positions and N parity steps")
    if arithmetic == "fixed":
        for name, values, limit in (("channel", channel, pkg.LLR_MAX), ("apriori", apriori, pkg.EXT_MAX),
                                    ("parity", parity, pkg.LLR_MAX)):
            if np.abs(values).max(initial=0) > limit:
                raise ValueError(f"{name} LLR outside -{limit}..{limit}")
    extrinsic, e_hat, hard, syndrome, vote, total, flip, corrected = _kernel(profile, channel, apriori, known,
                                                                             parity, arithmetic, gain)
    x_hat = (hard ^ e_hat).astype(np.uint8)
    written = np.broadcast_to(~known, channel.shape)
    flags = CallFlags(written, e_hat.astype(np.uint8), syndrome, vote, total, flip.astype(np.uint8), corrected)
    if single:
        flags = CallFlags(*(field[0] for field in flags))
        return CallResult(extrinsic[0], x_hat[0], flags)
    return CallResult(extrinsic, x_hat, flags)


@dataclasses.dataclass
class CallRecord:
    """One call of a decode, its inputs and what it writes."""

    target: int
    sweep: int
    column: int
    exchange: int
    component: int
    channel: np.ndarray
    apriori: np.ndarray
    known: np.ndarray
    parity: np.ndarray
    extrinsic: np.ndarray
    x_hat: np.ndarray
    changed: bool           # a decision watched by the profile's no-change rule changed


@dataclasses.dataclass
class Verdict:
    """One early-termination verdict of a dumped decode, after the given sweep of a window."""

    target: int
    sweep: int
    calls: int              # calls of the job up to the end of the sweep
    target_pass: bool
    next_checked: bool      # the CRC of block t+1 was read, after a target that passed
    next_pass: bool
    stop: int               # stop reason, BLK_STOP_ALL_SWEEPS when the window goes on


@dataclasses.dataclass
class DecodeResult:
    x_hat: np.ndarray       # (B, L, T) decisions at each target's window end
    payload: np.ndarray     # (B, L, T-C)
    crc: np.ndarray         # (B, L) 0 no CRC, 1 pass, 2 fail
    stop: np.ndarray        # (B, L) 0 all sweeps, 1 CRC pass, 2 no change
    sweeps: np.ndarray      # (B, L)
    calls: np.ndarray       # (B, L)
    records: list = None    # CallRecord list in call order (dump mode)
    verdicts: list = None   # Verdict list in call order (dump mode)

    @property
    def status(self):
        return (self.crc.astype(np.uint32) << pkg.BLK_CRC_LSB) | (self.stop.astype(np.uint32) << pkg.BLK_STOP_LSB) \
            | (self.sweeps.astype(np.uint32) << pkg.BLK_SWEEPS_LSB) | (self.calls.astype(np.uint32) << pkg.BLK_CALLS_LSB)


@dataclasses.dataclass(frozen=True)
class StopRule:
    """Early-termination settings of a window.

    change_scope picks the decisions whose change flags the no-change rule
    watches: SCOPE_TARGET, SCOPE_NEXT (the target and the next block) or
    SCOPE_WINDOW (every decision a lower call writes). crc_scope is SCOPE_TARGET
    or SCOPE_NEXT. A profile selects the target or the window for the first and
    the target or the next block for the second. The rest serve the study only:
    SCOPE_NEXT for change flags, a change_scope of None to leave the no-change
    rule out, change_delay to ignore the change flags of the first sweeps,
    reverse_only to take verdicts after reverse sweeps alone, and next_floor, the
    number of sweeps the next block must have received, over every window it
    was in, before a verdict can stop.
    """

    min_sweeps: int = 1
    change_scope: int = 0
    change_delay: int = 0
    crc_scope: int = 0
    reverse_only: bool = False
    next_floor: int = 0

    @classmethod
    def of(cls, profile):
        return cls(min_sweeps=profile.min_sweeps,
                   change_scope=SCOPE_WINDOW if profile.change_window else SCOPE_TARGET,
                   crc_scope=SCOPE_NEXT if profile.crc_next else SCOPE_TARGET)


SCOPE_TARGET = 0
SCOPE_NEXT = 1
SCOPE_WINDOW = 2


class Decoder:
    """Sliding-window decoder of one profile and chain length, over a batch of chains.

    rule overrides the profile's early-termination settings (studies only).
    """

    def __init__(self, profile, chain_length, arithmetic="fixed", gain=QUANT_GAIN, rule=None):
        if arithmetic not in ("fixed", "float"):
            raise ValueError("arithmetic is fixed or float")
        self.profile = profile
        self.chain_length = chain_length
        self.columns = chain_length + profile.msc
        self.arithmetic = arithmetic
        self.gain = gain
        self.rule = StopRule.of(profile) if rule is None else rule
        block, bit = column_sources(profile, chain_length)
        self.block = block
        self.valid = block >= 0
        self.flat = np.where(self.valid, block, 0) * profile.t_len + bit

    def window(self, target):
        return range(target, min(target + self.profile.w, self.columns))

    def decode(self, systematic, parity, early=False, dump=False):
        """Decode channel LLRs (B, L, T) and parity LLRs (B, 2, L+msc, N)."""
        p = self.profile
        systematic = np.asarray(systematic)
        parity = np.asarray(parity)
        if systematic.ndim == 2:
            systematic, parity = systematic[None], parity[None]
        batch = systematic.shape[0]
        if dump and batch != 1:
            raise ValueError("dump mode takes one chain")
        if self.arithmetic == "fixed":
            if np.abs(systematic).max(initial=0) > pkg.LLR_MAX or np.abs(parity).max(initial=0) > pkg.LLR_MAX:
                raise ValueError("fixed-point LLRs must be saturated to -31..31")
            dtype = np.int16
        else:
            dtype = np.float64
        length = self.chain_length * p.t_len
        self.channel = systematic.reshape(batch, length).astype(dtype)
        self.parity = parity.astype(dtype)
        self.extrinsic = [np.zeros((batch, length), dtype), np.zeros((batch, length), dtype)]
        self.decision = (self.channel < 0).astype(np.uint8)
        self.records = [] if dump else None
        self.verdicts = [] if dump else None
        self.first_reverse = bool(early and p.first_reverse)

        shape = (batch, self.chain_length)
        x_hat = np.zeros(shape + (p.t_len,), np.uint8)
        crc = np.zeros(shape, np.uint8)
        stop = np.zeros(shape, np.uint8)
        sweeps = np.zeros(shape, np.int64)
        calls = np.zeros(shape, np.int64)
        everyone = np.arange(batch)

        for target in range(self.chain_length):
            columns = self.window(target)
            next_present = target + 1 < self.chain_length
            next_received = sweeps[:, max(0, target + 2 - p.w):target].sum(axis=1)
            active = everyone
            for sweep in range(1, p.ih + 1):
                order = reversed(columns) if self._reverse(sweep) else columns
                changed = np.zeros((3, active.size), bool)
                for column in order:
                    for exchange in range(p.iv):
                        self._call(active, target, sweep, column, exchange, pkg.COMP_UPPER)
                        changed |= self._call(active, target, sweep, column, exchange, pkg.COMP_LOWER)
                sweeps[active, target] = sweep

                # take the verdict
                if early and self._verdict_due(sweep):
                    stopping = self._verdict(active, target, sweep, changed, next_present, next_received)
                    stop[active, target] = stopping
                    if self.verdicts is not None:
                        self.verdicts.append(self._verdict_record(target, sweep, next_present, stopping[0]))
                    active = active[stopping == pkg.BLK_STOP_ALL_SWEEPS]
                    if not active.size:
                        break

            # window end: output the target block
            x_hat[:, target] = self.decision[:, target * p.t_len:(target + 1) * p.t_len]
            calls[:, target] = 2 * len(columns) * p.iv * sweeps[:, target]
            if p.crc_len:
                crc[:, target] = np.where(self._crc_pass(everyone, target), pkg.BLK_CRC_PASS, pkg.BLK_CRC_FAIL)

        return DecodeResult(x_hat, x_hat[..., :p.payload_bits], crc, stop, sweeps, calls, self.records,
                            self.verdicts)

    def _reverse(self, sweep):
        return bool(sweep % 2 == 0) != self.first_reverse

    def _verdict_due(self, sweep):
        rule = self.rule
        return sweep >= rule.min_sweeps and not (rule.reverse_only and not self._reverse(sweep))

    def _verdict(self, rows, target, sweep, changed, next_present, next_received):
        """Stop reason of every row after a sweep, BLK_STOP_ALL_SWEEPS to go on."""
        rule = self.rule
        floor = next_received[rows] + sweep >= rule.next_floor if next_present else np.ones(rows.size, bool)
        passed = np.zeros(rows.size, bool)
        if self.profile.crc_len:
            passed = self._crc_pass(rows, target)
            if rule.crc_scope == SCOPE_NEXT and next_present:
                passed &= self._crc_pass(rows, target + 1)
        unchanged = np.zeros(rows.size, bool)
        if rule.change_scope is not None and sweep > rule.change_delay:
            unchanged = ~changed[rule.change_scope]
        reason = np.where(passed, pkg.BLK_STOP_CRC, np.where(unchanged, pkg.BLK_STOP_NO_CHANGE,
                                                             pkg.BLK_STOP_ALL_SWEEPS))
        return np.where(floor, reason, pkg.BLK_STOP_ALL_SWEEPS).astype(np.uint8)

    def _verdict_record(self, target, sweep, next_present, stopping):
        """The CRC passes of one dumped verdict. Block t+1 is read only after a target that passed."""
        checked = bool(self.profile.crc_len)
        target_pass = checked and bool(self._crc_pass([0], target)[0])
        next_checked = target_pass and self.rule.crc_scope == SCOPE_NEXT and next_present
        next_pass = next_checked and bool(self._crc_pass([0], target + 1)[0])
        return Verdict(target, sweep, len(self.records), target_pass, next_checked, next_pass, int(stopping))

    def _crc_pass(self, rows, target):
        p = self.profile
        block = self.decision[rows, target * p.t_len:(target + 1) * p.t_len]
        return p.geometry.crc.passes(block)

    def _call(self, rows, target, sweep, column, exchange, component):
        flat = self.flat[component, column]
        valid = self.valid[component, column]
        full = rows.size == self.channel.shape[0]
        grid = (slice(None), flat) if full else np.ix_(rows, flat)
        channel = self.channel[grid]
        apriori = self.extrinsic[1 - component][grid]
        parity = self.parity[:, component, column] if full else self.parity[rows, component, column]
        known = ~valid
        extrinsic, e_hat, hard, *_ = _kernel(self.profile, channel, apriori, known, parity,
                                                  self.arithmetic, self.gain)
        x_hat = (hard ^ e_hat).astype(np.uint8)

        # write extrinsics, and decisions on lower calls
        written = flat[valid]
        grid = (slice(None), written) if full else np.ix_(rows, written)
        self.extrinsic[component][grid] = extrinsic[:, valid]
        changed = np.zeros((3, rows.size), bool)
        if component == pkg.COMP_LOWER:
            # Blocks left of the target were output already, so their decisions stay as they were
            owner = self.block[component, column]
            live = valid & (owner >= target)
            owner = owner[live]
            decided = flat[live]
            grid = (slice(None), decided) if full else np.ix_(rows, decided)
            differs = self.decision[grid] != x_hat[:, live]
            changed[SCOPE_TARGET] = differs[:, owner == target].any(axis=1)
            changed[SCOPE_NEXT] = changed[SCOPE_TARGET] | differs[:, owner == target + 1].any(axis=1)
            changed[SCOPE_WINDOW] = differs.any(axis=1)
            self.decision[grid] = x_hat[:, live]

        if self.records is not None:
            watched = SCOPE_TARGET if self.rule.change_scope is None else self.rule.change_scope
            self.records.append(CallRecord(target, sweep, column, exchange, component,
                                           np.where(known, 0, channel[0]), np.where(known, 0, apriori[0]),
                                           known.copy(), parity[0].copy(), extrinsic[0].copy(), x_hat[0].copy(),
                                           bool(changed[watched, 0])))
        return changed


def decode(profile, systematic, parity, early=False, dump=False, arithmetic="fixed", gain=QUANT_GAIN):
    chain_length = np.shape(systematic)[-2]
    return Decoder(profile, chain_length, arithmetic, gain).decode(systematic, parity, early, dump)
