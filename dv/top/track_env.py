"""Tracking-mode frame: records judged by the acceptance metrics against the closed-loop model."""

from dataclasses import dataclass, field

import numpy as np
from pyuvm import uvm_subscriber
from tbs_model import Channel, Path
from tbs_model.acquisition import AcqSettings
from tbs_model.channel import SAMPLE_RATE, SAMPLES_PER_BEAT, SAMPLES_PER_CHIP, baseband, converter_samples, pack_words
from tbs_model.loops import TrackSettings
from tbs_model.tracking import (SIX_PATHS, chip_amplitude, converter_stream, fit_cir, floor_removed_taps, plain_taps,
                                processing_gain, run_tracking)

import programs
import records
import registers as reg
import top_coverage
from env import TestFailure, TopEnv, TopTest, stride_for
from stimulus import Stream

# Loop settings chosen by the tracking study
LOOP_SETTINGS = TrackSettings(log2_periods=1, fll_enable=1, fll_shift=1, pll_proportional=1, pll_integral=14,
                              dll_proportional=1, dll_integral=13)

ACQ_STATUS, ACQ_PHASE, ACQ_NOISE, ACQ_DWELLS = 0x170, 0x174, 0x178, 0x17C
ACQ_EVENTS, TRACK_STATUS, TRACK_FREQ, TRACK_RATE, TRACK_ERRORS = 0x194, 0x198, 0x19C, 0x1A0, 0x1A4
STAGE_LOCKED = 3

ERROR_LIMIT_DB = -45.0
PEAK_LOSS_LIMIT_DB = 0.3
GAIN_TOLERANCE_DB = 0.5
CYCLES_PER_PULL_IN = 200_000


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def carrier_word(hz):
    return round(hz / SAMPLE_RATE * 2 ** 32)


def rate_word(clock_ppm):
    """R at which the timing NCO follows a channel whose chip lasts 2 (1 + ppm) samples."""
    return round(2 * clock_ppm * 1e-6 * 2 ** 32)


def tracking_registers(length, slots, periods, floor=0, loops=LOOP_SETTINGS, acquisition=None, extra=None):
    values = programs.capture_registers(length, slots, periods, floor=floor)
    values[reg.offset("MODE")] = 1
    values.update(loops.registers())
    for name, value in (acquisition or AcqSettings()).registers().items():
        values[reg.offset(name)] = value
    values.update(extra or {})
    return values


def noise_words(beats, noise_rms, seed):
    rng = np.random.default_rng(seed)
    count = SAMPLES_PER_BEAT * beats
    samples = noise_rms * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    rails = np.clip(np.stack([np.round(samples.real), np.round(samples.imag)]), -128, 127)
    return pack_words(rails[0] + 1j * rails[1])


@dataclass
class Drift:
    """A channel under clock and carrier offset, its converter words, and what the model makes of them."""

    clock_ppm: float
    carrier_hz: float
    noise_rms: float = 0.0
    length: int = 255
    periods: int = 256
    paths: tuple = SIX_PATHS
    carrier_phase: float = 0.0
    seed: int = 5
    pull_in_periods: int = 160
    captures: int = 1

    def channel(self, clock_ppm=None, carrier_hz=None, noise_rms=None):
        return Channel(paths=list(self.paths), clock_ppm=self.clock_ppm if clock_ppm is None else clock_ppm,
                       carrier_offset_hz=self.carrier_hz if carrier_hz is None else carrier_hz,
                       carrier_phase=self.carrier_phase,
                       noise_rms=self.noise_rms if noise_rms is None else noise_rms, seed=self.seed)

    @property
    def slot(self):
        return programs.mseq(self.length.bit_length())

    @property
    def code(self):
        return np.asarray(self.slot.chips(self.length))

    @property
    def beats(self):
        return 4000 + (self.pull_in_periods + self.periods * self.captures + 4) * self.length // 2

    def words(self, **changes):
        return converter_stream(self.code, self.channel(**changes), self.beats)

    def run_model(self, words, clean=None, loops=LOOP_SETTINGS):
        return run_tracking(words, self.code, track=loops, periods=self.periods, captures=self.captures,
                            clean_words=clean)

    def zero_offset_amplitude(self, loops=LOOP_SETTINGS):
        """Peak of the floor-removed CIR and amplitude per chip of a zero-offset, noise-free capture."""
        words, _ = self.words(clock_ppm=0.0, carrier_hz=0.0, noise_rms=0.0)
        run = self.run_model(words, loops=loops)
        removed = floor_removed_taps(run.captures[0].bins, self.code)
        return float(np.max(np.abs(removed))), chip_amplitude(removed, self.paths, self.periods)


