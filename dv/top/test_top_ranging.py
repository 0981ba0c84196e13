"""Ranging on two-path channels at the top level (use case 3)."""

from dataclasses import dataclass

import numpy as np
import pyuvm

import programs
import records
from env import TestFailure, watchdog
from test_top_capture import CaptureSpec, CaptureTest

CHANNELS = 20
LENGTH = 255
FIRST_CHIP = 40
FIRST_AMPLITUDE = 10.0
LATER_GAIN = 2.0
SNR_DB = 20.0
HIT_CHIPS = 1 / 16
FRACTION = 64
NOISE_START = 128
NOISE_LOG2 = 6


@dataclass
class RangingChannel:
    first: float
    later: float
    spec: CaptureSpec


def ranging_channels(count=CHANNELS, seed=303):
    """Two paths as the first-path study draws them, scaled to converter LSBs.

    The per-tap noise power of the correlated output is 2 N P sigma^2 (chip samples x4), and the
    first path's tap power is (4 a N P)^2 on a chip instant, so sigma^2 = a^2 N P / (2 SNR).
    """
    rng = np.random.default_rng(seed)
    periods = 1
    noise_rms = FIRST_AMPLITUDE * np.sqrt(LENGTH * periods / (2 * 10 ** (SNR_DB / 10)))
    out = []
    for index in range(count):
        first = FIRST_CHIP + rng.uniform(0, 1)
        later = first + rng.uniform(1, 8)
        paths = [(first, FIRST_AMPLITUDE * np.exp(2j * np.pi * rng.uniform())),
                 (later, LATER_GAIN * FIRST_AMPLITUDE * np.exp(2j * np.pi * rng.uniform()))]
        spec = CaptureSpec(LENGTH, [programs.mseq(8, seed=1 + index)], periods=periods, fmt=records.RAW,
                           noise_start=NOISE_START, noise_log2=NOISE_LOG2, paths=[paths],
                           noise_rms=float(noise_rms), seed=1000 + index)
        out.append(RangingChannel(first, later, spec))
    return out


def toa_error(toa, timestamp, first):
    """TOA minus truth in chips, folded into one code period."""
    delay = ((toa - timestamp) % (1 << 64)) % (FRACTION * LENGTH)
    error = delay / FRACTION - first
    return (error + LENGTH / 2) % LENGTH - LENGTH / 2


@pyuvm.test(**watchdog(200_000))
class RangingTwoPaths(CaptureTest):
    """Twenty two-path channels, N = 255, K = 1, first path 20 dB over the floor, the later one
    6 dB stronger. Each TOA must equal the model's estimator on the same taps (the scoreboard
    checks that), and the share within 1/16 chip of truth is printed. The requirement's
    200-channel figure is measured on the first-path unit bench and in the study, because
    200 captures at the top level take too long for the regression."""

    async def scenario(self):
        channels = ranging_channels()
        runs = await self.run_specs([channel.spec for channel in channels])
        scoreboard = self.env.scoreboard

        misses, errors, snrs = [], [], []
        for index, (channel, run) in enumerate(zip(channels, runs)):
            header = scoreboard.received[run.sequence_start].header
            toa = header.code_words[0].toa
            if header.flags & records.FLAG_NO_TOA or toa == 0:
                raise TestFailure(f"channel {index}: no TOA computed for N = {LENGTH}")
            floor = scoreboard.expected[run.sequence_start].codes[0].noise_mean
            snrs.append(10 * np.log10((4 * FIRST_AMPLITUDE * LENGTH * channel.spec.periods) ** 2 / floor))
            error = toa_error(toa, header.timestamp, channel.first)
            errors.append(error)
            if abs(error) > HIT_CHIPS:
                misses.append(f"channel {index}: first path {channel.first:.4f}, later {channel.later:.4f}, "
                              f"error {error:+.4f} chip")
        hits = len(channels) - len(misses)
        self.logger.info(f"ranging: {hits} of {len(channels)} TOAs within 1/16 chip of truth "
                         f"({100.0 * hits / len(channels):.1f}%), rms error {np.sqrt(np.mean(np.square(errors))):.4f} chip, "
                         f"first path {np.mean(snrs):.1f} dB over the measured noise mean on average")
        for line in misses:
            self.logger.info(f"ranging miss, {line}")
