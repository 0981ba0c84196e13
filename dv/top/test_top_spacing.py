"""Half-chip tap spacing at the top level: records against the model, both spacings side by side, tracking."""

from dataclasses import dataclass
from fractions import Fraction

import numpy as np
import pyuvm
from tbs_model.tracking import fit_cir, half_chip_taps

import programs
import records
import registers as reg
import stimulus
import top_coverage
from env import TestFailure, stride_for, watchdog
from expected import config_from, with_changes
from test_top_capture import CaptureSpec, CaptureTest
from track_env import (ERROR_LIMIT_DB, PEAK_LOSS_LIMIT_DB, Drift, TrackingTest, record_taps, tracking_registers)

HALF = records.HALF_CHIP
CHIP = records.CHIP
MANTISSA_MIN, MANTISSA_MAX = -4096, 4095


@dataclass
class SpacedSpec(CaptureSpec):
    """A single capture with its tap spacing, which is always written."""

    spacing: int = HALF

    def registers(self):
        values = programs.capture_registers(self.length, self.slots, self.periods, self.fmt, self.floor,
                                            self.noise_start, self.noise_log2, spacing=self.spacing)
        values.update(self.memory)
        return values

    def stride(self):
        return stride_for(self.fmt, self.length, len(self.slots), self.spacing)


def gold4(seed_b):
    return programs.gold(4, 0b1001, 0b1100, seed_a=1, seed_b=seed_b)


def gold5(seed_b):
    return programs.gold(5, 0b10010, 0b11110, seed_a=1, seed_b=seed_b)


def rounded(value, exponent):
    return round(Fraction(int(value), 1 << exponent))


def block_exponent(values):
    return next(e for e in range(32) if all(MANTISSA_MIN <= rounded(v, e) <= MANTISSA_MAX for v in values))


class SpacingTest(CaptureTest):
    """Single captures on one ring whose stride fits the largest record of the list."""

    async def setup_ring_for(self, specs, slots=None):
        stride = max(spec.stride() if isinstance(spec, SpacedSpec)
                     else stride_for(spec.fmt, spec.length, len(spec.slots)) for spec in specs)
        await self.env.ring.configure(self.ring_base, stride, slots or self.ring_slots)
        self.env.ring.run()

    async def run_specs(self, specs):
        await self.setup_ring_for(specs)
        runs = []
        for spec in specs:
            self.logger.info(f"capture N={spec.length} K={len(spec.slots)} P={spec.periods} format {spec.fmt} "
                             f"spacing {getattr(spec, 'spacing', CHIP)} floor {spec.floor:#x}")
            runs.append(await self.single(spec))
        await self.env.settle()
        self.env.scoreboard.check_received([run.sequence_start for run in runs])
        for run in runs:
            record = self.env.scoreboard.received[run.sequence_start]
            want = getattr(run.captures[0].config, "tap_spacing", CHIP)
            if record.header.spacing != want:
                raise TestFailure(f"record {run.sequence_start}: spacing bit {record.header.spacing}, expected {want}")
        return runs


class FormatMatrix(SpacingTest):
    """Every N of the matrix in one format at half-chip spacing, bit for bit against the model."""

    fmt = records.RAW

    def specs(self):
        raise NotImplementedError

    async def scenario(self):
        await self.run_specs(self.specs())
        if self.fmt != records.RAW and self.env.scoreboard.float_checks == 0:
            raise TestFailure("no float tap was decoded")
        self.logger.info(f"{self.env.scoreboard.float_checks} half-chip float taps within half an ulp")


