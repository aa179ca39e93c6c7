"""Block CRC"""

import numpy as np


def crc_register(bits, length, poly, init):
    """Run the MSB-first shift register over bits in order and return it."""
    if length == 0:
        return 0
    mask = (1 << length) - 1
    register = init & mask
    poly &= mask
    for bit in bits:
        feedback = int(bit) ^ (register >> (length - 1))
        register = (register << 1) & mask
        if feedback:
            register ^= poly
    return register


def crc_bits(bits, length, poly, init):
    """CRC bits in placement order: register MSB first."""
    register = crc_register(bits, length, poly, init)
    return np.array([(register >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.uint8)


class CrcMatrix:
    """Affine form of the CRC for many blocks at once.

    The register is linear in the payload, so crc = payload @ matrix ^ constant
    over GF(2).
    """

    def __init__(self, payload_bits, length, poly, init):
        self.length = length
        self.constant = crc_bits(np.zeros(payload_bits, np.uint8), length, poly, init)
        self.matrix = np.zeros((payload_bits, length), np.int32)
        if length == 0:
            return
        # bit p contributes poly advanced through the payload_bits-1-p zero bits after it
        mask = (1 << length) - 1
        register = poly & mask
        for position in range(payload_bits - 1, -1, -1):
            self.matrix[position] = [(register >> (length - 1 - i)) & 1 for i in range(length)]
            feedback = register >> (length - 1)
            register = (register << 1) & mask
            if feedback:
                register ^= poly & mask

    def __call__(self, payload):
        payload = np.asarray(payload, dtype=np.int32)
        return ((payload @ self.matrix) & 1).astype(np.uint8) ^ self.constant

    def passes(self, block):
        block = np.asarray(block)
        payload_bits = self.matrix.shape[0]
        return (self(block[..., :payload_bits]) == block[..., payload_bits:]).all(axis=-1)
