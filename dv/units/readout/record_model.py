"""Records and ring decisions, written from the specification (Records and the ring)."""

import random

RAW, TAP_FLOAT, BLOCK_FLOAT = 0, 1, 2
CHIP, HALF_CHIP = 0, 1
FLAG_LOCK_LOST, FLAG_SAMPLE_GAP, FLAG_SLIPS, FLAG_DROPPED = 0, 1, 2, 3
FLAG_DISCARDED, FLAG_BUS_ERROR, FLAG_TOA, FLAG_FLOOR, FLAG_MISS_RUN = 4, 5, 6, 7, 8
MASK16 = (1 << 16) - 1
ADDRESS_SPACE = 1 << 40

# Scrambled captures (Record of a scrambled capture)
KIND_PERIODIC, KIND_SCRAMBLED = 0, 1
SCRAMBLED_CHIPS = 64
SCRAMBLED_HEADER_BEATS = 4
HEADER_KIND_BIT, HEADER_MATCH_BIT, HEADER_KS_BIT_LSB = 58, 59, 105


def taps_per_code(length, spacing):
    """T: N taps in chip spacing, 2N in half-chip spacing."""
    return 2 * length if spacing == HALF_CHIP else length


def beats_per_code(fmt, length, spacing=CHIP):
    taps = taps_per_code(length, spacing)
    if fmt == RAW:
        return 9 * ((taps + 15) // 16)
    if fmt == TAP_FLOAT:
        return (taps + 3) // 4
    return 4 * ((taps + 15) // 16)


def record_beats(fmt, length, codes, spacing=CHIP):
    """B, the beats of a whole record: 2 + K header beats and K payloads."""
    return 2 + codes + codes * beats_per_code(fmt, length, spacing)


def gap_free_limit(fmt, length, codes, spacing=CHIP):
    """P_min and f of the gap-free condition: the correlator bound, and in half-chip spacing the
    larger of it and the bus bound, and the share of cycles W must take in a capture of P_min
    periods."""
    beats = record_beats(fmt, length, codes, spacing)
    correlator = 2 * codes * ((length + 127) // 128)
    bus = -(-5 * beats // (2 * length)) if spacing != CHIP else 0
    periods = max(correlator, bus)
    return periods, beats / (periods * length / 2)


class Capture:
    """One capture: its context fields, its payload beats and what became of it."""

    def __init__(self, rng, sequence, tag, length=None, codes=None, fmt=None, dropped=0,
                 computed=0.8, spacing=CHIP):
        self.sequence = sequence
        self.tag = tag
        self.length = length or rng.choice([15, 16, 17, 31, 33, 64, rng.randint(15, 200)])
        self.codes = codes or rng.randint(1, 4)
        self.fmt = rng.choice([RAW, TAP_FLOAT, BLOCK_FLOAT]) if fmt is None else fmt
        self.spacing = spacing
        self.mode = rng.randint(0, 1)
        self.periods_done = rng.randint(1, 65536)
        self.timestamp = rng.getrandbits(64)
        self.slips = rng.choice([0, 0, rng.getrandbits(16)])
        self.clip = rng.getrandbits(32)
        self.dropped_before = dropped
        self.lock_lost = rng.randint(0, 1)
        self.sample_gap = rng.randint(0, 1)
        self.floor_removal = rng.getrandbits(4)
        self.floor_applied = [rng.randint(0, 1) for _ in range(self.codes)]
        self.noise = [rng.getrandbits(32) for _ in range(self.codes)]
        self.peak = [rng.getrandbits(32) for _ in range(self.codes)]
        self.per_code = beats_per_code(self.fmt, self.length, self.spacing)
        self.data = [[rng.getrandbits(128) for _ in range(self.per_code)] for _ in range(self.codes)]
        # One first-path result per code: (computed, TOA)
        self.results = [(int(rng.random() < computed), rng.getrandbits(64))
                        for _ in range(self.codes)]
        # Drawn apart so that the main stream, and with it every test's timing, stays as it was
        extra = random.Random(sequence)
        self.missed = extra.choice([0, extra.getrandbits(15)])
        self.miss_run = extra.randint(0, 1)
        # Fields of scrambled captures that a periodic record must never show: the context's
        # keystream position and the compressor's match flag hold junk
        junk = random.Random(sequence + 0x5C4A)
        self.kind = KIND_PERIODIC
        self.ks_block = junk.getrandbits(128)
        self.ks_bit = junk.getrandbits(7)
        self.match = junk.randint(0, 1)
        self.given_up_from = None  # first code still unanswered when the record was given up
        self.fate = None      # allocated, discarded, lost
        self.slot = None
        self.stub = False
        self.header_failed = False
        self.fatal = False
        self.retired = False
        self.published = False
        self.released = 0

    def answers(self):
        """(computed, TOA) per code as the header reports them: codes given up while waiting
        are not computed, whatever their late answer says."""
        cut = self.codes if self.given_up_from is None else self.given_up_from
        return [result if code < cut else (0, 0) for code, result in enumerate(self.results)]

    @property
    def context_codes(self):
        return self.codes

    def floor_missing(self):
        return any((self.floor_removal >> code) & 1 and not self.floor_applied[code]
                   for code in range(self.codes))

    @property
    def payload_beats(self):
        return self.codes * self.per_code

    @property
    def header_beats(self):
        return 2 + self.codes

    @property
    def record_bytes(self):
        return 16 * (self.header_beats + self.payload_beats)

    def cfg(self):
        return {"mode": self.mode, "code_length": self.length, "code_count": self.context_codes,
                "periods": 2, "format": self.fmt, "floor_removal": self.floor_removal,
                "noise_start": 0, "noise_log2": 4, "fp_threshold": 0x400, "fp_window": 32,
                "tap_spacing": self.spacing}

    def status(self):
        return {"sequence_number": self.sequence, "timestamp": self.timestamp,
                "periods_done": self.periods_done, "slip_count": self.slips,
                "clip_count": self.clip, "dropped_before": self.dropped_before,
                "missed_periods": self.missed, "miss_run": self.miss_run,
                "lock_lost": self.lock_lost, "sample_gap": self.sample_gap, "ended": 1,
                "kind": self.kind, "ks_block": self.ks_block, "ks_bit": self.ks_bit}

    def beats(self):
        """Payload beats as the compressor sends them."""
        out = []
        for code in range(self.codes):
            for position, data in enumerate(self.data[code]):
                last = position == self.per_code - 1
                out.append({"data": data, "code": code, "code_last": int(last),
                            "capture_last": int(last and code == self.codes - 1),
                            "floor_applied": self.floor_applied[code], "tag": self.tag,
                            "noise_mean": self.noise[code] if last else 0,
                            "peak_power": self.peak[code] if last else 0,
                            "match": self.match if last else 0})
        return out

    def header(self, discarded, dropped_carry):
        """Header beats; discarded and dropped_carry are the counts carried from earlier captures."""
        dropped = min(MASK16, self.dropped_before + dropped_carry)
        discarded = min(MASK16, discarded)
        answers = self.answers()
        toa_missing = any(not computed for computed, _ in answers)
        floor_missing = self.floor_missing()
        flags = (self.lock_lost << FLAG_LOCK_LOST) | (self.sample_gap << FLAG_SAMPLE_GAP)
        flags |= int(self.slips != 0) << FLAG_SLIPS
        flags |= int(dropped != 0) << FLAG_DROPPED
        flags |= int(discarded != 0) << FLAG_DISCARDED
        flags |= int(toa_missing) << FLAG_TOA
        flags |= int(floor_missing) << FLAG_FLOOR
        flags |= self.miss_run << FLAG_MISS_RUN
        if self.stub:
            flags |= (1 << FLAG_BUS_ERROR) | (1 << FLAG_TOA)
        beat0 = (self.sequence | (self.length << 32) | (self.codes << 48) | (self.fmt << 52)
                 | (self.mode << 56) | (self.spacing << 57) | (self.periods_done << 64)
                 | (self.missed << 81) | (flags << 96) | (dropped << 112))
        beat1 = (self.timestamp | (self.slips << 64) | (discarded << 80) | (self.clip << 96))
        beats = [beat0, beat1]
        for code in range(self.codes):
            if self.stub:
                beats.append(0)
            else:
                computed, toa = answers[code]
                beats.append((toa if computed else 0) | (self.noise[code] << 64)
                             | (self.peak[code] << 96))
        return beats

    def record(self, discarded, dropped_carry):
        """Every beat of the record at its slot; a stub promises its header only."""
        beats = self.header(discarded, dropped_carry)
        if not self.stub:
            for code in range(self.codes):
                beats += self.data[code]
        return beats


class ScrambledCapture(Capture):
    """A scrambled capture: one code of 64 taps (128 in half-chip spacing) whatever N and K its
    context holds, and a header of three fixed beats, the third the keystream block, then the
    code's beat. Beat 0 carries the kind, the match flag and the keystream bit."""

    def __init__(self, rng, sequence, tag, fmt=None, spacing=CHIP, dropped=0, computed=0.8,
                 length=None):
        super().__init__(rng, sequence, tag, length=length, codes=1, fmt=fmt, dropped=dropped,
                         computed=computed, spacing=spacing)
        self.kind = KIND_SCRAMBLED
        self.committed_codes = rng.randint(1, 4)
        self.ks_block = rng.getrandbits(128)
        self.ks_bit = rng.getrandbits(7)
        self.match = rng.randint(0, 1)
        # Floor removal requested for the slot but never applied: flag 7 stays clear all the same
        self.floor_removal |= 1
        self.floor_applied = [0]
        self.per_code = beats_per_code(self.fmt, SCRAMBLED_CHIPS, self.spacing)
        self.data = [[rng.getrandbits(128) for _ in range(self.per_code)]]

    @property
    def context_codes(self):
        return self.committed_codes

    @property
    def header_beats(self):
        return SCRAMBLED_HEADER_BEATS

    def floor_missing(self):
        return False

    def header(self, discarded, dropped_carry):
        beats = super().header(discarded, dropped_carry)
        beats[0] |= ((1 << HEADER_KIND_BIT) | (self.match << HEADER_MATCH_BIT)
                     | (self.ks_bit << HEADER_KS_BIT_LSB))
        # A stub keeps the keystream block and clears only the code beat
        beats.insert(2, self.ks_block)
        return beats


# Records the readout keeps waiting for first-path answers before it gives the oldest up
GIVE_UP_AT = 120


class Ring:
    """Slot decisions at each capture's first beat, and the counts for the next header."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.base = 0
        self.stride = 0
        self.count = 0
        self.alloc = 0
        self.halted = False
        self.slots = {}
        self.epoch = []
        self.pending = []      # captures since the last published one, in order

    def init(self, base, stride, count):
        self.base, self.stride, self.count = base, stride, count
        self.alloc = 0
        self.halted = False
        self.slots = {}
        self.epoch = []        # records allocated since this RING_INIT, in retirement order

    def first_beat(self, capture, consumer):
        """A record is discarded whole when the ring is halted or full, or when it is larger than
        the stride in force."""
        full = self.count == 0 or (self.alloc + 1) % self.count == consumer
        too_large = capture.record_bytes > self.stride
        self.pending.append(capture)
        if self.halted or full or too_large:
            capture.fate = "discarded"
            return
        capture.fate = "allocated"
        capture.slot = self.alloc
        self.slots[self.alloc] = capture
        self.epoch.append(capture)
        self.alloc = (self.alloc + 1) % self.count

    def header_failed(self, capture):
        """A header write failed. Only the first failure in retirement order since RING_INIT is
        the fatal one; every later record of the same ring is discarded as it retires."""
        capture.header_failed = True
        for other in self.epoch:
            other.fatal = False
        for other in self.epoch:
            if other.header_failed:
                other.fatal = True
                break

    def slot_address(self, slot):
        return (self.base + slot * self.stride) % ADDRESS_SPACE

    def carried(self, capture):
        """Records discarded and captures dropped that the header of this capture reports: every
        capture since the previous published record, which are all unpublished, counts its
        dropped captures, and every one but the fatal record counts as discarded."""
        index = self.pending.index(capture)
        earlier = [other for other in self.pending[:index] if other.fate != "lost"]
        discarded = sum(1 for other in earlier if not other.fatal)
        dropped = sum(other.dropped_before for other in earlier)
        return min(MASK16, discarded), min(MASK16, dropped)

    def published(self, capture):
        index = self.pending.index(capture)
        self.pending = self.pending[index + 1:]


def random_rng(seed):
    return random.Random(seed)