@pyuvm.test(**watchdog(150_000))
class HalfChipRaw(FormatMatrix):
    """Raw half-chip records at N = 15, 16, 31, 127, 255 and 1024, K = 1 to 4, P = 1 to 256."""

    fmt = records.RAW

    def specs(self):
        rng = np.random.default_rng(41)
        fmt = self.fmt
        return [
            SpacedSpec(15, [programs.mseq(4)], periods=1, fmt=fmt),
            SpacedSpec(16, [gold4(3), gold4(9)], periods=16, fmt=fmt,
                       paths=[stimulus.random_paths(rng, 2, 8, 40), stimulus.random_paths(rng, 2, 8, 30)]),
            SpacedSpec(31, [programs.mseq(5, seed=s) for s in (1, 5, 9, 17)], periods=64, fmt=fmt, floor=0b1111,
                       noise_rms=10.0, paths=[stimulus.random_paths(rng, 2, 20, 25) for _ in range(4)]),
            SpacedSpec(127, [programs.mseq(7, seed=5), programs.gold7(2, 3), programs.mseq(7, seed=77)], periods=4,
                       fmt=fmt, floor=0b010, paths=[stimulus.random_paths(rng, 3, 60, 30) for _ in range(3)]),
            SpacedSpec(255, [programs.mseq(8, seed=200)], periods=2, fmt=fmt, floor=1, noise_start=100,
                       noise_log2=6, paths=[stimulus.random_paths(rng, 5, 100, 40)]),
            SpacedSpec(1024, [programs.mseq(10, seed=0x2F0)], periods=1, fmt=fmt,
                       paths=[stimulus.random_paths(rng, 3, 300, 40)]),
            SpacedSpec(15, [programs.mseq(4, seed=3), programs.mseq(4, seed=6)], periods=256, fmt=fmt, floor=0b11,
                       random_samples=True, seed=8),
        ]


@pyuvm.test(**watchdog(150_000))
class HalfChipTapFloat(FormatMatrix):
    """Per-tap float half-chip records, bit for bit and each tap within half an ulp of the model's integer tap."""

    fmt = records.TAP_FLOAT

    def specs(self):
        rng = np.random.default_rng(42)
        fmt = self.fmt
        wide = [(3.0, 90 + 20j), (40.0, 0.3 + 0.2j), (41.5, 2 - 1j), (100.0, 0.05j)]
        return [
            SpacedSpec(15, [programs.mseq(4, seed=s) for s in (1, 2, 4, 8)], periods=8, fmt=fmt, floor=0b1111,
                       paths=[[(1.0, 30 + 5j)], [(4.5, -20 + 9j)], [(7.0, 11j)], [(9.25, 15)]]),
            SpacedSpec(16, [gold4(5)], periods=256, fmt=fmt, random_samples=True, seed=9),
            SpacedSpec(31, [gold5(3), gold5(11)], periods=2, fmt=fmt, floor=0b01,
                       paths=[stimulus.random_paths(rng, 2, 20, 40) for _ in range(2)]),
            SpacedSpec(127, [programs.mseq(7, seed=90)], periods=32, fmt=fmt, floor=1, paths=[wide], noise_rms=0.3,
                       noise_start=20, noise_log2=6),
            SpacedSpec(255, [programs.mseq(8, seed=17), programs.mseq(8, seed=99)], periods=1, fmt=fmt, floor=0b10,
                       paths=[stimulus.random_paths(rng, 4, 100, 40) for _ in range(2)]),
            SpacedSpec(1024, [programs.mseq(10, seed=0x155)], periods=1, fmt=fmt,
                       paths=[stimulus.random_paths(rng, 3, 300, 40)]),
        ]


@pyuvm.test(**watchdog(150_000))
class HalfChipBlockFloat(FormatMatrix):
    """Block-float half-chip records, blocks of 16 half-chip taps, bit for bit and within half an ulp."""

    fmt = records.BLOCK_FLOAT

    def specs(self):
        rng = np.random.default_rng(43)
        fmt = self.fmt
        return [
            SpacedSpec(15, [programs.mseq(4, seed=7)], periods=128, fmt=fmt, floor=1, noise_rms=6.0),
            SpacedSpec(16, [gold4(3), gold4(6), gold4(12)], periods=4, fmt=fmt,
                       paths=[stimulus.random_paths(rng, 2, 8, 40) for _ in range(3)]),
            SpacedSpec(31, [programs.mseq(5, seed=21)], periods=16, fmt=fmt, random_samples=True, seed=10),
            SpacedSpec(127, [programs.mseq(7, seed=3), programs.gold7(1, 17)], periods=8, fmt=fmt, floor=0b11,
                       paths=[stimulus.random_paths(rng, 3, 60, 40) for _ in range(2)]),
            SpacedSpec(255, [programs.mseq(8, seed=s) for s in (1, 40, 80, 120)], periods=1, fmt=fmt, floor=0b0101,
                       paths=[stimulus.random_paths(rng, 2, 100, 30) for _ in range(4)]),
            SpacedSpec(1024, [programs.mseq(10, seed=0x3A1)], periods=2, fmt=fmt, floor=1,
                       paths=[stimulus.random_paths(rng, 3, 300, 40)]),
        ]


