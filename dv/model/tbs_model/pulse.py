"""Transmit pulse of the model: a raised cosine at one chip period, truncated to +/-8 chips."""

import numpy as np

ROLL_OFF = 0.25
SPAN_CHIPS = 8


def raised_cosine(t, roll_off=ROLL_OFF):
    """Pulse value at t chips (array), zero beyond the truncation."""
    t = np.asarray(t, dtype=float)
    den = 1.0 - (2.0 * roll_off * t) ** 2
    singular = np.abs(den) < 1e-12
    value = np.sinc(t) * np.cos(np.pi * roll_off * t) / np.where(singular, 1.0, den)
    value = np.where(singular, np.pi / 4.0 * np.sinc(1.0 / (2.0 * roll_off)), value)
    return np.where(np.abs(t) <= SPAN_CHIPS, value, 0.0)


def raised_cosine_slope(t, roll_off=ROLL_OFF, step=1e-6):
    """Derivative of the pulse in 1/chip, by a central difference."""
    t = np.asarray(t, dtype=float)
    return (raised_cosine(t + step, roll_off) - raised_cosine(t - step, roll_off)) / (2 * step)
