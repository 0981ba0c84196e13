"""Keystream of scrambled captures from an independent AES-128 (the cryptography package)."""

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

BLOCK_BITS = 128
BLOCK_MOD = 1 << BLOCK_BITS


def aes_block(key, block):
    """AES-128 of one counter block, both as big-endian integers."""
    encryptor = Cipher(algorithms.AES(key.to_bytes(16, "big")), modes.ECB()).encryptor()
    data = encryptor.update(block.to_bytes(16, "big")) + encryptor.finalize()
    return int.from_bytes(data, "big")


class Stream:
    """Chips of the stream that starts at keystream position pos under a key and counter.

    Chip k is keystream bit pos + k: bit (pos + k) mod 128 of block
    counter + floor((pos + k) / 128), each block read from byte 0 down, most significant bit
    first. Bits are returned as 0 (chip +1) or 1 (chip -1).
    """

    def __init__(self, key, counter, position):
        self.key = key
        self.counter = counter
        self.position = position
        self._encryptor = Cipher(algorithms.AES(key.to_bytes(16, "big")), modes.ECB()).encryptor()
        self._blocks = {}

    def block(self, index):
        if index not in self._blocks:
            plain = (self.counter + index) % BLOCK_MOD
            data = self._encryptor.update(plain.to_bytes(16, "big"))
            self._blocks[index] = int.from_bytes(data, "big")
        return self._blocks[index]

    def bit(self, chip):
        absolute = self.position + chip
        block = self.block(absolute // BLOCK_BITS)
        return (block >> (BLOCK_BITS - 1 - absolute % BLOCK_BITS)) & 1

    def bits(self, first, count):
        return [self.bit(first + k) for k in range(count)]
