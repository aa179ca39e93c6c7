"""Code profile and geometry"""

import dataclasses
import numpy as np

from . import constants as pkg
from .crc import CrcMatrix
from .permutation import check_permutation, make_permutation
from .taps import DEFAULT_TAPS, check_taps

CRC_DEFAULTS = {
    0: (0, 0),
    16: (0x1021, 0xFFFF),
    24: (0x864CFB, 0xB704CE),
    32: (0x04C11DB7, 0xFFFFFFFF),
}

PERM_SEED = 1


@dataclasses.dataclass(frozen=True, eq=False)
class Profile:
    k: int = 2
    m: int = 13
    j: int = 4
    taps: tuple = DEFAULT_TAPS
    msc: int = 1
    w: int = 3
    t_len: int = 400
    iv: int = 1
    ih: int = 4
    first_reverse: int = 0
    feedback: int = 0
    min_sweeps: int = 1
    change_window: int = 0
    crc_next: int = 0
    offset: int = 1
    scale: int = 12
    punct_period: int = 1
    punct_mask: tuple = (0xFFFFFFFF, 0xFFFFFFFF)
    crc_len: int = 16
    crc_poly: int = None
    crc_init: int = None
    perm: tuple = None

    def __post_init__(self):
        if self.crc_poly is None:
            object.__setattr__(self, "crc_poly", CRC_DEFAULTS.get(self.crc_len, (0, 0))[0])
        if self.crc_init is None:
            object.__setattr__(self, "crc_init", CRC_DEFAULTS.get(self.crc_len, (0, 0))[1])
        if self.perm is None:
            object.__setattr__(self, "perm", tuple(make_permutation(self.t_len, PERM_SEED).tolist()))
        else:
            object.__setattr__(self, "perm", tuple(int(x) for x in self.perm))
        object.__setattr__(self, "taps", tuple(tuple(int(b) for b in g) for g in self.taps))
        object.__setattr__(self, "punct_mask", tuple(int(x) for x in self.punct_mask))

    def replace(self, **changes):
        """Copy with changes; a new T without a new permutation draws a fresh one."""
        if "t_len" in changes and "perm" not in changes:
            changes["perm"] = None
        for name in ("crc_poly", "crc_init"):
            if "crc_len" in changes and name not in changes:
                changes[name] = None
        return dataclasses.replace(self, **changes)

    def key(self):
        if "_key" not in self.__dict__:
            object.__setattr__(self, "_key", tuple(getattr(self, f.name) for f in dataclasses.fields(self)))
        return self.__dict__["_key"]

    def __eq__(self, other):
        return isinstance(other, Profile) and self.key() == other.key()

    def __hash__(self):
        return hash(self.key())

    @property
    def payload_bits(self):
        return self.t_len - self.crc_len

    @property
    def geometry(self):
        if "_geometry" not in self.__dict__:
            object.__setattr__(self, "_geometry", Geometry(self))
        return self.__dict__["_geometry"]


def default_profile(**changes):
    return Profile().replace(**changes) if changes else Profile()


def validate(profile):
    """Return the commit error names of a profile, in code order."""
    p = profile
    errors = []
    errors += [e for e in check_taps(p.k, p.m, p.j, p.taps) if e in ("COMMIT_ERR_K", "COMMIT_ERR_M", "COMMIT_ERR_J")]
    if p.msc not in (1, 2):
        errors.append("COMMIT_ERR_MSC")
    if not p.msc + 1 <= p.w <= pkg.W_MAX:
        errors.append("COMMIT_ERR_W")
    if p.t_len % pkg.LANES or not pkg.LANES <= p.t_len <= pkg.T_MAX:
        errors.append("COMMIT_ERR_T")
    if p.w * p.t_len > pkg.WT_MAX:
        errors.append("COMMIT_ERR_WT")
    if p.t_len < pkg.LANES * (p.msc + 1):
        errors.append("COMMIT_ERR_T_SUBBLOCK")
    if not 1 <= p.iv <= pkg.IV_MAX:
        errors.append("COMMIT_ERR_IV")
    if not 1 <= p.ih <= pkg.IH_MAX:
        errors.append("COMMIT_ERR_IH")
    if not 1 <= p.min_sweeps <= p.ih:
        errors.append("COMMIT_ERR_MIN_SWEEPS")
    if not 1 <= p.punct_period <= pkg.PUNCT_PERIOD_MAX:
        errors.append("COMMIT_ERR_PUNCT_PERIOD")
    if p.crc_len not in (0, 16, 24, 32) or p.crc_len >= p.t_len:
        errors.append("COMMIT_ERR_CRC_LEN")
    if not errors:
        errors += [e for e in check_taps(p.k, p.m, p.j, p.taps) if e.startswith("COMMIT_ERR_TAP")]
        errors += check_permutation(p.perm, p.t_len)
    return errors


