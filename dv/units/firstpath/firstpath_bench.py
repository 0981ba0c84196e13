"""Stimulus, expected values and the cycle driver of the first-path estimator's testbench."""

import dataclasses

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.utils import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from tbs_model.compress import statistics
from tbs_model.firstpath import FirstPathEstimator
from tbs_model.pulse import raised_cosine

from line_reference import line_estimate

CLOCK_NS = 2.778
CLOCK_PS = 2778
TAP_W = 36
CONTEXTS = 8
WINDOW_MAX = 64
CODE_MIN = 15
TIME_MASK = (1 << 64) - 1

# Packed layouts of tbs_pkg, first member in the most significant bits
TAP_PAIR_FIELDS = [
    ("ontime1_q", TAP_W), ("ontime1_i", TAP_W), ("ontime0_q", TAP_W), ("ontime0_i", TAP_W),
    ("midchip1_q", TAP_W), ("midchip1_i", TAP_W), ("midchip0_q", TAP_W), ("midchip0_i", TAP_W),
    ("index", 10), ("upper_valid", 1), ("code", 2), ("code_last", 1), ("capture_last", 1),
    ("floor_applied", 1), ("scrambled", 1), ("tag", 3),
]
# scramble_cfg_t flattened into capture_cfg_t, its fields prefixed scr_
SCRAMBLE_CFG_FIELDS = [
    ("scr_epoch", 1), ("scr_enable", 1), ("scr_periodic_count", 8), ("scr_burst_periods", 17),
    ("scr_guard_periods", 7), ("scr_pattern_periods", 26), ("scr_burst_chips", 27),
    ("scr_anchor", 48), ("scr_window_start", 10), ("scr_noise_start", 6), ("scr_noise_log2", 3),
    ("scr_match_factor", 16), ("scr_counter", 128),
]
CAPTURE_CFG_FIELDS = [
    ("mode", 1), ("code_length", 11), ("code_count", 3), ("periods", 17), ("format", 2),
    ("floor_removal", 4), ("bin_offset", 10), ("noise_start", 10), ("noise_log2", 4),
    ("fp_threshold", 16), ("fp_window", 7), ("tap_spacing", 1),
] + SCRAMBLE_CFG_FIELDS
CAPTURE_STATUS_FIELDS = [
    ("sequence_number", 32), ("timestamp", 64), ("periods_done", 17), ("slip_count", 16),
    ("clip_count", 32), ("dropped_before", 16), ("missed_periods", 15), ("miss_run", 1),
    ("lock_lost", 1), ("sample_gap", 1), ("ended", 1), ("kind", 1), ("ks_block", 128),
    ("ks_bit", 7),
]
NOISE_FIELDS = [("tag", 3), ("code", 2), ("mean", 72)]
TOA_FIELDS = [("tag", 3), ("code", 2), ("computed", 1), ("toa", 64)]

# Ranging channels as the first-path study draws them (seed, geometry, 20 dB, scale 2^20)
STUDY_SEED = 7160
STUDY_LENGTH = 255
STUDY_FIRST_CHIP = 40
STUDY_SEPARATION = (1.0, 8.0)
STUDY_STRONGER_DB = 6.0
STUDY_SNR_DB = 20.0
STUDY_SCALE = 2.0 ** 20
STUDY_NOISE_START = 128
STUDY_NOISE_LOG2 = 6
STUDY_FACTOR = 24 * 256
STUDY_WINDOW = 32


