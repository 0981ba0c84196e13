"""Tracking-mode runs at the top level, judged by the acceptance metrics and the closed-loop model."""

from dataclasses import replace

import cocotb
from cocotb.triggers import Edge
import numpy as np
import pyuvm
from tbs_model import AcqSettings, Channel, Path, RunSettings
from tbs_model.channel import unpack_rails
from tbs_model.frontend import TRACKING_SCALE
from tbs_model.tracking import floor_removed_taps, period_at, run_tracking

import acquisition_trials as trials
import programs
import records
import registers as reg
import top_coverage
from env import TestFailure, watchdog
from expected import RunModel, config_from
from track_env import (ACQ_EVENTS, CYCLES_PER_PULL_IN, Drift, ERROR_LIMIT_DB, Figures, GAIN_TOLERANCE_DB, LOOP_SETTINGS,
                       PEAK_LOSS_LIMIT_DB, TRACK_ERRORS, TrackingTest, amplitude_for_peak, carrier_word, drift_figures,
                       error_db, gain_figure, model_figures, noise_words, rate_word, record_taps,
                       signal_and_noise_words, single_path_words, tracking_registers)

LENGTH = 255
FREQ_TOLERANCE = 0.01
RATE_TOLERANCE = 0.03

# Short captures average the converter's rounding over too few sampling phases for the
# use-case-1 limit (the model gives -44 to -50 dB at P = 16), so they are held to this instead
SHORT_CAPTURE_LIMIT_DB = -35.0


def plusarg(name, default):
    return int(cocotb.plusargs.get(name, default))


def single_path(amplitude, delay=3.0):
    return (Path(delay, amplitude),)


class DriftTest(TrackingTest):
    """Use case 1: one capture after lock, slot 0 with floor removal and slot 1 the same code plain."""

    clock_ppm = 40.0
    carrier_hz = 250e3
    noise_rms = 0.0

    async def scenario(self):
        env = self.env
        drift = Drift(self.clock_ppm, self.carrier_hz, self.noise_rms, periods=plusarg("periods", 256))
        await self.setup_ring(LENGTH, 2)
        await env.program(tracking_registers(LENGTH, [drift.slot, drift.slot], drift.periods, floor=0b01))
        words, clean = drift.words()
        origin = self.play(words)
        start = await self.start()
        [record] = await self.wait_records(1, drift.beats + 40_000)
        header, taps = record_taps(record)
        status = await self.loop_status()

        # The model on the same words from the START cycle, and a zero-offset capture for the peak
        offset = start - origin
        run = drift.run_model(words[offset:], None if clean is None else clean[offset:])
        reference_peak, reference_amplitude = drift.zero_offset_amplitude()
        expected = model_figures(drift, run, reference_peak, reference_amplitude)

        error, loss = drift_figures(drift, taps[0], reference_peak)
        figures = Figures(error, loss, slips=header.slips, model=expected)
        if self.noise_rms:
            figures.gain_db = gain_figure(drift, taps[1], run.captures[0].chip_noise, reference_amplitude)
        self.logger.info(f"N = {LENGTH}, P = {drift.periods}, {self.clock_ppm:+} ppm, {self.carrier_hz:+} Hz, "
                         f"noise {self.noise_rms}: {figures.describe()}")
        self.logger.info(f"loops: {status}")

        problems = []
        self.check_header(header, drift.periods)
        if header.slips != expected["slips"]:
            problems.append(f"{header.slips} slips, the model has {expected['slips']}")
        if status["track"] & 0b1100 != 0b1100:
            problems.append(f"TRACK_STATUS {status['track']:#x} without both locks")
        if self.noise_rms:
            ideal = 10 * np.log10(drift.periods * LENGTH)
            if abs(figures.gain_db - ideal) > GAIN_TOLERANCE_DB:
                problems.append(f"processing gain {figures.gain_db:.2f} dB, {ideal:.2f} +/- {GAIN_TOLERANCE_DB} dB")
        else:
            if error > ERROR_LIMIT_DB:
                problems.append(f"error energy {error:.1f} dB against the peak tap, limit {ERROR_LIMIT_DB} dB")
            if loss > PEAK_LOSS_LIMIT_DB:
                problems.append(f"peak loss {loss:.3f} dB, limit {PEAK_LOSS_LIMIT_DB} dB")

            # In steady state the loops hold the true offsets
            freq, rate = carrier_word(self.carrier_hz), rate_word(self.clock_ppm)
            if abs(status["freq"] - freq) > FREQ_TOLERANCE * abs(freq):
                problems.append(f"TRACK_FREQ {status['freq']}, expected {freq}")
            if abs(status["rate"] - rate) > RATE_TOLERANCE * abs(rate):
                problems.append(f"TRACK_RATE {status['rate']}, expected {rate}")
        if problems:
            raise TestFailure("; ".join(problems))
        top_coverage.sample_drift(self.clock_ppm, self.carrier_hz)
        await env.settle()