def record_taps(record):
    """Complex taps of every code of a raw record."""
    header, codes = records.parse(record.data)
    if header.fmt != records.RAW:
        raise TestFailure(f"record {header.sequence} has format {header.fmt}, expected raw")
    return header, [np.array(code.mantissa_i) + 1j * np.array(code.mantissa_q) for code in codes]


def error_db(taps, paths):
    return 10 * np.log10(fit_cir(taps, paths)[2])


class RecordCollector(uvm_subscriber):
    """Keeps every published record in order of publication."""

    def build_phase(self):
        self.received = {}
        self.order = []
        self.errors = []

    def write(self, record):
        header = records.parse_header(record.data)
        record.header = header
        if self.order and header.sequence <= self.order[-1]:
            self.errors.append(f"record {header.sequence} published after record {self.order[-1]}")
        self.received[header.sequence] = record
        self.order.append(header.sequence)
        top_coverage.sample_record(header)

    def check_phase(self):
        if self.errors:
            raise TestFailure(self.errors[0])


class TrackingEnv(TopEnv):
    def build_phase(self):
        super().build_phase()
        self.collector = RecordCollector("collector", self)

    def connect_phase(self):
        self.ring.ap.connect(self.collector.analysis_export)


class TrackingTest(TopTest):
    """Common steps of a tracking run: program, play the converter, start, collect records."""

    def build_phase(self):
        self.env = TrackingEnv("env", self)

    async def setup_ring(self, length, codes, slots=None):
        await self.env.ring.configure(self.ring_base, stride_for(records.RAW, length, codes), slots or self.ring_slots)
        self.env.ring.run()

    def play(self, words, valid=None):
        """Play words from the next cycle on; returns the TB cycle of the first."""
        origin = self.env.ticker.cycle + 2
        flags = np.ones(words.size, dtype=bool) if valid is None else valid
        self.env.converter.play(Stream(words, flags, origin))
        return origin

    async def start(self, kind=reg.RUN_COUNTED, count=1):
        regs = self.env.regs
        await regs.write("RUN_CONTROL", kind)
        if kind == reg.RUN_COUNTED:
            await regs.write("CAPTURE_COUNT", count)
        await regs.control(reg.START)
        return self.env.ticker.cycle

    async def wait_records(self, count, limit, poll=512):
        """Wait until `count` records have been read; returns them in order."""
        env = self.env
        deadline = env.ticker.cycle + limit
        while len(env.collector.order) < count:
            if env.ticker.cycle > deadline:
                state = reg.status_state(await env.regs.status())
                track = await env.regs.read(TRACK_STATUS)
                acq = await env.regs.read(ACQ_STATUS)
                raise TestFailure(f"{len(env.collector.order)} of {count} records within {limit} cycles "
                                  f"(state {state}, TRACK_STATUS {track:#x}, ACQ_STATUS {acq:#x})")
            await env.ticker.wait(poll)
        return [env.collector.received[sequence] for sequence in env.collector.order[:count]]

    async def loop_status(self):
        regs = self.env.regs
        return {
            "track": await regs.read(TRACK_STATUS),
            "freq": signed32(await regs.read(TRACK_FREQ)),
            "rate": signed32(await regs.read(TRACK_RATE)),
            "acq": await regs.read(ACQ_STATUS),
            "phase": await regs.read(ACQ_PHASE),
        }

    def check_header(self, header, periods, flags_clear=records.FLAG_LOCK_LOST | records.FLAG_SAMPLE_GAP
                     | records.FLAG_DROPPED | records.FLAG_DISCARDED | records.FLAG_BUS_ERROR, missed=0):
        """Mode, periods done and flags of a record; missed is its expected count of missed periods,
        None where the test judges them itself."""
        problems = []
        if header.mode != 1:
            problems.append(f"mode {header.mode}")
        if header.periods != periods:
            problems.append(f"{header.periods} periods done, expected {periods}")
        if header.flags & flags_clear:
            problems.append(f"flags {header.flag_names()}")
        if missed is not None and (header.missed != missed or (header.flags & records.FLAG_MISS_RUN) and not missed):
            problems.append(f"{header.missed} missed periods and flags {header.flag_names()}, expected {missed} missed")
        if problems:
            raise TestFailure(f"record {header.sequence}: " + ", ".join(problems))


