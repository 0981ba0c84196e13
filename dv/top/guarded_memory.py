"""Guard bands around every ring slot, and a check that each published record was written whole in its own slot."""

from dataclasses import dataclass, field

from pyuvm import uvm_subscriber

from axi_memory import BEAT_BYTES
from env import TestFailure

# Bytes left unwritten at the end of every slot and on both sides of the ring
GUARD_BYTES = 48


@dataclass
class RingLayout:
    base: int
    stride: int
    count: int
    # The largest record that any capture of the test may write into a slot
    record_limit: int

    def slot_of(self, address):
        if address < self.base or address >= self.base + self.stride * self.count:
            return None
        return (address - self.base) // self.stride

    def slot_start(self, slot):
        return self.base + slot * self.stride


def guarded_stride(record_limit):
    """A slot stride that leaves a guard band behind the largest record."""
    return record_limit + GUARD_BYTES


@dataclass
class SlotWrites:
    beats: set = field(default_factory=set)
    strays: list = field(default_factory=list)


class SlotGuard(uvm_subscriber):
    """Checks the record master's writes against the ring layout in force.

    Every burst must lie inside one slot, within the first record_limit bytes of it, which
    leaves a guard band at the end of each slot and keeps the bytes around the ring untouched.
    The memory refuses any other burst at its AW handshake. When software reads a record, the
    bursts that reached its slot since the slot was last read must cover exactly the model's
    record, from the slot start to its last byte, and nothing else.
    """

    def build_phase(self):
        self.memory = None
        self.layout = None
        self.expected_size = None
        self.writes = {}
        self.seen_bursts = 0
        self.problems = []
        self.records_checked = 0

    def attach(self, memory, expected_size):
        """expected_size(sequence) gives the model's record size in bytes, or None if unknown."""
        self.memory = memory
        self.expected_size = expected_size

    def set_layout(self, base, stride, count, record_limit):
        """The ring loaded by an accepted RING_INIT, guarded beyond record_limit in every slot."""
        if record_limit > stride:
            raise TestFailure(f"records of {record_limit} bytes do not fit a stride of {stride}")
        self.collect()
        self.layout = RingLayout(base, stride, count, record_limit)
        self.writes = {}
        self.memory.allowed = [(base + slot * stride, base + slot * stride + record_limit) for slot in range(count)]

    def collect(self):
        """File every burst that has landed since the last call under its slot."""
        done = self.memory.done
        while self.seen_bursts < len(done):
            burst = done[self.seen_bursts]
            self.seen_bursts += 1
            if self.layout is None:
                continue
            slot = self.layout.slot_of(burst.address)
            if slot is None or self.layout.slot_of(burst.end - 1) != slot:
                self.problems.append(f"burst {burst.number} at {burst.address:#x}..{burst.end:#x} is not inside "
                                     f"one slot of the ring")
                continue
            offset = burst.address - self.layout.slot_start(slot)
            writes = self.writes.setdefault(slot, SlotWrites())
            for beat in range(burst.beats):
                position = offset + BEAT_BYTES * beat
                if position in writes.beats:
                    writes.strays.append(f"burst {burst.number} writes slot offset {position} a second time")
                writes.beats.add(position)

    def write(self, record):
        self.collect()
        if self.layout is None:
            return
        header = record.header
        size = self.expected_size(header.sequence)
        writes = self.writes.pop(record.slot, SlotWrites())
        if size is None:
            return
        expected = set(range(0, size, BEAT_BYTES))
        outside = sorted(writes.beats - expected)
        missing = sorted(expected - writes.beats)
        if outside:
            self.problems.append(f"record {header.sequence} in slot {record.slot}: writes at slot offsets "
                                 f"{outside[:6]} beyond its {size} bytes")
        if missing:
            self.problems.append(f"record {header.sequence} in slot {record.slot}: {len(missing)} of its "
                                 f"{len(expected) } beats never written, first at offset {missing[0]}")
        if writes.strays:
            self.problems.append(f"record {header.sequence} in slot {record.slot}: {writes.strays[0]}")
        self.records_checked += 1

    def check(self):
        self.collect()
        if self.problems:
            raise TestFailure(f"{len(self.problems)} slot guard problems, first: {self.problems[0]}")
