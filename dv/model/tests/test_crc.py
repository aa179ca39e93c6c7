"""CRC tests"""

import numpy as np
import pytest

from hnlmodel import CrcMatrix, crc_bits, crc_register, default_profile, encode

CHECK = np.unpackbits(np.frombuffer(b"123456789", np.uint8))


@pytest.mark.parametrize("length,poly,init,value", [
    (16, 0x1021, 0x0000, 0x31C3),
    (16, 0x1021, 0xFFFF, 0x29B1),
    (24, 0x864CFB, 0xB704CE, 0x21CF02),
    (32, 0x04C11DB7, 0xFFFFFFFF, 0x0376E6E7),
])
def test_check_values(length, poly, init, value):
    assert crc_register(CHECK, length, poly, init) == value


def test_placement_and_matrix():
    rng = np.random.default_rng(11)
    for length, poly, init in ((16, 0x8005, 0x1234), (24, 0x5D6DCB, 0), (32, 0x1EDC6F41, 0xDEADBEEF)):
        profile = default_profile(crc_len=length, crc_poly=poly, crc_init=init)
        payload = rng.integers(0, 2, (3, profile.payload_bits), dtype=np.uint8)
        blocks = encode(profile, payload).blocks
        for block in blocks:
            register = crc_register(block[:profile.payload_bits], length, poly, init)
            for i in range(length):
                assert block[profile.t_len - length + i] == (register >> (length - 1 - i)) & 1
        matrix = CrcMatrix(profile.payload_bits, length, poly, init)
        assert matrix.passes(blocks).all()
        flipped = blocks.copy()
        flipped[:, 5] ^= 1
        assert not matrix.passes(flipped).any()
        assert np.array_equal(crc_bits(payload[0], length, poly, init), matrix(payload[0]))
