"""Scrambled captures judged by their statistics in shared-reference mode: processing gain, ranging
on the use-case-3 channels, and the match flag with the right and a wrong key."""

import cocotb
import numpy as np
import pyuvm
from tbs_model import KIND_SCRAMBLED, Channel, Path, ScrambleSet, keystream_chips

import records
import registers as reg
from acquisition_trials import amplitude_for
from env import TestFailure, watchdog
from pattern_run import PatternSpec, header_problems, random_key, start_pattern_run
from scrambled_channel import chip_stream, slot_words, stream_factory
from test_top_scrambled import PatternTest

GAIN_TOLERANCE_DB = 0.5
HIT_CHIPS = 1 / 16
RANGING_TARGET = 0.95
MATCH_TARGET = 0.98
MATCH_SNR_DB = -5.0
MATCH_NOISE_RMS = 20.0
# Match at 20 times the noise mean, see MatchStatistics
MATCH_FACTOR = 20
ANCHOR = 2
PERIODIC = 2


def plusarg(name, default):
    return int(cocotb.plusargs.get(name, default))


def every_capture_scrambled(length, burst, window_start=0, seed=0, **fields):
    rng = np.random.default_rng(seed)
    key = random_key(rng)
    counter = int(rng.integers(0, 1 << 62)) << 64 | int(rng.integers(0, 1 << 62))
    scramble = ScrambleSet(enable=True, periodic=0, burst=burst, window_start=window_start, anchor=ANCHOR,
                           key=key, counter=counter, **fields)
    return PatternSpec(length, PERIODIC, scramble, noise_rms=0.0, seed=seed)


def scrambled_plan(spec, count):
    """Captures from run period 0 until `count` scrambled ones: the periodic one before the anchor, then slots."""
    span = spec.scramble.span(spec.length)
    plan = spec.plan(ANCHOR + (count + 1) * span)
    scrambled = [index for index, planned in enumerate(plan) if planned.kind == KIND_SCRAMBLED]
    return plan[:scrambled[count - 1] + 1]


class StatisticsTest(PatternTest):
    """Runs of a pattern with A = 0 whose bursts each go through their own channel."""

    async def slotted_run(self, spec, plan, channels, noise_rms, seed, limit=None):
        """One counted run: channels(planned) gives (Channel, key) for a slot's burst, or None for silence.

        Returns the run and the converter words.
        """
        env = self.env
        length = spec.length
        chips = spec.scramble.burst * length
        segments = []
        for planned in plan:
            if planned.kind != KIND_SCRAMBLED:
                continue
            chosen = channels(planned)
            if chosen is None:
                continue
            channel, key = chosen
            burst = keystream_chips(key, spec.scramble.counter, planned.position, chips)
            segments.append((planned.start_period * length, burst, channel))
        total = plan[-1].start_period + plan[-1].periods + 2
        beats = total * length // 2 + 64
        words = slot_words(beats, segments, noise_rms, seed)
        await self.program(spec.registers())
        run = await start_pattern_run(env, stream_factory(words), plan)
        cycles = limit or total * length // 2 + 8000
        await env.wait_records(range(run.sequence_start, run.sequence_start + run.count), cycles)
        await env.regs.wait_state(reg.STATE_IDLE, limit=cycles)
        self.problems += header_problems(run, env.scoreboard.received)
        return run, words

    def scrambled_records(self, run):
        """(planned, header, R taps as complex) of every scrambled record of a run."""
        out = []
        for index, planned in enumerate(run.plan):
            if planned.kind != KIND_SCRAMBLED:
                continue
            record = self.env.scoreboard.received[run.sequence_start + index]
            header, codes = records.parse(record.data)
            taps = np.array(codes[0].mantissa_i) + 1j * np.array(codes[0].mantissa_q)
            out.append((planned, header, taps))
        return out


# Processing gain
GAIN_CASES = [
    # (N, P_S, signal captures, noise-only captures)
    (15, 4, 32, 32),
    (31, 8, 32, 32),
    (127, 8, 12, 12),
    (255, 16, 10, 10),
]
GAIN_DELAY = 10
GAIN_NOISE_RMS = 8.0
GAIN_SNR_DB = 3.0


