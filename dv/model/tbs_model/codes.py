"""Code slots: LFSR m-sequences, Gold codes and code-memory codes, as chips in {+1, -1, 0}."""

from dataclasses import dataclass, field

import numpy as np

SLOT_MSEQ = 0
SLOT_GOLD = 1
SLOT_MEMORY = 2
SLOT_UNUSED = 3

CODE_MEMORY_CHIPS = 1024
CODE_MEMORY_WORDS = 64
DEGREE_MIN = 4
DEGREE_MAX = 10

# One maximal-length tap setting per degree, in the register encoding (bit j = stage j)
MSEQ_TAPS = {
    4: 0b1001,
    5: 0b10010,
    6: 0b100001,
    7: 0b1000001,
    8: 0b11000011,
    9: 0b100001000,
    10: 0b1000000100,
}

# Preferred pair for degree-7 Gold codes: x^7 + x^3 + 1 and x^7 + x^3 + x^2 + x + 1
GOLD7_TAPS = (0b1001000, 0b1111000)


@dataclass(frozen=True)
class Lfsr:
    """One LFSR: degree 4..10, taps and seed with bit j belonging to stage j."""

    degree: int
    taps: int
    seed: int

    def bits(self, count):
        """Output bits for count steps from the seed."""
        if not DEGREE_MIN <= self.degree <= DEGREE_MAX:
            raise ValueError(f"LFSR degree {self.degree} outside {DEGREE_MIN}..{DEGREE_MAX}")
        mask = (1 << self.degree) - 1
        taps = self.taps & mask
        state = self.seed & mask
        top = self.degree - 1
        out = np.empty(count, dtype=np.uint8)
        for step in range(count):
            out[step] = (state >> top) & 1
            feedback = bin(state & taps).count("1") & 1
            state = ((state << 1) & mask) | feedback
        return out

    @classmethod
    def from_register(cls, value):
        """Decode a SLOT_LFSR_A/B register: [9:0] taps, [19:10] seed, [27:24] degree."""
        return cls(degree=(value >> 24) & 0xF, taps=value & 0x3FF, seed=(value >> 10) & 0x3FF)

    def register(self):
        return (self.degree << 24) | ((self.seed & 0x3FF) << 10) | (self.taps & 0x3FF)


def bits_to_chips(bits):
    """Bit 0 is chip +1 and bit 1 is chip -1."""
    return 1 - 2 * np.asarray(bits, dtype=np.int64)


def mseq(degree, taps=None, seed=1, length=None):
    """Chips of an m-sequence, one period (2^degree - 1) unless length is given."""
    taps = MSEQ_TAPS[degree] if taps is None else taps
    length = (1 << degree) - 1 if length is None else length
    return bits_to_chips(Lfsr(degree, taps, seed).bits(length))


def memory_chip(words, chip):
    """Chip value of code-memory chip c: 01 = +1, 11 = -1, 00 and 10 = 0."""
    code = (int(words[chip // 16]) >> (2 * (chip % 16))) & 0b11
    return {0b01: 1, 0b11: -1}.get(code, 0)


def memory_words(chips):
    """Pack up to 1024 chips in {+1, -1, 0} into 64 code-memory words."""
    words = [0] * CODE_MEMORY_WORDS
    encoding = {1: 0b01, -1: 0b11, 0: 0b00}
    for index, chip in enumerate(chips):
        words[index // 16] |= encoding[int(chip)] << (2 * (index % 16))
    return words


@dataclass
class Slot:
    """One code slot as software programs it."""

    kind: int = SLOT_UNUSED
    lfsr_a: Lfsr = field(default_factory=lambda: Lfsr(4, 0, 0))
    lfsr_b: Lfsr = field(default_factory=lambda: Lfsr(4, 0, 0))
    mem_base: int = 0

    def chips(self, length, code_memory=None):
        """One period of length chips; the generator restarts after length chips."""
        if self.kind == SLOT_MSEQ:
            return bits_to_chips(self.lfsr_a.bits(length))
        if self.kind == SLOT_GOLD:
            return bits_to_chips(self.lfsr_a.bits(length) ^ self.lfsr_b.bits(length))
        if self.kind == SLOT_MEMORY:
            if code_memory is None:
                raise ValueError("a memory slot needs the code memory")
            return np.array([memory_chip(code_memory, (self.mem_base + i) % CODE_MEMORY_CHIPS)
                             for i in range(length)], dtype=np.int64)
        raise ValueError("slot is unused")


def mseq_slot(degree, taps=None, seed=1):
    return Slot(kind=SLOT_MSEQ, lfsr_a=Lfsr(degree, MSEQ_TAPS[degree] if taps is None else taps, seed))


def gold_slot(degree, taps_a, taps_b, seed_a=1, seed_b=1):
    return Slot(kind=SLOT_GOLD, lfsr_a=Lfsr(degree, taps_a, seed_a), lfsr_b=Lfsr(degree, taps_b, seed_b))


def memory_slot(mem_base):
    return Slot(kind=SLOT_MEMORY, mem_base=mem_base)
