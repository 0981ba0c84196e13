"""Payload and statistics of one code, written from the specification (Compression)."""

RAW, TAP_FLOAT, BLOCK_FLOAT = 0, 1, 2
CHIP_SPACING, HALF_SPACING = 0, 1
MANT_MIN, MANT_MAX = -4096, 4095


def rne(value, exponent):
    """value / 2^exponent rounded to the nearest integer, ties to even."""
    if exponent == 0:
        return value
    quotient, remainder = divmod(value, 1 << exponent)
    twice = 2 * remainder
    half = 1 << exponent
    if twice > half or (twice == half and quotient & 1):
        quotient += 1
    return quotient


def exponent_of(values):
    # Tried in order from 0, as the rule is worded, rather than derived from a leading-sign count
    for exponent in range(32):
        if all(MANT_MIN <= rne(v, exponent) <= MANT_MAX for v in values):
            return exponent
    raise ValueError("no exponent fits")


def float_word(i_value, q_value):
    exponent = exponent_of([i_value, q_value])
    mant_i, mant_q = rne(i_value, exponent), rne(q_value, exponent)
    return (mant_i & 0x1FFF) | ((mant_q & 0x1FFF) << 13) | (exponent << 26)


def decode_float_word(word):
    def mant(bits):
        return bits - 0x2000 if bits & 0x1000 else bits
    exponent = (word >> 26) & 0x1F
    return mant(word & 0x1FFF) << exponent, mant((word >> 13) & 0x1FFF) << exponent, exponent


def record_taps(ontime, midchip, spacing):
    """A code's taps in tap order: R[t] in chip spacing, R[t] then M[t] in half-chip spacing."""
    if spacing == CHIP_SPACING:
        return list(ontime)
    assert len(midchip) == len(ontime)
    taps = []
    for on_tap, mid_tap in zip(ontime, midchip):
        taps += [on_tap, mid_tap]
    return taps


def taps_per_code(length, spacing):
    return 2 * length if spacing == HALF_SPACING else length


def beats_per_code(fmt, length):
    if fmt == RAW:
        return 9 * ((length + 15) // 16)
    if fmt == TAP_FLOAT:
        return (length + 3) // 4
    return 4 * ((length + 15) // 16)


def split_beats(bits, count):
    return [(bits >> (128 * beat)) & ((1 << 128) - 1) for beat in range(count)]


def code_payload(fmt, taps):
    """Beats of one code; taps is a list of (I, Q) integers in tap order."""
    length = len(taps)
    beats = []
    if fmt == RAW:
        for group in range(0, length, 16):
            bits = 0
            for position, (i_value, q_value) in enumerate(taps[group:group + 16]):
                bits |= (i_value & ((1 << 36) - 1)) << (72 * position)
                bits |= (q_value & ((1 << 36) - 1)) << (72 * position + 36)
            beats += split_beats(bits, 9)
    elif fmt == TAP_FLOAT:
        for start in range(0, length, 4):
            bits = 0
            for position, (i_value, q_value) in enumerate(taps[start:start + 4]):
                bits |= float_word(i_value, q_value) << (32 * position)
            beats.append(bits)
    else:
        for group in range(0, length, 16):
            block = taps[group:group + 16]
            exponent = exponent_of([v for tap in block for v in tap])
            bits = exponent << 416
            for position, (i_value, q_value) in enumerate(block):
                bits |= (rne(i_value, exponent) & 0x1FFF) << (26 * position)
                bits |= (rne(q_value, exponent) & 0x1FFF) << (26 * position + 13)
            beats += split_beats(bits, 4)
    assert len(beats) == beats_per_code(fmt, length)
    return beats


def float32_toward_zero(value):
    """IEEE single-precision bits of a non-negative integer, truncated toward zero."""
    if value == 0:
        return 0
    top = value.bit_length() - 1
    mantissa = (value << 23 >> top) & ((1 << 23) - 1) if top < 23 else (value >> (top - 23)) & ((1 << 23) - 1)
    return ((127 + top) << 23) | mantissa


def noise_mean(taps, noise_start, noise_log2):
    """Integer noise mean of one code's on-time taps: the window's powers summed and shifted."""
    powers = [i * i + q * q for i, q in taps]
    last = min(noise_start + (1 << noise_log2) - 1, len(taps) - 1)
    window = powers[noise_start:last + 1] if noise_start < len(taps) else []
    return sum(window) >> noise_log2


def code_statistics(taps, noise_start, noise_log2):
    """(noise mean, peak power) of one code's on-time taps as float32 bit patterns."""
    powers = [i * i + q * q for i, q in taps]
    return (float32_toward_zero(noise_mean(taps, noise_start, noise_log2)),
            float32_toward_zero(max(powers)))


# Scrambled captures: one code of the 64 window taps, no floor removal, statistics over the
# capture's own noise window, and a match flag

SCRAMBLED_TAPS = 64
MATCH_SCALE = 256


def match_flag(taps, noise_start, noise_log2, factor):
    """Peak on-time power at least factor / 256 times the integer noise mean, compared exactly."""
    peak = max(i * i + q * q for i, q in taps)
    return int(peak * MATCH_SCALE >= factor * noise_mean(taps, noise_start, noise_log2))


def scrambled_statistics(taps, noise_start, noise_log2, factor):
    """(noise mean, peak power, match) of a scrambled capture's 64 on-time taps."""
    assert len(taps) == SCRAMBLED_TAPS
    assert noise_start + (1 << noise_log2) <= SCRAMBLED_TAPS, "window outside the 64 taps"
    noise, peak = code_statistics(taps, noise_start, noise_log2)
    return noise, peak, match_flag(taps, noise_start, noise_log2, factor)