@pyuvm.test(**watchdog(400_000))
class ProcessingGain(StatisticsTest):
    """White noise, one path on a chip instant at tap 10, A = 0 and every other slot silent.

    The peak is the coherent mean of tap 10 over the slots with a burst, less the noise share
    that the mean keeps, and the noise floor is the mean tap power of the silent slots, whose
    taps hold noise only. The input SNR per chip is taken from the model's chip stream on the
    same words. Their ratio must be within 0.5 dB of 10 log10(P_S x N).
    """

    async def scenario(self):
        amplitude = amplitude_for(GAIN_SNR_DB, GAIN_NOISE_RMS)
        failures = []
        for case, (length, burst, signal_count, noise_count) in enumerate(GAIN_CASES):
            spec = every_capture_scrambled(length, burst, seed=400 + case)
            await self.setup_ring(spec.record_limit())
            plan = scrambled_plan(spec, signal_count + noise_count)
            path = Path(float(GAIN_DELAY), amplitude * np.exp(1j * (0.7 + case)))
            scramble = spec.scramble

            def channels(planned):
                return (Channel(paths=[path]), scramble.key) if planned.slot % 2 == 0 else None

            run, words = await self.slotted_run(spec, plan, channels, GAIN_NOISE_RMS, seed=410 + case)
            await self.env.settle()
            self.env.scoreboard.check_received(range(run.sequence_start, run.sequence_start + run.count))

            # Input SNR per chip on the model's chain
            ontime, _ = chip_stream(words)
            projections, noise_power = [], []
            for planned in plan:
                if planned.kind != KIND_SCRAMBLED:
                    continue
                first = planned.start_period * length
                chips = ontime[first:first + (burst + scramble.guard(length)) * length]
                if planned.slot % 2 == 0:
                    code = keystream_chips(scramble.key, scramble.counter, planned.position, burst * length)
                    projections.append(chips[GAIN_DELAY:GAIN_DELAY + code.size] * code)
                else:
                    noise_power.append(np.abs(chips) ** 2)
            chip_signal = np.mean(np.concatenate(projections))
            chip_noise = float(np.mean(np.concatenate(noise_power)))
            snr_in = abs(chip_signal) ** 2 / chip_noise

            # Output SNR on the records
            peaks, floors = [], []
            for planned, _, taps in self.scrambled_records(run):
                if planned.slot % 2 == 0:
                    peaks.append(taps[GAIN_DELAY])
                else:
                    floors.append(np.abs(taps) ** 2)
            floor = float(np.mean(np.concatenate(floors)))
            peak = abs(np.mean(peaks)) ** 2 - floor / len(peaks)
            gain = 10 * np.log10(peak / floor / snr_in)
            ideal = 10 * np.log10(burst * length)
            self.logger.info(f"N = {length}, P_S = {burst}: input SNR {10 * np.log10(snr_in):.2f} dB per chip, "
                             f"processing gain {gain:.2f} dB against {ideal:.2f} dB, {len(peaks)} bursts and "
                             f"{len(floors)} noise-only captures")
            if abs(gain - ideal) > GAIN_TOLERANCE_DB:
                failures.append(f"N = {length}, P_S = {burst}: processing gain {gain:.2f} dB, expected "
                                f"{ideal:.2f} +/- {GAIN_TOLERANCE_DB} dB")
        self.problems += failures
        self.finish()


# Ranging on the use-case-3 channels
RANGING_LENGTH = 255
RANGING_BURST = 16
FIRST_CHIP = 8
FIRST_AMPLITUDE = 5.0
LATER_GAIN = 2.0
RANGING_SNR_DB = 20.0


def ranging_channels(count, seed=313):
    """Two paths per capture as in the ranging test of periodic captures, inside the window.

    The first path's tap power is (4 a P_S N)^2 and the noise per tap 16 x 2 sigma^2 x P_S N, so
    sigma^2 = a^2 P_S N / (2 SNR).
    """
    rng = np.random.default_rng(seed)
    chips = RANGING_BURST * RANGING_LENGTH
    noise_rms = FIRST_AMPLITUDE * np.sqrt(chips / (2 * 10 ** (RANGING_SNR_DB / 10)))
    out = []
    for _ in range(count):
        first = FIRST_CHIP + rng.uniform(0, 1)
        later = first + rng.uniform(1, 8)
        out.append((first, later, Channel(paths=[
            Path(first, FIRST_AMPLITUDE * np.exp(2j * np.pi * rng.uniform())),
            Path(later, LATER_GAIN * FIRST_AMPLITUDE * np.exp(2j * np.pi * rng.uniform()))])))
    return out, float(noise_rms)


