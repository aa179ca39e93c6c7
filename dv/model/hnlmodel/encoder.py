"""SC-PCC encoder"""

import dataclasses

import numpy as np

from .profile import ChainLayout


@dataclasses.dataclass
class Codeword:
    blocks: np.ndarray      # (..., L, T) information blocks with CRC
    columns: np.ndarray     # (..., 2, L+msc, T) upper and lower coupled columns
    parity: np.ndarray      # (..., 2, L+msc, N) parity of both components
    bits: np.ndarray        # (..., stream) transmitted bits
    layout: ChainLayout

    @property
    def packed(self):
        return pack_bits(self.bits)


def pack_bits(bits):
    """Pack a bit stream LSB first, zero padded to a whole byte at the end."""
    return np.packbits(np.asarray(bits, np.uint8), axis=-1, bitorder="little")


def unpack_bits(data, count):
    return np.unpackbits(np.asarray(data, np.uint8), axis=-1, bitorder="little")[..., :count]


def attach_crc(profile, payload):
    payload = np.asarray(payload, np.uint8)
    if profile.crc_len == 0:
        return payload.copy()
    return np.concatenate([payload, profile.geometry.crc(payload)], axis=-1)


def column_sources(profile, chain_length):
    """Block and bit index of every column position, upper and lower.

    Returns (block, bit), each (2, L+msc, T); block is -1 where the column holds
    a zero-padded block (t < 0 or t >= L).
    """
    g = profile.geometry
    columns = chain_length + profile.msc
    block = np.arange(columns)[:, None] - g.subblock[None, :]
    block = np.where((block >= 0) & (block < chain_length), block, -1)
    bit = np.stack([np.broadcast_to(np.arange(profile.t_len), block.shape),
                    np.broadcast_to(g.perm, block.shape)])
    return np.stack([block, block]), bit


def coupled_columns(profile, blocks):
    chain_length = blocks.shape[-2]
    block, bit = column_sources(profile, chain_length)
    padded = np.concatenate([blocks, np.zeros(blocks.shape[:-2] + (1, blocks.shape[-1]), blocks.dtype)], axis=-2)
    return padded[..., np.where(block < 0, chain_length, block), bit]


def component_parity(profile, columns):
    """Parity of every column: XOR over streams and taps of the bit at step n-b."""
    g = profile.geometry
    k = profile.k
    padded = np.zeros(columns.shape[:-1] + (g.positions,), np.uint8)
    padded[..., :profile.t_len] = columns
    streams = padded.reshape(columns.shape[:-1] + (g.steps, k))
    parity = np.zeros(columns.shape[:-1] + (g.n_par,), np.uint8)
    for i in range(k):
        for b in g.taps[i]:
            parity[..., b:b + g.steps] ^= streams[..., i]
    return parity


def encode(profile, payload):
    """Encode payload bits (..., L, T-C) into a Codeword."""
    payload = np.asarray(payload, np.uint8)
    chain_length = payload.shape[-2]
    layout = ChainLayout(profile, chain_length)
    blocks = attach_crc(profile, payload)
    columns = coupled_columns(profile, blocks)
    parity = component_parity(profile, columns)
    bits = layout.join(blocks, parity)[..., layout.kept]
    return Codeword(blocks, columns, parity, bits, layout)