@pyuvm.test(**watchdog(150_000))
class PartialBlocks(SpacingTest):
    """Block float at odd N, whose last half-chip block holds 2N mod 16 taps: 14, 2, 6 and 10.

    The first code is weak near its end and the next one strong at its start, so a last block
    that took in a tap of the next code, or of a stale block, would get another exponent.
    """

    async def scenario(self):
        cases = [(15, 4), (17, 5), (19, 5), (21, 5), (31, 5), (127, 7)]
        specs = []
        for length, degree in cases:
            slots = [programs.mseq(degree, seed=3), programs.mseq(degree, seed=5)]
            specs.append(SpacedSpec(length, slots, periods=4, fmt=records.BLOCK_FLOAT,
                                    paths=[[(1.0, 3 + 1j)], [(0.0, 100 - 40j), (1.5, 60j)]], noise_rms=0.5))
        runs = await self.run_specs(specs)

        seen = set()
        for run, (length, _) in zip(runs, cases):
            record = self.env.scoreboard.received[run.sequence_start]
            header, codes = records.parse(record.data)
            capture = run.captures[0]
            taps = 2 * length
            partial = taps % 16
            seen.add(partial)
            for code, (payload, result) in enumerate(zip(codes, capture.codes)):
                tap_i, tap_q = result.payload_taps(HALF)
                last = taps - partial
                expect = block_exponent(tap_i[last:] + tap_q[last:])
                got = payload.exponent[last]
                if got != expect:
                    raise TestFailure(f"N = {length} code {code}: last block of {partial} taps has exponent {got}, "
                                      f"its own taps give {expect}")
                if not payload.padding_clean:
                    raise TestFailure(f"N = {length} code {code}: padding of the last block is not zero")
                self.logger.info(f"N = {length} code {code}: last block {partial} taps, exponent {got}")
        if seen != {2, 6, 10, 14}:
            raise TestFailure(f"partial block lengths {sorted(seen)} do not cover 2, 6, 10 and 14")


@pyuvm.test(**watchdog(150_000))
class SpacingsAgree(SpacingTest):
    """One stimulus captured in both spacings gives the same TOA, noise mean and peak, and the
    half-chip record's on-time taps are the chip record's taps."""

    async def scenario(self):
        rng = np.random.default_rng(44)
        bases = [
            dict(length=127, slots=[programs.mseq(7, seed=9), programs.gold7(1, 45)], periods=8, floor=0b01,
                 paths=[[(10.0, 40 + 10j), (13.25, -15 + 12j)], stimulus.random_paths(rng, 2, 60, 30)],
                 noise_rms=3.0, noise_start=40, noise_log2=6, seed=3),
            dict(length=31, slots=[programs.mseq(5, seed=4)], periods=16, floor=1, fmt=records.TAP_FLOAT,
                 paths=[[(2.0, 20 + 5j), (6.6, 30 - 8j)]], noise_rms=2.0, noise_start=12, noise_log2=4, seed=4),
            dict(length=255, slots=[programs.mseq(8, seed=33)], periods=2, fmt=records.BLOCK_FLOAT, floor=1,
                 paths=[stimulus.random_paths(rng, 4, 100, 40)], noise_rms=2.0, noise_start=150, noise_log2=6, seed=5),
        ]
        specs = []
        for base in bases:
            specs += [SpacedSpec(**base, spacing=CHIP), SpacedSpec(**base, spacing=HALF)]
        runs = await self.run_specs(specs)

        scoreboard = self.env.scoreboard
        for index in range(0, len(runs), 2):
            chip = scoreboard.received[runs[index].sequence_start]
            half = scoreboard.received[runs[index + 1].sequence_start]
            chip_header, chip_codes = records.parse(chip.data)
            half_header, half_codes = records.parse(half.data)
            label = f"N = {chip_header.length}, format {chip_header.fmt}"
            for code, (a, b) in enumerate(zip(chip_header.code_words, half_header.code_words)):
                chip_toa = a.toa - chip_header.timestamp
                half_toa = b.toa - half_header.timestamp
                if a.toa == 0 or b.toa == 0:
                    raise TestFailure(f"{label} code {code}: TOA not computed for a single capture")
                if (chip_toa, a.noise_mean, a.peak) != (half_toa, b.noise_mean, b.peak):
                    raise TestFailure(f"{label} code {code}: chip spacing gives TOA {chip_toa}, noise "
                                      f"{a.noise_mean:#x}, peak {a.peak:#x}; half-chip gives {half_toa}, "
                                      f"{b.noise_mean:#x}, {b.peak:#x}")
                self.logger.info(f"{label} code {code}: TOA {chip_toa / 64:.3f} chips after the capture start, "
                                 f"noise mean {records.float32_value(a.noise_mean):.4g}, "
                                 f"peak {records.float32_value(a.peak):.4g} in both spacings")
            for code, (a, b) in enumerate(zip(chip_codes, half_codes)):
                if chip_header.fmt == records.BLOCK_FLOAT:
                    # Blocks differ between spacings, so compare the decoded on-time taps to the raw taps
                    continue
                ontime = (records.split_half_chip(b.mantissa_i)[0], records.split_half_chip(b.mantissa_q)[0],
                          records.split_half_chip(b.exponent)[0])
                if ontime != (a.mantissa_i, a.mantissa_q, a.exponent):
                    raise TestFailure(f"{label} code {code}: on-time taps of the half-chip record differ from the "
                                      f"chip record's taps")
            if chip_header.fmt == records.BLOCK_FLOAT:
                raw = runs[index].captures[0].codes
                for code, (payload, result) in enumerate(zip(half_codes, raw)):
                    values_i, values_q = payload.decoded()
                    for tap, (value_i, value_q) in enumerate(zip(values_i[0::2], values_q[0::2])):
                        ulp = 1 << payload.exponent[2 * tap]
                        if 2 * abs(value_i - result.tap_i[tap]) > ulp or 2 * abs(value_q - result.tap_q[tap]) > ulp:
                            raise TestFailure(f"{label} code {code} tap {tap}: on-time tap decodes to "
                                              f"({value_i}, {value_q}), chip record tap ({result.tap_i[tap]}, "
                                              f"{result.tap_q[tap]})")