class RangingTest(StatisticsTest):
    """Use case 3 on scrambled captures: N = 255, P_S = 16 (4,080 chips), D0 = 0, A = 0, one two-path
    channel per burst, the later path 6 dB stronger and the first 20 dB over the post-integration
    noise floor. Every TOA must equal the model's (the scoreboard compares the records byte for
    byte), and the share within 1/16 chip of truth is printed with a list of the misses."""

    channels = 20
    enforce_target = False

    async def scenario(self):
        count = plusarg("channels", self.channels)
        spec = every_capture_scrambled(RANGING_LENGTH, RANGING_BURST, seed=313)
        scramble = spec.scramble
        await self.setup_ring(spec.record_limit())
        plan = scrambled_plan(spec, count)
        channels, noise_rms = ranging_channels(count)
        by_slot = {planned.slot: channel for planned, channel in
                   zip([p for p in plan if p.kind == KIND_SCRAMBLED], channels)}
        run, _ = await self.slotted_run(spec, plan, lambda planned: (by_slot[planned.slot][2], scramble.key),
                                        noise_rms, seed=314)
        await self.env.settle()
        self.env.scoreboard.check_received(range(run.sequence_start, run.sequence_start + run.count))

        misses, errors = [], []
        for (planned, header, _), (first, later, _) in zip(self.scrambled_records(run), channels):
            toa = header.code_words[0].toa
            if header.flags & records.FLAG_NO_TOA:
                self.problems.append(f"record {header.sequence}: no TOA")
                continue
            delay = ((toa - header.timestamp) % (1 << 64)) / 64
            error = delay - first
            errors.append(error)
            if abs(error) > HIT_CHIPS:
                misses.append(f"slot {planned.slot}: first path {first:.4f}, later {later:.4f}, TOA at "
                              f"{delay:.4f}, error {error:+.4f} chip")
        hits = len(errors) - len(misses)
        share = hits / max(1, len(errors))
        self.logger.info(f"scrambled ranging: {hits} of {len(errors)} TOAs within 1/16 chip of truth "
                         f"({100 * share:.1f}%, the requirement asks {100 * RANGING_TARGET:.0f}%), rms error "
                         f"{np.sqrt(np.mean(np.square(errors))):.4f} chip, noise {noise_rms:.1f} LSB per rail")
        for line in misses:
            self.logger.info(f"ranging miss, {line}")
        if len(errors) != count:
            self.problems.append(f"{len(errors)} TOAs for {count} channels")
        if self.enforce_target and share < RANGING_TARGET:
            self.problems.append(f"{100 * share:.1f}% of TOAs within 1/16 chip, the target is "
                                 f"{100 * RANGING_TARGET:.0f}%")
        self.finish()


@pyuvm.test(**watchdog(400_000))
class ScrambledRanging(RangingTest):
    """Twenty channels, the share printed."""


@pyuvm.test(**watchdog(3_000_000))
class ScrambledRangingFull(RangingTest):
    """The requirement's 200 channels, held to 95% within 1/16 chip."""

    channels = 200
    enforce_target = True


# Match statistics
MATCH_LENGTH = 255
MATCH_BURST = 16


def false_match_rate(factor, noise_start=32, noise_log2=5, trials=200_000, seed=7):
    """Share of noise-only windows whose peak reaches factor x the noise mean, by Monte Carlo on
    64 complex Gaussian taps, and its union bound 64 (1 + factor / L)^-L for L noise taps."""
    rng = np.random.default_rng(seed)
    taps = 1 << noise_log2
    power = rng.exponential(size=(trials, 64))
    mean = power[:, noise_start:noise_start + taps].mean(axis=1)
    rate = float(np.mean(power.max(axis=1) >= factor * mean))
    return rate, 64 * (1 + factor / taps) ** -taps