def pack(fields, values):
    word = 0
    for name, size in fields:
        word = (word << size) | (int(values.get(name, 0)) & ((1 << size) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, size in reversed(fields):
        values[name] = word & ((1 << size) - 1)
        word >>= size
    return values


def pack_array(fields, elements):
    size = sum(width for _, width in fields)
    word = 0
    for position, element in enumerate(elements):
        word |= pack(fields, element) << (position * size)
    return word


def wrapped_pulse(delay, position, length):
    """Pulse of a path at position (chips) seen at delay, on a periodic CIR of length chips."""
    offset = (delay - position + length / 2) % length - length / 2
    return raised_cosine(offset)


@dataclasses.dataclass
class Code:
    """One code's half-chip CIR with its settings, and what the estimator must return."""

    length: int
    ontime: np.ndarray
    midchip: np.ndarray
    factor: int = STUDY_FACTOR
    window: int = STUDY_WINDOW
    noise_start: int = STUDY_NOISE_START
    noise_log2: int = STUDY_NOISE_LOG2
    periods: int = 64
    truth: float = None
    label: str = ""
    tag: int = 0
    slot: int = 0
    timestamp: int = 0
    noise_mean: int = 0
    expected: int = None
    earlier: bool = None
    delay: int = None
    cut: int = None
    send_noise: bool = True
    capture_last: bool = True
    noise_delay: int = None
    noise_given: int = None
    # A scrambled capture's window: 64 taps from window_start, while the context keeps the
    # committed N as context_length
    scrambled: bool = False
    window_start: int = 0
    context_length: int = None

    def prepare(self):
        tap_i = self.ontime.real.astype(np.int64)
        tap_q = self.ontime.imag.astype(np.int64)
        self.noise_mean, _ = statistics(tap_i, tap_q, self.noise_start, self.noise_log2)
        if self.noise_given is not None:
            self.noise_mean = self.noise_given
        # Window values above 64 act as 64; the model's estimator takes its window as given
        window = min(self.window, WINDOW_MAX)
        if self.scrambled:
            delay, self.earlier = line_estimate(self.ontime, self.midchip, self.noise_mean,
                                                self.factor, window)
            self.delay = 64 * self.window_start + delay
            self.expected = (self.timestamp + self.delay) & TIME_MASK
            return
        if self.length < CODE_MIN:
            self.expected = None
            return
        estimator = FirstPathEstimator(factor=self.factor / 256.0, window_chips=window,
                                       fixed_point=True)
        result = estimator.estimate(self.ontime, self.midchip, self.noise_mean)
        self.delay = int(result.delay)
        self.expected = (self.timestamp + self.delay) & TIME_MASK
        self.earlier = bool(result.earlier_path)

    def pairs(self):
        words = []
        for index in range(0, self.length, 2):
            upper = index + 1 < self.length
            fields = {
                "ontime0_i": self.ontime[index].real, "ontime0_q": self.ontime[index].imag,
                "midchip0_i": self.midchip[index].real, "midchip0_q": self.midchip[index].imag,
                "index": index, "upper_valid": int(upper), "code": self.slot,
                "code_last": int(index + 2 >= self.length), "tag": self.tag,
                "capture_last": int(self.capture_last and index + 2 >= self.length),
                "scrambled": int(self.scrambled),
            }
            if upper:
                fields.update({
                    "ontime1_i": self.ontime[index + 1].real, "ontime1_q": self.ontime[index + 1].imag,
                    "midchip1_i": self.midchip[index + 1].real,
                    "midchip1_q": self.midchip[index + 1].imag,
                })
            else:
                # Whatever sits in the unused lanes must not matter
                fields.update({"ontime1_i": -(1 << 35), "ontime1_q": (1 << 35) - 1,
                               "midchip1_i": (1 << 35) - 1, "midchip1_q": -(1 << 35)})
            words.append(pack(TAP_PAIR_FIELDS, {k: int(v) for k, v in fields.items()}))
        return words if self.cut is None else words[:self.cut]


def study_code(index):
    """Channel index of the first-path study: two paths, the later one 6 dB stronger."""
    rng = np.random.default_rng([STUDY_SEED, index])
    first = STUDY_FIRST_CHIP + rng.uniform(0.0, 1.0)
    separation = rng.uniform(*STUDY_SEPARATION)
    first_amp = np.exp(2j * np.pi * rng.uniform())
    later_amp = 10.0 ** (STUDY_STRONGER_DB / 20.0) * np.exp(2j * np.pi * rng.uniform())
    sigma = np.sqrt(10.0 ** (-STUDY_SNR_DB / 10.0) / 2.0)
    length = STUDY_LENGTH
    noise = sigma * (rng.standard_normal(2 * length) + 1j * rng.standard_normal(2 * length))
    rng.standard_normal(2)
    rng.standard_normal(2)
    delay = np.arange(2 * length) / 2.0
    cir = first_amp * raised_cosine(delay - first) + noise
    cir += later_amp * raised_cosine(delay - first - separation)
    cir = np.round(cir.real * STUDY_SCALE) + 1j * np.round(cir.imag * STUDY_SCALE)
    return Code(length, cir[0::2], cir[1::2], truth=first, label=f"study channel {index}")


def random_code(rng, length, paths=2, snr_db=20.0, scale_log2=20, position=None, window=None,
                factor=None):
    """A random one- or two-path CIR on a periodic code, anywhere on the CIR unless placed."""
    first = rng.uniform(0, length) if position is None else position
    delay = np.arange(2 * length) / 2.0
    amp = np.exp(2j * np.pi * rng.uniform())
    cir = amp * wrapped_pulse(delay, first, length)
    if paths > 1:
        later = 10.0 ** (rng.uniform(0, 10) / 20.0) * np.exp(2j * np.pi * rng.uniform())
        cir = cir + later * wrapped_pulse(delay, first + rng.uniform(1.0, 8.0), length)
    if snr_db is not None:
        sigma = np.sqrt(10.0 ** (-snr_db / 10.0) / 2.0)
        cir = cir + sigma * (rng.standard_normal(2 * length) + 1j * rng.standard_normal(2 * length))
    scale = 2.0 ** scale_log2
    cir = np.round(cir.real * scale) + 1j * np.round(cir.imag * scale)
    limit = (1 << 35) - 1
    cir = np.clip(cir.real, -limit, limit) + 1j * np.clip(cir.imag, -limit, limit)
    start = min(STUDY_NOISE_START, max(0, length - 64))
    code = Code(length, cir[0::2], cir[1::2], truth=first % length,
                noise_start=start, noise_log2=6 if length >= 64 else 4,
                label=f"N={length} paths={paths} snr={snr_db} scale=2^{scale_log2} at {first % length:.3f}")
    code.window = window if window is not None else int(rng.choice([8, 16, 32, 32, 64, 100]))
    code.factor = factor if factor is not None else int(rng.choice([6144, 4000, 9000, 20000]))
    return code


def clear_earlier_path(rng, length):
    """A first path and a path 6 dB stronger 2.5 to 4 chips after it, 40 dB over the noise, so
    that the search back finds the first one on a code of any length. A short code has no taps
    free of the paths for its noise mean, so the threshold factor is a quarter."""
    delay = np.arange(2 * length) / 2.0
    first = rng.uniform(0, length)
    later = first + rng.uniform(2.5, 4.0)
    cir = np.exp(2j * np.pi * rng.uniform()) * wrapped_pulse(delay, first, length)
    cir = cir + 2.0 * np.exp(2j * np.pi * rng.uniform()) * wrapped_pulse(delay, later, length)
    sigma = np.sqrt(1e-4 / 2.0)
    cir = cir + sigma * (rng.standard_normal(2 * length) + 1j * rng.standard_normal(2 * length))
    cir = np.round(cir.real * 2 ** 20) + 1j * np.round(cir.imag * 2 ** 20)
    return Code(length, cir[0::2], cir[1::2], factor=64, window=int(rng.choice([8, 16, 64])),
                noise_start=0, noise_log2=4, truth=first,
                label=f"N={length} first path at {first:.3f}, stronger one at {later % length:.3f}")


def correlator_schedule(codes, start=0, gap=0):
    """Transfer cycles of back-to-back codes as the post-correlator drains its holding bank.

    A code costs ceil(N/2) * ceil(N/128) cycles in passes of ceil(N/2) cycles, and the taps of a
    pass leave at one pair a cycle once the pass is done. gap adds idle cycles after each code,
    the same for all or one value per code. Returns {cycle: (code number, tap-pair word, first pair, last pair)}.
    """
    events = {}
    cycle = start
    gaps = list(gap) if hasattr(gap, "__len__") else [gap] * len(codes)
    for number, code in enumerate(codes):
        words = code.pairs()
        pass_cycles = (code.length + 1) // 2
        passes = (code.length + 127) // 128
        position = 0
        for p in range(passes):
            count = max(0, min(64, len(words) - position))
            first = cycle + (p + 1) * pass_cycles
            for t in range(count):
                index = 2 * (position + t)
                events[first + t] = (number, words[position + t], index == 0,
                                     index + 2 >= code.length)
            position += count
        cycle += pass_cycles * passes + gaps[number]
    return events


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.results = []
        self.contexts_cfg = [{} for _ in range(CONTEXTS)]
        self.contexts_status = [{} for _ in range(CONTEXTS)]
        self.noise_high = False

    async def start(self):
        dut = self.dut
        dut.postcorr_firstpath_valid.value = 0
        dut.postcorr_firstpath_taps.value = 0
        dut.compressor_firstpath_noise_valid.value = 0
        dut.compressor_firstpath_noise.value = 0
        dut.control_ctx_cfg.value = 0
        dut.control_ctx_status.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._monitor())

    @property
    def cycle(self):
        return round(get_sim_time(unit="ps") / CLOCK_PS)

    async def _monitor(self):
        valid = self.dut.firstpath_readout_valid
        while True:
            await RisingEdge(valid)
            while True:
                await FallingEdge(self.dut.clk)
                if not int(valid.value):
                    break
                fields = unpack(TOA_FIELDS, int(self.dut.firstpath_readout_toa.value))
                self.results.append((self.cycle, fields["tag"], fields["code"], fields["computed"],
                                     fields["toa"]))

    def configure(self, code):
        """Capture context of the code's tag: length, noise window and first-path settings."""
        self.contexts_cfg[code.tag] = {
            "code_length": code.context_length or code.length, "code_count": 4,
            "periods": code.periods, "noise_start": code.noise_start,
            "noise_log2": code.noise_log2, "fp_threshold": code.factor, "fp_window": code.window,
            "scr_window_start": code.window_start,
        }
        self.contexts_status[code.tag] = {"timestamp": code.timestamp,
                                          "kind": int(code.scrambled)}
        self.dut.control_ctx_cfg.value = pack_array(CAPTURE_CFG_FIELDS, self.contexts_cfg)
        self.dut.control_ctx_status.value = pack_array(CAPTURE_STATUS_FIELDS, self.contexts_status)

    async def play(self, codes, rng, gap=0, noise_delay=(1, 64), reset_at=None, stall=0.0):
        """Drive codes at the correlator's rate; each code's noise mean follows its last pair.

        Codes are configured as their first pair goes out, so tags may be reused. With stall,
        a pair waits a cycle with that probability, as holding-bank stalls would delay it.
        reset_at is a (first, last) pair of cycles with rst_n low. Returns the cycle of each
        code's last pair, and keeps the cycle of each code's first pair in sent_first.
        """
        events = correlator_schedule(codes, start=self.cycle + 2, gap=gap)
        queue = []
        noise_at = {}
        sent_last = {}
        self.sent_first = {}
        times = sorted(events)
        cursor = 0
        driving = False
        while cursor < len(times) or queue or noise_at:
            # Skip quiet stretches in one wait
            if not queue and not driving and reset_at is None:
                upcoming = [times[cursor]] if cursor < len(times) else []
                upcoming += list(noise_at)
                idle = min(upcoming) - self.cycle - 1
                if idle > 1:
                    await ClockCycles(self.dut.clk, idle, rising=False)
            await FallingEdge(self.dut.clk)
            if reset_at is not None:
                if self.cycle == reset_at[0]:
                    self.dut.rst_n.value = 0
                if self.cycle == reset_at[1]:
                    self.dut.rst_n.value = 1
            while cursor < len(times) and times[cursor] <= self.cycle:
                queue.append(events[times[cursor]])
                cursor += 1
            valid = 0
            if queue and not (stall and rng.random() < stall):
                number, word, first, last = queue.pop(0)
                if first:
                    self.configure(codes[number])
                    self.sent_first[number] = self.cycle
                self.dut.postcorr_firstpath_taps.value = word
                valid = 1
                if last:
                    sent_last[number] = self.cycle
                    delay = int(rng.integers(noise_delay[0], noise_delay[1] + 1))
                    if codes[number].noise_delay is not None:
                        delay = codes[number].noise_delay
                    if codes[number].send_noise:
                        noise_at.setdefault(self.cycle + delay, []).append(number)
            if valid != driving:
                self.dut.postcorr_firstpath_valid.value = valid
                driving = bool(valid)
            due = noise_at.pop(self.cycle, [])
            if due:
                number = due.pop(0)
                if due:
                    noise_at.setdefault(self.cycle + 1, []).extend(due)
                code = codes[number]
                self.dut.compressor_firstpath_noise.value = pack(
                    NOISE_FIELDS, {"tag": code.tag, "code": code.slot, "mean": code.noise_mean})
                self.dut.compressor_firstpath_noise_valid.value = 1
                self.noise_high = True
            elif self.noise_high:
                self.dut.compressor_firstpath_noise_valid.value = 0
                self.noise_high = False
        await FallingEdge(self.dut.clk)
        self.dut.postcorr_firstpath_valid.value = 0
        self.dut.compressor_firstpath_noise_valid.value = 0
        return sent_last

    async def drain(self, limit):
        """Wait until no result has come for limit cycles."""
        quiet = 0
        count = len(self.results)
        while quiet < limit:
            await FallingEdge(self.dut.clk)
            if len(self.results) != count:
                count = len(self.results)
                quiet = 0
            else:
                quiet += 1


def label_captures(codes, per_capture, first_tag=0, rng=None):
    """Give codes their capture tag, slot and capture timestamp, per_capture codes a capture."""
    timestamp = 0
    for number, code in enumerate(codes):
        capture, slot = divmod(number, per_capture)
        if slot == 0:
            timestamp = rng.getrandbits(64) if rng else 1000 * capture
        code.tag = (first_tag + capture) % 8
        code.slot = slot
        code.capture_last = slot == per_capture - 1 or number == len(codes) - 1
        code.timestamp = timestamp
        code.prepare()
    return codes


def check(bench, codes, log, require_all=True, results=None):
    """Results must answer the codes one for one, in order; returns (computed, skipped) numbers.

    A code the model gives a TOA must come back computed with exactly that TOA, unless it was
    skipped to keep up (allowed only without require_all). A code with no TOA expected (shorter
    than 15 chips, or given up on purpose by the test) must come back not computed with a zero
    TOA.
    """
    results = bench.results if results is None else results
    wrong = []
    if len(results) != len(codes):
        wrong.append(f"{len(results)} results for {len(codes)} codes")
    computed = {}
    skipped = []
    for number, (code, result) in enumerate(zip(codes, results)):
        cycle, tag, slot, done, toa = result
        if (tag, slot) != (code.tag, code.slot):
            wrong.append(f"result {number} is for tag {tag} slot {slot}, expected the code of tag "
                         f"{code.tag} slot {code.slot} ({code.label})")
        elif code.expected is None:
            if done or toa:
                wrong.append(f"{code.label}: computed TOA {toa:#x} where the model has none")
        elif not done:
            if toa:
                wrong.append(f"{code.label}: not computed but TOA {toa:#x}")
            skipped.append(number)
        elif toa != code.expected:
            wrong.append(f"{code.label} (tag {tag} slot {slot}): TOA {toa:#x}, model "
                         f"{code.expected:#x}, delay {(toa - code.timestamp) & TIME_MASK} "
                         f"against {code.delay}")
        else:
            computed[number] = (cycle, toa)
    for line in wrong[:20]:
        log.error(line)
    assert not wrong, f"{len(wrong)} wrong or unexpected results"
    if require_all:
        assert not skipped, f"no TOA for {[codes[n].label for n in skipped]}"
    return computed, skipped
