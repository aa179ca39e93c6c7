"""Coded chains for the decoder tests"""

import numpy as np

from hnlmodel import Channel, encode, front_end


def chain(profile, chain_length, ebn0_db, seed, noiseless=False, *, stream):
    """Encode a random payload and pass it through the channel; the stream name keys the noise."""
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, (chain_length, profile.payload_bits), dtype=np.uint8)
    codeword = encode(profile, payload)
    if noiseless:
        bits = np.where(codeword.bits, -31, 31)
    else:
        bits = Channel(ebn0_db, codeword.layout.rate).transmit(codeword.bits, f"{stream}/{seed}")
    return payload, codeword, front_end(profile, chain_length, bits)