@pyuvm.test(**watchdog(80_000))
class SpacingChangeMidRun(CaptureTest):
    """TAP_SPACING committed mid-capture in a continuous run: the next capture takes it, with no gap."""

    async def scenario(self):
        env = self.env
        rng = np.random.default_rng(45)
        length, periods = 63, 4
        spec = SpacedSpec(length, [programs.mseq(6, seed=11)], periods=periods, spacing=CHIP, floor=1,
                          paths=[stimulus.random_paths(rng, 3, 30, 40)])
        chip = config_from(spec.registers())
        half = with_changes(chip, tap_spacing=HALF)
        change_at = [2, 5]

        def configs(index):
            return half if change_at[0] < index <= change_at[1] else chip

        await env.ring.configure(self.ring_base, stride_for(records.RAW, length, 1, HALF), self.ring_slots)
        env.ring.run()
        await env.program(spec.registers())
        run = await env.start_run(spec.stream_factory(20), kind=reg.RUN_CONTINUOUS, captures=20, configs=configs)
        span = periods * length

        for index, value in zip(change_at, (HALF, CHIP)):
            start = run.start_cycle + index * span // 2
            await env.ticker.until(start + 30)
            await env.regs.write("TAP_SPACING", value)
            await env.regs.commit()
            if env.ticker.cycle >= run.start_cycle + ((index + 1) * span - 1) // 2 - 8:
                raise TestFailure(f"the commit was too slow to land inside capture {index}")
        top_coverage.sample_config_change("TAP_SPACING")

        await env.wait_records(range(run.sequence_start, run.sequence_start + 8), 20_000)
        await env.regs.control(reg.STOP)
        await env.regs.wait_state(reg.STATE_IDLE, limit=20_000)
        started = await env.regs.read("CAPTURES_STARTED")
        for sequence in range(started, run.sequence_start + run.count):
            env.scoreboard.expected.pop(sequence, None)
        env.sequence = started
        await env.settle()
        spacings = [env.scoreboard.received[run.sequence_start + index].header.spacing for index in range(8)]
        if spacings != [CHIP, CHIP, CHIP, HALF, HALF, HALF, CHIP, CHIP]:
            raise TestFailure(f"spacing bits {spacings} of records 0 to 7")
        dropped = await env.regs.read("CAPTURES_DROPPED")
        if dropped:
            raise TestFailure(f"{dropped} captures dropped across the spacing changes")