def buffer_rows(t_len):
    """Store rows of one block buffer, on an eight-row word boundary."""
    return pkg.BUF_ROW_ALIGN * -(-t_len // (pkg.LANES * pkg.BUF_ROW_ALIGN))


class Geometry:
    """Index tables of one profile, shared by the encoder and the decoder."""

    def __init__(self, profile):
        p = profile
        k, j, t_len = p.k, p.j, p.t_len
        self.steps = -(-t_len // k)
        self.n_par = self.steps + p.m
        self.positions = self.steps * k
        self.groups = t_len // pkg.LANES
        self.sub_start = [pkg.LANES * ((s * self.groups) // (p.msc + 1)) for s in range(p.msc + 1)] + [t_len]
        self.subblock = np.zeros(t_len, np.int64)
        for s in range(p.msc + 1):
            self.subblock[self.sub_start[s]:self.sub_start[s + 1]] = s
        self.perm = np.array(p.perm, np.int64)
        taps = np.array([g[:j] for g in p.taps[:k]], np.int64)
        self.taps = taps
        members = k * j

        # check members: slot i*J+jj of check n holds stream i at step n - taps[i][jj]
        step = np.arange(self.n_par)[None, :] - taps.reshape(members, 1)
        stream = np.repeat(np.arange(k), j)[:, None]
        inside = (step >= 0) & (step < self.steps)
        self.member_index = np.where(inside, step * k + stream, self.positions)

        # message gather: position q = l*k+i takes slot i*J+jj of check l+taps[i][jj]
        position = np.arange(t_len)
        l, i = position // k, position % k
        check = l[None, :] + taps[i].T
        slot = i[None, :] * j + np.arange(j)[:, None]
        self.message_index = slot * self.n_par + check
        self.message_check = check

        # feedback rows: positions of each group of eight steps and the checks its flips reach
        self.feedback_rows = []
        for first in range(0, self.steps, pkg.STEPS_PER_ROW):
            start, stop = first * k, min((first + pkg.STEPS_PER_ROW) * k, t_len)
            low, high = first, min(first + pkg.STEPS_PER_ROW + p.m, self.n_par)
            incidence = np.zeros((stop - start, high - low), np.float32)
            for jj in range(j):
                incidence[np.arange(stop - start), check[jj, start:stop] - low] = 1
            self.feedback_rows.append((start, stop, low, incidence))

        # kept parity steps per component
        step = np.arange(self.n_par)
        self.kept = np.stack([((p.punct_mask[c] >> (step % p.punct_period)) & 1).astype(bool) for c in range(2)])
        self.kept_count = self.kept.sum(axis=1)
        self.crc = CrcMatrix(p.payload_bits, p.crc_len, p.crc_poly, p.crc_init)


class ChainLayout:
    """Positions of a chain's bits in the transmission stream and the depunctured buffer.

    Transmission t holds T systematic bits when t < L, then N upper and N lower
    parity bits in the depunctured (HARQ) layout, and only the kept parity bits
    in the transmitted stream.
    """

    def __init__(self, profile, chain_length):
        p = profile
        g = p.geometry
        self.profile = profile
        self.chain_length = chain_length
        self.columns = chain_length + p.msc
        self.systematic = np.zeros((chain_length, p.t_len), np.int64)
        self.parity = np.zeros((2, self.columns, g.n_par), np.int64)
        kept = []
        offset = 0
        for t in range(self.columns):
            if t < chain_length:
                self.systematic[t] = offset + np.arange(p.t_len)
                kept.append(self.systematic[t])
                offset += p.t_len
            for c in range(2):
                self.parity[c, t] = offset + np.arange(g.n_par)
                kept.append(self.parity[c, t][g.kept[c]])
                offset += g.n_par
        self.depunctured_length = offset
        self.kept = np.concatenate(kept)
        self.stream_length = self.kept.size
        self.rate = chain_length * p.payload_bits / self.stream_length

    def depuncture(self, values):
        values = np.asarray(values)
        out = np.zeros(values.shape[:-1] + (self.depunctured_length,), values.dtype)
        out[..., self.kept] = values[..., :self.stream_length]
        return out

    def split(self, depunctured):
        """Systematic (..., L, T) and parity (..., 2, L+msc, N) views of a depunctured buffer."""
        return depunctured[..., self.systematic], depunctured[..., self.parity]

    def join(self, systematic, parity):
        shape = np.broadcast_shapes(systematic.shape[:-2], parity.shape[:-3])
        out = np.zeros(shape + (self.depunctured_length,), systematic.dtype)
        out[..., self.systematic] = systematic
        out[..., self.parity] = parity
        return out
