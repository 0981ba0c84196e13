"""Compression formats and per-code statistics."""

FORMAT_RAW = 0
FORMAT_TAP_FLOAT = 1
FORMAT_BLOCK_FLOAT = 2

MANTISSA_MIN = -4096
MANTISSA_MAX = 4095
EXPONENT_MAX = 31
BLOCK_TAPS = 16


def rne(value, exponent):
    """round(value / 2^exponent) to nearest, ties to even, on Python integers."""
    value = int(value)
    if exponent == 0:
        return value
    quotient = value >> exponent
    remainder = value - (quotient << exponent)
    half = 1 << (exponent - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def exponent_for(values):
    """Smallest e in 0..31 at which every value, rounded once, fits a 13-bit mantissa."""
    for exponent in range(EXPONENT_MAX + 1):
        if all(MANTISSA_MIN <= rne(v, exponent) <= MANTISSA_MAX for v in values):
            return exponent
    raise ValueError("value too large for the float format")


def tap_float(tap_i, tap_q):
    """Per-tap float: (e, mI, mQ) for each tap."""
    out = []
    for i, q in zip(tap_i, tap_q):
        exponent = exponent_for((i, q))
        out.append((exponent, rne(i, exponent), rne(q, exponent)))
    return out


def block_float(tap_i, tap_q):
    """Block float: a list of (e, [(mI, mQ), ...]) per block of up to 16 taps."""
    blocks = []
    for start in range(0, len(tap_i), BLOCK_TAPS):
        block_i = [int(v) for v in tap_i[start:start + BLOCK_TAPS]]
        block_q = [int(v) for v in tap_q[start:start + BLOCK_TAPS]]
        exponent = exponent_for(block_i + block_q)
        blocks.append((exponent, [(rne(i, exponent), rne(q, exponent)) for i, q in zip(block_i, block_q)]))
    return blocks


def float32_truncated(value):
    """IEEE 754 single-precision bits of a non-negative integer, rounded toward zero."""
    value = int(value)
    if value < 0:
        raise ValueError("statistics are never negative")
    if value == 0:
        return 0
    lead = value.bit_length() - 1
    if lead >= 23:
        mantissa = (value >> (lead - 23)) & 0x7FFFFF
    else:
        mantissa = (value << (23 - lead)) & 0x7FFFFF
    return ((127 + lead) << 23) | mantissa


def statistics(tap_i, tap_q, noise_start, noise_log2):
    """(noise mean, peak) of the on-time tap power I^2 + Q^2, as integers.

    The noise window runs from noise_start for 2^noise_log2 taps and stops at tap N-1,
    and the sum is always shifted by noise_log2.
    """
    power = [int(i) ** 2 + int(q) ** 2 for i, q in zip(tap_i, tap_q)]
    window = power[noise_start:min(noise_start + (1 << noise_log2), len(power))]
    return sum(window) >> noise_log2, max(power)