@dataclass
class Figures:
    """Acceptance figures of one capture, from the block and from the model on the same words."""

    error_db: float
    peak_loss_db: float
    gain_db: float = None
    slips: int = 0
    model: dict = field(default_factory=dict)

    def describe(self):
        text = f"error {self.error_db:.1f} dB, peak loss {self.peak_loss_db:.3f} dB"
        if self.gain_db is not None:
            text += f", processing gain {self.gain_db:.2f} dB"
        return text + f", {self.slips} slips; model {self.model}"


def drift_figures(drift, removed, reference_peak):
    return error_db(removed, drift.paths), 20 * np.log10(reference_peak / float(np.max(np.abs(removed))))


def gain_figure(drift, plain, chip_noise, reference_amplitude):
    return processing_gain(plain, drift.paths, drift.periods, chip_noise, reference_amplitude)


def model_figures(drift, run, reference_peak, reference_amplitude):
    capture = run.captures[0]
    removed = floor_removed_taps(capture.bins, drift.code)
    error, loss = drift_figures(drift, removed, reference_peak)
    out = {"error dB": round(error, 1), "peak loss dB": round(loss, 3), "slips": len(capture.slips),
           "lock period": run.run_period}
    if capture.clean_bins is not None:
        out["gain dB"] = round(gain_figure(drift, plain_taps(capture.bins, drift.code), capture.chip_noise,
                                           reference_amplitude), 2)
    return out


def single_path_words(code, amplitude, beats, clock_ppm=0.0, carrier_hz=0.0, carrier_phase=0.0, delay=3.0,
                      noise_rms=0.0, seed=1, dc=0j):
    channel = Channel(paths=[Path(delay, amplitude)], clock_ppm=clock_ppm, carrier_offset_hz=carrier_hz,
                      carrier_phase=carrier_phase, noise_rms=noise_rms, seed=seed)
    samples = converter_samples(code, channel, SAMPLES_PER_BEAT * beats) + dc
    rails = np.clip(np.stack([samples.real, samples.imag]), -128, 127)
    return pack_words(rails[0] + 1j * rails[1])


def amplitude_for_peak(code, peak, carrier_phase=0.0, delay=3.0):
    """Path amplitude at which the largest rail value, once rounded, is exactly `peak`."""
    times = np.arange(SAMPLES_PER_CHIP * code.size) / SAMPLES_PER_CHIP
    signal = baseband(code, Channel(paths=[Path(delay, 1.0)]), times) * np.exp(1j * carrier_phase)
    return (peak + 0.2) / max(np.abs(signal.real).max(), np.abs(signal.imag).max())


def signal_and_noise_words(code, channel, beats, noise_rms, seed):
    """Converter words of the channel with noise, and of the same noise alone, so that whole
    stretches of the transmitter can be switched off by taking words from the second."""
    index = np.arange(SAMPLES_PER_BEAT * beats)
    times = index / (SAMPLES_PER_CHIP * (1.0 + channel.clock_ppm * 1e-6))
    signal = baseband(code, channel, times)
    signal = signal * np.exp(1j * (2 * np.pi * channel.carrier_offset_hz * index / SAMPLE_RATE + channel.carrier_phase))
    rng = np.random.default_rng(seed)
    noise = noise_rms * (rng.standard_normal(index.size) + 1j * rng.standard_normal(index.size))

    def words(samples):
        rails = np.clip(np.stack([np.round(samples.real), np.round(samples.imag)]), -128, 127)
        return pack_words(rails[0] + 1j * rails[1])
    return words(signal + noise), words(noise)