@pyuvm.test(**watchdog(200_000))
class HalfChip1023(SpacingTest):
    """The 1023-chip case at half-chip spacing: raw with two codes, then block float."""

    async def scenario(self):
        rng = np.random.default_rng(46)
        specs = [
            SpacedSpec(1023, [programs.mseq(10, seed=0x155), programs.mseq(10, seed=0x0F1)], periods=2, floor=0b01,
                       paths=[stimulus.random_paths(rng, 4, 300, 40), stimulus.random_paths(rng, 2, 300, 30)],
                       noise_start=500, noise_log2=9),
            SpacedSpec(1023, [programs.mseq(10, seed=0x2A7)], periods=2, fmt=records.BLOCK_FLOAT, floor=1,
                       paths=[stimulus.random_paths(rng, 3, 300, 40)]),
        ]
        await self.run_specs(specs)


class HalfChipDrift(TrackingTest):
    """Use case 1 at half-chip spacing: the half-chip CIR against the ideal one, and its peak
    against a zero-offset capture."""

    clock_ppm = 40.0
    carrier_hz = 250e3

    async def scenario(self):
        env = self.env
        drift = Drift(self.clock_ppm, self.carrier_hz)
        length = drift.length
        await env.ring.configure(self.ring_base, stride_for(records.RAW, length, 1, HALF), self.ring_slots)
        env.ring.run()
        await env.program(tracking_registers(length, [drift.slot], drift.periods, floor=0b1,
                                             extra={reg.offset("TAP_SPACING"): HALF}))
        words, _ = drift.words()
        origin = self.play(words)
        start = await self.start()
        [record] = await self.wait_records(1, drift.beats + 40_000)
        header, taps = record_taps(record)
        self.check_header(header, drift.periods)
        if header.spacing != HALF or len(taps[0]) != 2 * length:
            raise TestFailure(f"record {header.sequence}: spacing {header.spacing} with {len(taps[0])} taps")
        cir = taps[0]

        # The model on the same words from START, and at zero offset for the peak
        run = drift.run_model(words[start - origin:])
        model_cir = half_chip_taps(run.captures[0].bins, drift.code)
        still, _ = drift.words(clock_ppm=0.0, carrier_hz=0.0, noise_rms=0.0)
        reference = half_chip_taps(drift.run_model(still).captures[0].bins, drift.code)
        reference_peak = float(np.max(np.abs(reference)))

        error = 10 * np.log10(fit_cir(cir, drift.paths, spacing=0.5)[2])
        loss = 20 * np.log10(reference_peak / float(np.max(np.abs(cir))))
        model_error = 10 * np.log10(fit_cir(model_cir, drift.paths, spacing=0.5)[2])
        model_loss = 20 * np.log10(reference_peak / float(np.max(np.abs(model_cir))))
        self.logger.info(f"N = {length}, P = {drift.periods}, {self.clock_ppm:+} ppm, {self.carrier_hz:+} Hz, "
                         f"half-chip spacing: error {error:.1f} dB against the peak tap, peak loss {loss:.3f} dB, "
                         f"{header.slips} slips; model {model_error:.1f} dB, {model_loss:.3f} dB, "
                         f"{len(run.captures[0].slips)} slips")
        top_coverage.sample_spacing(header.spacing, header.fmt, 1)
        top_coverage.sample_drift(self.clock_ppm, self.carrier_hz)

        problems = []
        if error > ERROR_LIMIT_DB:
            problems.append(f"error energy {error:.1f} dB against the peak tap, limit {ERROR_LIMIT_DB} dB")
        if loss > PEAK_LOSS_LIMIT_DB:
            problems.append(f"peak loss {loss:.3f} dB, limit {PEAK_LOSS_LIMIT_DB} dB")
        if problems:
            raise TestFailure("; ".join(problems))
        await env.settle()


@pyuvm.test(**watchdog(400_000))
class HalfChipDriftPlus(HalfChipDrift):
    """Six-path channel, +40 ppm clock and +250 kHz carrier, no noise, half-chip spacing."""


@pyuvm.test(**watchdog(400_000))
class HalfChipDriftMinus(HalfChipDrift):
    """Six-path channel, -40 ppm clock and -250 kHz carrier, no noise, half-chip spacing."""

    clock_ppm = -40.0
    carrier_hz = -250e3