@pyuvm.test(**watchdog(400_000))
class DriftPlus(DriftTest):
    """Six-path channel, +40 ppm clock and +250 kHz carrier, no noise."""


@pyuvm.test(**watchdog(400_000))
class DriftMinus(DriftTest):
    """Six-path channel, -40 ppm clock and -250 kHz carrier, no noise."""

    clock_ppm = -40.0
    carrier_hz = -250e3


@pyuvm.test(**watchdog(400_000))
class ProcessingGain(DriftTest):
    """The drift case with noise, processing gain measured on the plain slot."""

    noise_rms = 6.0


@pyuvm.test(**watchdog(400_000))
class ProcessingGainMinus(DriftTest):
    """The noisy case at -40 ppm and -250 kHz."""

    clock_ppm = -40.0
    carrier_hz = -250e3
    noise_rms = 6.0


@pyuvm.test(**watchdog(400_000))
class LockLostMidCapture(TrackingTest):
    """The converter input turns to noise halfway through a capture, then the transmitter returns.

    The open capture must end with the lock-lost flag and the periods done, the sequencer must
    acquire again, and the next record must be a full capture within the use-case-1 limit.
    """

    async def scenario(self):
        env = self.env
        periods = 64
        drift = Drift(40.0, 250e3, periods=periods, pull_in_periods=200)
        await self.setup_ring(LENGTH, 1)
        await env.program(tracking_registers(LENGTH, [drift.slot], periods, floor=0b01))
        await env.regs.write("IRQ_ENABLE", reg.IRQ_RECORD | reg.IRQ_LOCK_LOST)
        words, _ = drift.words()
        origin = self.play(words)
        start = await self.start(reg.RUN_CONTINUOUS)
        await env.regs.wait_state(reg.STATE_RUN, limit=CYCLES_PER_PULL_IN, poll=64)
        run_cycle = env.ticker.cycle

        # Half a capture after RUN, the transmitter goes off
        await env.ticker.wait(periods * LENGTH // 4 + LENGTH)
        switch = env.ticker.cycle + 2
        quiet = noise_words(30 * LENGTH, 4.0, seed=3)
        self.play(quiet)
        [lost] = await self.wait_records(1, 8 * LENGTH + 20_000)
        state = reg.status_state(await env.regs.status())
        irq = await env.regs.read("IRQ_STATUS")

        # Back on, with the code at an arbitrary phase
        later = Drift(40.0, 250e3, periods=periods, pull_in_periods=200, seed=9)
        back_words, _ = later.words()
        self.play(back_words)
        received = await self.wait_records(2, later.beats + 40_000)
        await env.regs.control(reg.STOP)
        follow = received[1]

        # Model: the same words from START, the noise from the switch on
        model_words = np.concatenate([words[start - origin:switch - origin], quiet])
        model = run_tracking(model_words, drift.code, track=LOOP_SETTINGS, periods=periods)
        if model.loss_period is None:
            raise TestFailure("the model does not lose lock on this stimulus")
        # The loss is declared after the third missed period has ended, and the capture then runs
        # to the next period boundary, so it holds one period beyond the model's loss period
        model_after = model.loss_period + 2 - period_at(model, switch - start)

        header, taps = record_taps(lost)
        problems = []
        if not header.flags & records.FLAG_LOCK_LOST:
            problems.append(f"record {header.sequence} without the lock-lost flag ({header.flag_names()})")
        low, high = env.scoreboard.time_zero_window
        capture_cycle = (low + high) / 2 + header.timestamp / 128
        block_after = header.periods - (switch - capture_cycle) / (LENGTH / 2 * (1 + 40e-6))
        self.logger.info(f"lock lost: {header.periods} periods done, {block_after:.1f} after the switch; "
                         f"the model loses lock {model_after:.1f} periods after it; RUN at cycle {run_cycle}, "
                         f"switch at {switch}")
        if not 1 <= header.periods < periods:
            problems.append(f"{header.periods} periods done in the lock-lost record")
        if abs(block_after - model_after) > 2:
            problems.append(f"lock lost {block_after:.1f} periods after the switch, model {model_after:.1f}")
        # The losing period and the two misses before it are this capture's only missed periods
        if header.missed != 3 or not header.flags & records.FLAG_MISS_RUN:
            problems.append(f"{header.missed} missed periods and flags {header.flag_names()} in the lock-lost "
                            f"record, expected 3 and flag 8")
        if not irq & reg.IRQ_LOCK_LOST:
            problems.append(f"IRQ_STATUS {irq:#x} without LOCK_LOST")
        if state not in (reg.STATE_PENDING, reg.STATE_ACQUIRE):
            problems.append(f"state {state} after the lock-lost record, expected PENDING or ACQUIRE")

        follow_header, follow_taps = record_taps(follow)
        self.check_header(follow_header, periods)
        follow_error = error_db(follow_taps[0], drift.paths)
        self.logger.info(f"record {follow_header.sequence} after re-acquisition: error {follow_error:.1f} dB")
        if follow_header.sequence != header.sequence + 1:
            problems.append(f"record {follow_header.sequence} follows record {header.sequence}")
        if follow_error > ERROR_LIMIT_DB:
            problems.append(f"error {follow_error:.1f} dB after re-acquisition")
        if problems:
            raise TestFailure("; ".join(problems))
        await env.settle(limit=80_000)


@pyuvm.test(**watchdog(300_000))
class FloorWithMeasuredDc(TrackingTest):
    """Near-zero carrier, one path, DC measured with the transmitter off and then held.

    A residual DC would be averaged coherently at this carrier and the floor removal would
    spread it over every tap, so each off-peak tap must stay within the use-case-1 limit.
    """

    async def scenario(self):
        env = self.env
        periods = 64
        dc = 3 - 2j
        slot = programs.mseq(8)
        code = np.asarray(slot.chips(LENGTH))
        await self.setup_ring(LENGTH, 1)

        # DC with the transmitter off
        await env.program(tracking_registers(LENGTH, [slot], periods, floor=0b01))
        self.play(single_path_words(code, 0.0, 6000, noise_rms=0.6, seed=4, dc=dc))
        await env.regs.write("DC_CONTROL", 1)
        await env.ticker.wait(5000)
        await env.regs.write("DC_CONTROL", 0)
        stat = await env.regs.read("STAT_DC")
        dc_i = stat & 0xFFF
        dc_q = (stat >> 16) & 0xFFF
        dc_i -= (dc_i & 0x800) << 1
        dc_q -= (dc_q & 0x800) << 1
        if abs(dc_i - 4 * dc.real) > 1 or abs(dc_q - 4 * dc.imag) > 1:
            raise TestFailure(f"STAT_DC ({dc_i}, {dc_q}), expected about ({4 * dc.real:.0f}, {4 * dc.imag:.0f})")

        # Transmitter on, 2 kHz carrier, one path on the chip grid
        beats = 4000 + (160 + periods + 4) * LENGTH // 2
        words = single_path_words(code, 40 * np.exp(0.3j), beats, carrier_hz=2e3, delay=3.0, dc=dc)
        origin = self.play(words)
        start = await self.start()
        [record] = await self.wait_records(1, beats + 40_000)
        header, taps = record_taps(record)
        self.check_header(header, periods)

        removed = taps[0]
        power = np.abs(removed) ** 2
        peak = int(np.argmax(power))
        worst = float(np.max(np.delete(power, peak)) / power[peak])
        error = error_db(removed, single_path(40.0))

        settings = RunSettings(tracking=True, dc_offset_i=dc_i, dc_offset_q=dc_q)
        model = run_tracking(words[start - origin:], code, track=LOOP_SETTINGS, run=settings, periods=periods)
        model_removed = floor_removed_taps(model.captures[0].bins, code)
        model_power = np.abs(model_removed) ** 2
        model_worst = float(np.max(np.delete(model_power, np.argmax(model_power))) / model_power.max())
        self.logger.info(f"STAT_DC ({dc_i}, {dc_q}); worst off-peak tap {10 * np.log10(worst + 1e-30):.1f} dB, "
                         f"error {error:.1f} dB; model worst {10 * np.log10(model_worst + 1e-30):.1f} dB")
        problems = []
        if 10 * np.log10(worst + 1e-30) > ERROR_LIMIT_DB:
            problems.append(f"off-peak tap at {10 * np.log10(worst):.1f} dB against the peak")
        if error > ERROR_LIMIT_DB:
            problems.append(f"error energy {error:.1f} dB")
        if problems:
            raise TestFailure("; ".join(problems))
        await env.settle()


@pyuvm.test(**watchdog(300_000))
class DerotatorScaling(TrackingTest):
    """Carrier phase 45 degrees and peaks of 120 on each rail: no clip anywhere, CIR within the limit."""

    async def scenario(self):
        env = self.env
        periods = 64
        slot = programs.mseq(8)
        code = np.asarray(slot.chips(LENGTH))
        beats = 4000 + (160 + periods + 4) * LENGTH // 2

        # Scale the path so that the largest rail value is 120
        amplitude = amplitude_for_peak(code, 120, carrier_phase=np.pi / 4)
        words = single_path_words(code, amplitude, beats, carrier_phase=np.pi / 4, delay=3.0)
        peaks = [int(np.abs(rail).max()) for rail in unpack_rails(words)]
        if peaks != [120, 120]:
            raise TestFailure(f"stimulus peaks {peaks}, meant 120 on each rail")

        await self.setup_ring(LENGTH, 1)
        await env.program(tracking_registers(LENGTH, [slot], periods, floor=0b01))
        origin = self.play(words)
        start = await self.start()
        [record] = await self.wait_records(1, beats + 40_000)
        header, taps = record_taps(record)
        self.check_header(header, periods)
        error = error_db(taps[0], single_path(amplitude))
        clip_total = await env.regs.read("CLIP_TOTAL")

        model = run_tracking(words[start - origin:], code, track=LOOP_SETTINGS, periods=periods)
        model_error = error_db(floor_removed_taps(model.captures[0].bins, code), single_path(amplitude))
        self.logger.info(f"amplitude {amplitude:.1f} LSB, scale {TRACKING_SCALE}/8192: clips {header.clips}, "
                         f"CLIP_TOTAL {clip_total}, error {error:.1f} dB, model {model_error:.1f} dB")
        problems = []
        if header.clips:
            problems.append(f"record clip count {header.clips}")
        if clip_total:
            problems.append(f"CLIP_TOTAL {clip_total}")
        if error > ERROR_LIMIT_DB:
            problems.append(f"error energy {error:.1f} dB")
        if problems:
            raise TestFailure("; ".join(problems))
        await env.settle()


@pyuvm.test(**watchdog(1_400_000))
class SlipsInLongCapture(TrackingTest):
    """Chips 40 ppm faster than the converter fill the elastic buffer during a long capture.

    Every slip must be counted in the record, SLIP_TOTAL must agree, no capture may be dropped
    and the CIR must stay within the use-case-1 limit.
    """

    async def watch_slips(self):
        """Cover where each slip unit sits, from the slip report the resampler sends to control."""
        # A simulator that hides the net leaves the bins unhit, which the coverage target reports
        try:
            report = self.env.dut.resampler_control_slip
        except AttributeError:
            self.logger.warning("resampler_control_slip is not visible, slip positions are not covered")
            return
        valid_bit, bin_bits = 3 + 17 + 10, 10
        try:
            while True:
                await Edge(report)
                value = int(report.value)
                if value >> valid_bit & 1:
                    top_coverage.sample_slip_position(value & ((1 << bin_bits) - 1), LENGTH)
        except Exception as error:  # only the bins are lost, and the coverage target reports them
            self.logger.warning(f"slip positions not covered: {type(error).__name__}: {error}")

    async def scenario(self):
        env = self.env
        periods = plusarg("periods", 4096)

        # The channel model's clock_ppm is the converter's offset, so chips arrive faster at -40
        drift = Drift(-40.0, 100e3, periods=periods, paths=single_path(40.0), captures=2)
        await self.setup_ring(LENGTH, 1)
        await env.program(tracking_registers(LENGTH, [drift.slot], periods, floor=0b01))
        words, _ = drift.words()
        origin = self.play(words)
        cocotb.start_soon(self.watch_slips())
        start = await self.start(reg.RUN_COUNTED, 2)
        received = await self.wait_records(2, drift.beats + 60_000, poll=4096)
        slip_total = await env.regs.read("SLIP_TOTAL")
        slip_last = await env.regs.read("SLIP_LAST")
        dropped = await env.regs.read("CAPTURES_DROPPED")
        irq = await env.regs.read("IRQ_STATUS")

        model = drift.run_model(words[start - origin:])
        problems = []
        total = 0
        for index, record in enumerate(received):
            header, taps = record_taps(record)
            self.check_header(header, periods)
            error = error_db(taps[0], drift.paths)
            if index >= len(model.captures):
                problems.append(f"the model has no capture {index} on this stimulus")
                continue
            expected = len(model.captures[index].slips)
            self.logger.info(f"record {header.sequence}: {header.slips} slips (model {expected}), "
                             f"error {error:.1f} dB")
            total += header.slips
            if header.slips:
                top_coverage.sample_slip(drift.clock_ppm < 0)

            # The model's elastic buffer is an occupancy count, so a slip may fall either side of a boundary
            if bool(header.flags & records.FLAG_SLIPS) != (header.slips > 0):
                problems.append(f"record {header.sequence}: slips flag against {header.slips} slips")
            if abs(header.slips - expected) > 1:
                problems.append(f"record {header.sequence}: {header.slips} slips, model {expected}")
            if error > ERROR_LIMIT_DB:
                problems.append(f"record {header.sequence}: error {error:.1f} dB")
        if total == 0:
            problems.append("no slip in either capture")
        if slip_total != total:
            problems.append(f"SLIP_TOTAL {slip_total}, records hold {total}")
        last_bin, last_period = slip_last & 0x3FF, (slip_last >> 10) & 0x1FFFF
        if last_bin % 2 or last_period >= periods:
            problems.append(f"SLIP_LAST bin {last_bin}, period {last_period}: not the start of a slip unit")
        if total and not irq & reg.IRQ_SLIP:
            problems.append(f"IRQ_STATUS {irq:#x} without SLIP")
        if dropped:
            problems.append(f"{dropped} captures dropped")
        if [r.header.sequence for r in received] != [received[0].header.sequence, received[0].header.sequence + 1]:
            problems.append("records not consecutive")
        if problems:
            raise TestFailure("; ".join(problems))
        await env.settle()


@pyuvm.test(**watchdog(600_000))
class PullInNearLimit(TrackingTest):
    """A 1023-chip code with a carrier offset of 0.95 / (2T) pulls in, holds the frequency and captures."""

    async def scenario(self):
        env = self.env
        length, periods = 1023, 16
        limit_hz = 720e6 / length / 2
        drift = Drift(10.0, 0.95 * limit_hz, length=length, periods=periods, pull_in_periods=120,
                      paths=single_path(40.0))
        await self.setup_ring(length, 1)
        await env.program(tracking_registers(length, [drift.slot], periods, floor=0b01))
        words, _ = drift.words()
        origin = self.play(words)
        start = await self.start()
        [record] = await self.wait_records(1, drift.beats + 80_000, poll=2048)
        header, taps = record_taps(record)
        self.check_header(header, periods)
        status = await self.loop_status()
        error = error_db(taps[0], drift.paths)

        model = drift.run_model(words[start - origin:])
        model_error = error_db(floor_removed_taps(model.captures[0].bins, drift.code), drift.paths)
        freq = carrier_word(drift.carrier_hz)
        self.logger.info(f"{drift.carrier_hz:.0f} Hz: TRACK_FREQ {status['freq']} (true {freq}), error "
                         f"{error:.1f} dB, model {model_error:.1f} dB, model lock at period {model.run_period}")
        problems = []
        if abs(status["freq"] - freq) > FREQ_TOLERANCE * abs(freq):
            problems.append(f"TRACK_FREQ {status['freq']}, expected {freq}")
        if error > SHORT_CAPTURE_LIMIT_DB:
            problems.append(f"error energy {error:.1f} dB")
        if problems:
            raise TestFailure("; ".join(problems))
        await env.settle(limit=60_000)


def sequence_problems(headers):
    """Sequence gaps must equal the dropped counts in the headers that follow them."""
    problems = []
    for before, header in zip(headers, headers[1:]):
        missing = header.sequence - before.sequence - 1
        if header.dropped != missing or bool(header.flags & records.FLAG_DROPPED) != (missing > 0):
            problems.append(f"record {header.sequence}: {missing} captures missing before it, header counts "
                            f"{header.dropped} ({header.flag_names()})")
    return problems


@pyuvm.test(**watchdog(300_000))
class ModeChangeDuringCapture(TrackingTest):
    """MODE written to shared reference during a tracking capture.

    The open capture must finish as a full tracking record, and the run must restart in
    shared-reference mode, whose first record must be bit-exact against the model.
    """

    async def scenario(self):
        env = self.env
        periods = 32
        drift = Drift(40.0, 250e3, periods=periods, paths=single_path(40.0), captures=4)
        await self.setup_ring(LENGTH, 1)
        await env.program(tracking_registers(LENGTH, [drift.slot], periods, floor=0b01))
        words, _ = drift.words()
        self.play(words)
        stream = env.converter.stream
        await self.start(reg.RUN_CONTINUOUS)
        await env.regs.wait_state(reg.STATE_RUN, limit=CYCLES_PER_PULL_IN, poll=64)
        await env.ticker.wait(periods * LENGTH // 4)

        await env.regs.write("MODE", 0)
        await env.regs.commit()
        top_coverage.sample_config_change("MODE")
        config = config_from(env.regs.committed)
        received = await self.wait_records(3, 2 * periods * LENGTH + 40_000)
        await env.regs.control(reg.STOP)
        await env.settle(limit=40_000)

        headers = [record.header for record in received]
        problems = sequence_problems(headers)
        if headers[0].mode != 1 or headers[0].periods != periods:
            problems.append(f"first record in mode {headers[0].mode} with {headers[0].periods} periods")
        for header in headers[1:]:
            if header.mode != 0 or header.periods != periods:
                problems.append(f"record {header.sequence}: mode {header.mode}, {header.periods} periods")

        # The first shared-reference record, for each cycle at which TIME could read 0
        first = received[1]
        low, high = env.scoreboard.time_zero_window
        matched = None
        for time_zero in range(low, high + 1):
            start = time_zero + first.header.timestamp // 128
            capture = RunModel(stream, start, time_zero, config.run).capture(config, 0, first.header.sequence)
            if capture is not None and first.data[:len(capture.record)] == capture.record:
                matched = start
        self.logger.info(f"sequences {[header.sequence for header in headers]}, shared-reference run from "
                         f"cycle {matched}")
        if first.header.timestamp % 128:
            problems.append(f"shared-reference capture starts at timestamp {first.header.timestamp}, not on a beat")
        elif matched is None:
            problems.append(f"record {first.header.sequence} differs from the model for every start in the TIME "
                            f"window {low}..{high}")
        if problems:
            raise TestFailure("; ".join(problems))


@pyuvm.test(**watchdog(300_000))
class StalledReadout(TrackingTest):
    """W held off in a continuous tracking run while the next buffers complete.

    Every record must then be published whole and in order, a dropped capture must be
    counted in the next header, and every CIR must still be a clean single path.
    """

    async def scenario(self):
        env = self.env
        periods = 16
        capture_cycles = periods * LENGTH // 2
        drift = Drift(40.0, 250e3, periods=periods, paths=single_path(40.0), captures=10)
        await self.setup_ring(LENGTH, 1)
        await env.program(tracking_registers(LENGTH, [drift.slot], periods, floor=0b01))
        words, _ = drift.words()
        self.play(words)
        await self.start(reg.RUN_CONTINUOUS)
        await self.wait_records(1, drift.beats, poll=256)

        # Stall W from inside the next capture until two more have completed
        await env.ticker.wait(capture_cycles // 2)
        env.memory.model.w_ready.stall(env.ticker.cycle + 2 * capture_cycles + capture_cycles // 2)
        received = await self.wait_records(6, 8 * capture_cycles + 20_000, poll=256)
        state = reg.status_state(await env.regs.status())
        await env.regs.control(reg.STOP)
        await env.settle(limit=40_000)

        headers = [record.header for record in received]
        problems = sequence_problems(headers)
        errors = []
        for record in received:
            header, taps = record_taps(record)
            errors.append(round(error_db(taps[0], drift.paths), 1))
            if header.periods != periods or header.flags & (records.FLAG_LOCK_LOST | records.FLAG_DISCARDED):
                problems.append(f"record {header.sequence}: {header.periods} periods, {header.flag_names()}")
            if errors[-1] > SHORT_CAPTURE_LIMIT_DB:
                problems.append(f"record {header.sequence}: error {errors[-1]} dB")
        self.logger.info(f"sequences {[header.sequence for header in headers]}, dropped "
                         f"{[header.dropped for header in headers]}, errors {errors} dB")
        if state != reg.STATE_RUN:
            problems.append(f"state {state} after the stall, expected RUN")
        if problems:
            raise TestFailure("; ".join(problems))


@pyuvm.test(**watchdog(300_000))
class LockShortCodeMinus5Db(TrackingTest):
    """N = 15 at -5 dB per chip with the lock study's bit threshold and loss count: the run locks,
    pulls in and captures without losing lock. With the reset values the model loses lock."""

    seed = 3
    periods = 64
    captures = 2

    async def scenario(self):
        env = self.env
        length = 15
        slot = programs.mseq(4)
        code = np.asarray(slot.chips(length))
        trial = trials.draw_trial(self.seed, True, length=length)
        loops = trials.loop_settings(length)
        acquisition = trials.lock_settings(length)
        beats = 6000 + (trials.PULL_IN_LIMIT + self.periods * self.captures) * length // 2
        words = trials.trial_words(trial, code, beats)

        await self.setup_ring(length, 1)
        await env.program(tracking_registers(length, [slot], self.periods, loops=loops, acquisition=acquisition))
        await env.regs.write("IRQ_ENABLE", reg.IRQ_RECORD | reg.IRQ_LOCK_LOST)
        origin = self.play(words)
        start = await self.start(reg.RUN_COUNTED, self.captures)
        try:
            received = await self.wait_records(self.captures, beats + 20_000, poll=256)
        except TestFailure:
            self.logger.error(f"loops: {await self.loop_status()}, TRACK_ERRORS {await env.regs.read(TRACK_ERRORS):#x}")
            raise
        irq = await env.regs.read("IRQ_STATUS")
        events = await env.regs.read(ACQ_EVENTS)

        # The model on the same words, with the study's settings and with the reset values
        model = run_tracking(words[start - origin:], code, track=loops, acq_settings=acquisition,
                             periods=self.periods, captures=self.captures, max_pull_in=trials.PULL_IN_LIMIT,
                             latency=trials.LOOP_LATENCY_BEATS)
        reset = run_tracking(words[start - origin:], code, track=loops, acq_settings=trials.SETTINGS,
                             periods=self.periods, captures=self.captures, max_pull_in=trials.PULL_IN_LIMIT,
                             latency=trials.LOOP_LATENCY_BEATS)
        misses = sum(entry.get("missed", False) for entry in model.periods)
        channel = trial.channel
        self.logger.info(f"trial {self.seed}: {channel.clock_ppm:+.1f} ppm, {channel.carrier_offset_hz:+.0f} Hz; "
                         f"model locks at period {model.run_period} with {misses} missed periods and no loss; "
                         f"with ACQ_BIT 2.0 and LOSS_COUNT 3 it loses lock at period {reset.loss_period}")
        self.logger.info(f"block: ACQ_EVENTS {events:#x} ({events >> 16} missed periods), IRQ_STATUS {irq:#x}")

        problems = []
        if model.loss_period is not None or len(model.captures) != self.captures:
            problems.append(f"the model loses lock at period {model.loss_period} with the study's settings")
        headers = [records.parse_header(record.data) for record in received]
        counted = sum(header.missed for header in headers)
        if counted > events >> 16:
            problems.append(f"records count {counted} missed periods, more than the {events >> 16} of ACQ_EVENTS")
        for header in headers:
            if bool(header.flags & records.FLAG_MISS_RUN) and not header.missed:
                problems.append(f"record {header.sequence}: flag 8 with no missed period")
        if irq & reg.IRQ_LOCK_LOST:
            problems.append(f"IRQ_STATUS {irq:#x} with LOCK_LOST")
        for header in headers:
            try:
                self.check_header(header, self.periods, missed=None)
            except TestFailure as error:
                problems.append(str(error))
        if problems:
            raise TestFailure("; ".join(problems))
        await env.settle()


@pyuvm.test(**watchdog(500_000))
class MissedPeriods(TrackingTest):
    """The transmitter goes off for whole periods of a continuous run, with a loss count of 4:
    two periods inside capture 3, two across the boundary of captures 5 and 6, and for good from
    two periods before the end of capture 8. Captures 3, 5, 6 and 8 close normally with their
    missed periods counted, flag 8 only on 5 and 8, and the loss ends capture 9 with the lock-lost
    flag, flag 8 and 2 missed periods. The model confirms on the same words which periods miss."""

    length = 255
    periods = 8
    loss_count = 4
    margin = 4
    # (capture after the first record, first period off, periods off or None for good)
    gaps = ((3, 3, 2), (5, 7, 2), (8, 6, None))
    expected = {3: (2, False), 5: (1, True), 6: (1, False), 8: (2, True)}

    async def scenario(self):
        env = self.env
        length, periods = self.length, self.periods
        slot = programs.mseq(8)
        code = np.asarray(slot.chips(length))
        channel = Channel(paths=[Path(3.0, 30.0)], carrier_offset_hz=20e3)
        beats = 6000 + (400 + 12 * periods) * length // 2
        played, quiet = signal_and_noise_words(code, channel, beats, noise_rms=3.0, seed=17)
        acquisition = replace(AcqSettings(), loss_count=self.loss_count)
        await self.setup_ring(length, 1)
        await env.program(tracking_registers(length, [slot], periods, acquisition=acquisition))
        await env.regs.write("IRQ_ENABLE", reg.IRQ_RECORD | reg.IRQ_LOCK_LOST)
        origin = self.play(played)
        start = await self.start(reg.RUN_CONTINUOUS)
        [first] = await self.wait_records(1, beats + 40_000, poll=64)
        first_header = records.parse_header(first.data)

        # Capture boundaries at the converter port, from the first record's timestamp (0 ppm)
        low, high = env.scoreboard.time_zero_window
        first_cycle = (low + high) / 2 + first_header.timestamp / 128

        def period_cycle(capture, period):
            return first_cycle + (capture * periods + period) * length / 2

        off = []
        for capture, period, count in self.gaps:
            begin = int(period_cycle(capture, period)) - self.margin
            end = origin + played.size if count is None else int(period_cycle(capture, period + count)) + self.margin
            if begin <= env.ticker.cycle + 16:
                raise TestFailure(f"cycle {env.ticker.cycle}: too late to switch the transmitter off at {begin}")
            played[begin - origin:end - origin] = quiet[begin - origin:end - origin]
            off.append((begin, end))
        self.logger.info(f"first record {first_header.sequence} from cycle {first_cycle:.1f}; transmitter off over "
                         f"cycles {off}")

        # Misses counted before the loss
        await self.wait_records(8, 12 * periods * length, poll=64)
        events = await env.regs.read(ACQ_EVENTS)
        received = await self.wait_records(10, 8 * periods * length, poll=128)
        irq = await env.regs.read("IRQ_STATUS")
        state = reg.status_state(await env.regs.status())
        await env.regs.control(reg.ABORT)

        problems = self.check_model(played[start - origin:], code, acquisition, start, off)
        if events >> 16 != 4:
            problems.append(f"ACQ_EVENTS {events:#x} before the loss, expected 4 missed periods")
        for index, record in enumerate(received):
            header = records.parse_header(record.data)
            missed, flagged = self.expected.get(index, (0, False))
            lost = bool(header.flags & records.FLAG_LOCK_LOST)
            text = (f"record {header.sequence} (capture {index}): {header.missed} missed, flags "
                    f"{header.flag_names()}, {header.periods} periods")
            self.logger.info(text)
            if index < 9:
                if (header.missed, bool(header.flags & records.FLAG_MISS_RUN), lost) != (missed, flagged, False):
                    problems.append(f"{text}; expected {missed} missed, flag 8 {'set' if flagged else 'clear'}, "
                                    f"lock kept")
                if header.periods != periods:
                    problems.append(text)
            elif not lost or not 2 <= header.periods <= 4 or header.missed != 2 \
                    or not header.flags & records.FLAG_MISS_RUN:
                # The loss is declared by period 1, and the periods the capture completes after it
                # are not decided
                problems.append(f"{text}; expected the lock-lost flag after 2 to 4 periods, 2 missed and flag 8")
        if not irq & reg.IRQ_LOCK_LOST:
            problems.append(f"IRQ_STATUS {irq:#x} without LOCK_LOST")
        if state not in (reg.STATE_PENDING, reg.STATE_ACQUIRE):
            problems.append(f"state {state} after the loss, expected PENDING or ACQUIRE")
        if problems:
            raise TestFailure("; ".join(problems))
        await env.settle()

    def check_model(self, words, code, acquisition, start, off):
        """Every period wholly inside a gap misses in the model and every period clear of them hits,
        and the model loses lock on the fourth period of the last gap."""
        model = run_tracking(words, code, track=LOOP_SETTINGS, acq_settings=acquisition, periods=self.periods,
                             captures=20)
        problems = []
        inside = []
        for index, entry in enumerate(model.periods):
            if model.run_period is None or index < model.run_period or "missed" not in entry:
                continue
            first, last = start + entry["first_beat"], start + entry["last_beat"]
            overlap = sum(max(0, min(last, end) - max(first, begin) + 1) for begin, end in off)
            if overlap == last - first + 1:
                inside.append(index)
                if not entry["missed"]:
                    problems.append(f"model period {index} (cycles {first}..{last}) is off but hits")
            elif overlap < 2 * self.margin and entry["missed"]:
                problems.append(f"model period {index} (cycles {first}..{last}) misses with the transmitter on")
        last_gap = [index for index in inside if start + model.periods[index]["first_beat"] >= off[-1][0]]
        if len(last_gap) < self.loss_count or model.loss_period != last_gap[self.loss_count - 1]:
            problems.append(f"model loses lock at period {model.loss_period}, expected the fourth period of the "
                            f"last gap ({last_gap[:self.loss_count]})")
        self.logger.info(f"model: lock at period {model.run_period}, {len(inside)} periods wholly off, loss at "
                         f"period {model.loss_period}")
        return problems
