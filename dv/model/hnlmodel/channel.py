"""BPSK AWGN channel and input front end"""

import dataclasses
import hashlib

import numpy as np

from . import constants as pkg
from .profile import ChainLayout

QUANT_GAIN = 4.0


def seed_of(name):
    """Turn a seed name into a fixed 64-bit seed, the same on every host."""
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def noise_variance(ebn0_db, rate):
    return 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))


@dataclasses.dataclass
class Channel:
    """BPSK (bit 0 sent as +1) over AWGN at Eb/N0 in dB, for a code rate."""

    ebn0_db: float
    rate: float
    gain: float = QUANT_GAIN

    @property
    def variance(self):
        return noise_variance(self.ebn0_db, self.rate)

    def llr(self, bits, seed):
        """Real channel LLRs 2y/sigma^2 for bits, with noise from a named or integer seed."""
        rng = np.random.default_rng(seed_of(seed) if isinstance(seed, str) else seed)
        bits = np.asarray(bits)
        received = 1.0 - 2.0 * bits + np.sqrt(self.variance) * rng.standard_normal(bits.shape)
        return 2.0 * received / self.variance

    def quantize(self, llr):
        """LLR bytes: gain times LLR, rounded half up, clipped to -127..127."""
        return np.clip(np.floor(self.gain * np.asarray(llr) + 0.5), -127, 127).astype(np.int8)

    def transmit(self, bits, seed):
        return self.quantize(self.llr(bits, seed))


def saturate(values, limit):
    return np.clip(values, -limit, limit)


def harq_combine(received, stored):
    """Saturating signed byte add of two depunctured buffers."""
    total = np.asarray(received, np.int16) + np.asarray(stored, np.int16)
    return np.clip(total, -127, 127).astype(np.int8)


@dataclasses.dataclass
class DecoderInput:
    systematic: np.ndarray   # (..., L, T) channel LLRs, -31..31
    parity: np.ndarray       # (..., 2, L+msc, N) parity LLRs, erasures 0
    harq: np.ndarray         # (..., depunctured) combined bytes for the HARQ store


def front_end(profile, chain_length, stream, harq=None):
    """Depuncture LLR bytes, add the stored HARQ bytes when given, saturate to -31..31.

    The HARQ output is the combined byte buffer before the 6-bit saturation.
    """
    layout = ChainLayout(profile, chain_length)
    depunctured = layout.depuncture(np.asarray(stream, np.int8))
    if harq is not None:
        depunctured = harq_combine(depunctured, harq)
    systematic, parity = layout.split(saturate(depunctured.astype(np.int16), pkg.LLR_MAX))
    return DecoderInput(systematic, parity, depunctured)


def front_end_float(profile, chain_length, llr):
    """Depuncture real LLRs for the floating-point decoder, without saturation."""
    layout = ChainLayout(profile, chain_length)
    systematic, parity = layout.split(layout.depuncture(np.asarray(llr, np.float64)))
    return DecoderInput(systematic, parity, None)
