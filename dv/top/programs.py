"""Register settings of typical captures, and the codes they use."""

from dataclasses import dataclass

import numpy as np
from tbs_model import GOLD7_TAPS, MSEQ_TAPS, Lfsr, memory_words
from tbs_model.codes import SLOT_GOLD, SLOT_MEMORY, SLOT_MSEQ, Slot

import registers as reg


@dataclass
class SlotProgram:
    kind: int
    lfsr_a: Lfsr = Lfsr(4, 0, 0)
    lfsr_b: Lfsr = Lfsr(4, 0, 0)
    mem_base: int = 0

    def registers(self, slot):
        return {
            reg.slot_offset(slot, "KIND"): self.kind,
            reg.slot_offset(slot, "LFSR_A"): self.lfsr_a.register(),
            reg.slot_offset(slot, "LFSR_B"): self.lfsr_b.register(),
            reg.slot_offset(slot, "MEM_BASE"): self.mem_base,
        }

    def chips(self, length, code_memory=None):
        return Slot(self.kind, self.lfsr_a, self.lfsr_b, self.mem_base).chips(length, code_memory)


def mseq(degree, seed=1, taps=None):
    return SlotProgram(SLOT_MSEQ, Lfsr(degree, MSEQ_TAPS[degree] if taps is None else taps, seed))


def gold7(seed_a=1, seed_b=1):
    return SlotProgram(SLOT_GOLD, Lfsr(7, GOLD7_TAPS[0], seed_a), Lfsr(7, GOLD7_TAPS[1], seed_b))


def gold(degree, taps_a, taps_b, seed_a=1, seed_b=1):
    return SlotProgram(SLOT_GOLD, Lfsr(degree, taps_a, seed_a), Lfsr(degree, taps_b, seed_b))


def memory(base):
    return SlotProgram(SLOT_MEMORY, mem_base=base)


def ternary_code(rng, length, zeros=0.2):
    """Random chips in {+1, -1, 0} for the code memory."""
    chips = rng.choice([1, -1], size=length)
    chips[rng.random(length) < zeros] = 0
    return chips


def code_memory_registers(chips, base=0):
    """CODE_MEM words holding `chips` from chip `base` on (the rest of each word zero)."""
    placed = [0] * 1024
    for index, chip in enumerate(chips):
        placed[(base + index) % 1024] = int(chip)
    return {0x1000 + 4 * word: value for word, value in enumerate(memory_words(placed))}


def capture_registers(length, slots, periods=1, fmt=0, floor=0, noise_start=0, noise_log2=0, extra=None,
                      spacing=None):
    """Every register of a shared-reference capture, by offset. TAP_SPACING is written only when
    spacing is given, so that a test that leaves it alone never touches the register."""
    values = {
        reg.offset("MODE"): 0,
        reg.offset("CODE_LENGTH"): length,
        reg.offset("CODE_COUNT"): len(slots),
        reg.offset("PERIODS"): periods,
        reg.offset("FORMAT"): fmt,
        reg.offset("FLOOR_REMOVAL"): floor,
        reg.offset("NOISE_WINDOW"): (noise_log2 << 16) | noise_start,
        reg.offset("CARRIER_FREQ"): 0,
        reg.offset("CARRIER_PHASE"): 0,
        reg.offset("TIMING_STEP_LO"): 0,
        reg.offset("TIMING_STEP_HI"): 2,
        reg.offset("TIMING_PHASE"): 0,
        reg.offset("DC_OFFSET"): 0,
    }
    if spacing is not None:
        values[reg.offset("TAP_SPACING")] = spacing
    for slot in range(4):
        program = slots[slot] if slot < len(slots) else SlotProgram(3)
        values.update(program.registers(slot))
    values.update(extra or {})
    return values


def codes_of(slots, length, code_memory_values=None):
    words = [0] * 64
    for address, value in (code_memory_values or {}).items():
        words[(address - 0x1000) // 4] = value
    return [np.asarray(program.chips(length, words)) for program in slots]
