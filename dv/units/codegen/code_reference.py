"""Independent Python codes for the code-generator tests, written from the specification.

An LFSR of degree k has stages s[0..k-1]. Each step outputs s[k-1], forms the XOR of the tapped
stages, shifts s[j] into s[j+1] and puts the feedback into s[0]. Output bit 0 is chip +1 and bit 1
is chip -1. The output then obeys y[n+k] = sum over j of taps[j] * y[n+k-1-j] (mod 2), so the
register's characteristic polynomial is x^k + sum over j of taps[j] * x^(k-1-j).
"""

CHIP_VALUES = {0b00: 0, 0b01: 1, 0b10: 0, 0b11: -1}

# Primitive polynomials, one per degree, as the exponents of their non-zero terms below x^k.
# Each is a standard table entry; the tests confirm primitivity by the period of 2^k - 1.
PRIMITIVE = {
    4: (1, 0),
    5: (2, 0),
    6: (1, 0),
    7: (1, 0),
    8: (4, 3, 2, 0),
    9: (4, 0),
    10: (3, 0),
}

# A preferred pair of degree 7, x^7 + x^3 + 1 and x^7 + x^3 + x^2 + x + 1
GOLD_PAIR_7 = ((3, 0), (3, 2, 1, 0))


def taps_from_polynomial(degree, exponents):
    """Taps field of our register for x^degree + sum of x^e: stage j carries x^(k-1-j)."""
    taps = 0
    for exponent in exponents:
        taps |= 1 << (degree - 1 - exponent)
    return taps


def lfsr_bits(taps, seed, degree, count):
    mask = (1 << degree) - 1
    state = seed & mask
    taps &= mask
    bits = []
    for _ in range(count):
        bits.append((state >> (degree - 1)) & 1)
        feedback = bin(state & taps).count("1") & 1
        state = ((state << 1) | feedback) & mask
    return bits


def chips_from_bits(bits):
    return [-1 if bit else 1 for bit in bits]


def memory_chip(words, address):
    word = words[(address % 1024) // 16]
    return CHIP_VALUES[(word >> (2 * (address % 16))) & 0b11]


def slot_code(slot, length, words):
    """One period of a slot's code as chips +1, -1 and 0."""
    kind = slot["kind"]
    if kind == 3:
        return [0] * length
    if kind == 2:
        return [memory_chip(words, slot["mem_base"] + index) for index in range(length)]
    a = slot["lfsr_a"]
    bits = lfsr_bits(a["taps"], a["seed"], a["degree"], length)
    if kind == 1:
        b = slot["lfsr_b"]
        other = lfsr_bits(b["taps"], b["seed"], b["degree"], length)
        bits = [x ^ y for x, y in zip(bits, other)]
    return chips_from_bits(bits)


def periodic_correlation(first, second, shift):
    length = len(first)
    return sum(first[index] * second[(index + shift) % length] for index in range(length))


def runs(bits):
    """Lengths of the runs of equal bits of one period, taken cyclically."""
    length = len(bits)
    start = next(index for index in range(length) if bits[index] != bits[index - 1])
    lengths = []
    current = 1
    for step in range(1, length + 1):
        if bits[(start + step) % length] == bits[(start + step - 1) % length]:
            current += 1
        else:
            lengths.append((bits[(start + step - 1) % length], current))
            current = 1
    return lengths