class MatchStatistics(StatisticsTest):
    """A = 0, N = 255, P_S = 16 (4,080 chips), bursts alternately under the receiver's key and a
    wrong one, one path at a random fractional delay and phase per burst, -5 dB SNR per chip.

    SCR_MATCH is 20 x 256. A wrong-key window holds noise and the burst's cross-correlation, so its
    taps are complex Gaussian and the rule compares the largest of 64 exponential powers with
    the mean of 32 of them. The union bound 64 (1 + 20/32)^-32 gives 1.2e-5 false matches per
    capture, so 200 captures show none with 99.8% certainty. The right key puts the path about
    31 dB over the mean (4,080 chips at -5 dB, less up to 4 dB between chips and 1.3 dB of burst
    sidelobes in the mean), so the factor of 13 dB leaves some 14 dB for noise.
    """

    captures = 20

    async def scenario(self):
        count = plusarg("captures", self.captures)
        rate, bound = false_match_rate(MATCH_FACTOR)
        self.logger.info(f"SCR_MATCH {MATCH_FACTOR * 256}: false match of a noise-only window {rate:.2e} by "
                         f"Monte Carlo, union bound {bound:.2e}")
        if bound * count > 0.05:
            raise TestFailure(f"the factor {MATCH_FACTOR} allows {bound * count:.3f} false matches in {count} captures")
        spec = every_capture_scrambled(MATCH_LENGTH, MATCH_BURST, seed=500, match=MATCH_FACTOR * 256)
        scramble = spec.scramble
        wrong = random_key(np.random.default_rng(501))
        await self.setup_ring(spec.record_limit())
        plan = scrambled_plan(spec, 2 * count)
        rng = np.random.default_rng(502)
        amplitude = amplitude_for(MATCH_SNR_DB, MATCH_NOISE_RMS)
        channels = {}
        for planned in plan:
            if planned.kind == KIND_SCRAMBLED:
                path = Path(rng.uniform(6.0, 12.0), amplitude * np.exp(2j * np.pi * rng.uniform()))
                channels[planned.slot] = (Channel(paths=[path]), scramble.key if planned.slot % 2 == 0 else wrong)
        run, _ = await self.slotted_run(spec, plan, lambda planned: channels[planned.slot], MATCH_NOISE_RMS,
                                        seed=503)
        await self.env.settle()
        self.env.scoreboard.check_received(range(run.sequence_start, run.sequence_start + run.count))

        right, wrong_flags, ratios = [], [], []
        for planned, header, _ in self.scrambled_records(run):
            mean = records.float32_value(header.code_words[0].noise_mean)
            peak = records.float32_value(header.code_words[0].peak)
            if planned.slot % 2 == 0:
                right.append(header.match)
                ratios.append(10 * np.log10(peak / max(mean, 1.0)))
            else:
                wrong_flags.append(header.match)
        share = sum(right) / max(1, len(right))
        self.logger.info(f"right key: {sum(right)} of {len(right)} matched ({100 * share:.1f}%), peak over "
                         f"mean {min(ratios):.1f} to {max(ratios):.1f} dB against {10 * np.log10(MATCH_FACTOR):.1f} "
                         f"dB; wrong key: {sum(wrong_flags)} of {len(wrong_flags)} matched")
        if len(right) != count or len(wrong_flags) != count:
            self.problems.append(f"{len(right)} right-key and {len(wrong_flags)} wrong-key records, {count} each "
                                 f"expected")
        if any(wrong_flags):
            self.problems.append(f"{sum(wrong_flags)} wrong-key captures carry the match flag")
        if share < MATCH_TARGET:
            self.problems.append(f"{100 * share:.1f}% of right-key captures matched, the target is "
                                 f"{100 * MATCH_TARGET:.0f}%")
        self.finish()


@pyuvm.test(**watchdog(400_000))
class MatchSubset(MatchStatistics):
    """Twenty captures of each key."""


@pyuvm.test(**watchdog(3_000_000))
class MatchFull(MatchStatistics):
    """The requirement's 200 captures of each key."""

    captures = 200
