"""Multiplier array of the first-path estimator: every micro-op checked against integer arithmetic.

The expected values are computed here from the model's pulse tables, with exact fractions for
the amplitude division, so rounding ties, the division's boundaries, the overflow flag and the
alignment extremes are all checked directly rather than through a TOA.
"""

import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from tbs_model.firstpath import pulse_tables

CLOCK_NS = 2.778
LANES = 35
EVAL_TAPS = 17
WIN_TAPS = 45
OPERAND_W = 38
COEF_W = 19
Y_W = 38
EVAL_W = 56
REM_W = 18
AMP_W = 18
ALIGN_MIN, ALIGN_MAX = -34, 44
OP_Y, OP_EVAL, OP_AMP, OP_REM = range(4)
REACH = 1024

INFO_FIELDS = [("kind", 2), ("part", 1), ("eval_valid", 2), ("eval_slot", 6), ("eval_pulse", 2),
               ("eval_offset", 14), ("amp_offset", 5), ("align", 8)]
TAG_FIELDS = [("ctx", 1)] + INFO_FIELDS

PULSE, SLOPE = (list(map(int, table)) for table in pulse_tables(fixed_point=True))
ENERGY = sum(v * v for v in PULSE[0::32])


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


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def lanes_of(word, count, width, as_signed=True):
    return [signed(word >> (width * n), width) if as_signed else (word >> (width * n)) & ((1 << width) - 1)
            for n in range(count)]


def pack_lanes(values, width):
    word = 0
    for n, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * n)
    return word


def rne_fraction(value):
    whole = value.numerator // value.denominator
    rest = value - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2):
        whole += 1
    return whole


def pulse_amp(lane, offset):
    return PULSE[REACH + 32 * (lane - 17) - offset]


def eval_table(pulse, tap, offset):
    table = PULSE if pulse else SLOPE
    return table[REACH + 32 * (tap - 8) + offset - 47]


def expected(op):
    """What the array must return for one micro-op."""
    kind, info, operand = op["kind"], op["info"], op["operand"]
    if kind == OP_Y:
        ref_i, ref_q = op["reference"]
        return [operand[k] * ref_i + operand[k + EVAL_TAPS] * ref_q for k in range(EVAL_TAPS)]
    if kind == OP_EVAL:
        out = []
        for e in range(2):
            offset = (info["eval_offset"] >> (7 * e)) & 0x7F
            pulse = (info["eval_pulse"] >> e) & 1
            out.append(sum(operand[EVAL_TAPS * e + k] * eval_table(pulse, k, offset)
                           for k in range(EVAL_TAPS)))
        return out
    if kind == OP_AMP:
        total = sum(operand[i] * pulse_amp(i, info["amp_offset"]) for i in range(LANES))
        amp = rne_fraction(Fraction(total * (1 << 14), ENERGY))
        return amp, not (-(1 << (AMP_W - 1)) <= amp < (1 << (AMP_W - 1)))
    rem = [rne_fraction(Fraction(operand[i] * pulse_amp(i, info["amp_offset"]), 1 << 14))
           for i in range(LANES)]
    align = signed(info["align"], 8)
    return [rem[k - align] if 0 <= k - align < LANES else 0 for k in range(WIN_TAPS)]


def solve_pair(target, first, second, limit):
    """x, y with x * first + y * second == target and both under limit, or None."""
    def egcd(a, b):
        if b == 0:
            return a, 1, 0
        g, x, y = egcd(b, a % b)
        return g, y, x - (a // b) * y
    g, x, y = egcd(abs(first), abs(second))
    if g != 1 or second == 0:
        return None
    x *= target if first > 0 else -target
    y *= target if second > 0 else -target
    step = round(Fraction(x, second))
    x, y = x - step * second, y + step * first
    assert x * first + y * second == target
    return (x, y) if abs(x) < limit and abs(y) < limit else None


class Ops:
    """Random micro-ops inside the operand ranges the contexts keep, with directed corners."""

    def __init__(self, rng):
        self.rng = rng

    def make(self):
        rng = self.rng
        kind = rng.choice([OP_Y, OP_EVAL, OP_EVAL, OP_AMP, OP_REM, OP_REM])
        info = {"kind": kind, "part": rng.getrandbits(1)}
        operand = [0] * LANES
        reference = (0, 0)
        if kind == OP_Y:
            for lane in range(2 * EVAL_TAPS):
                operand[lane] = rng.randint(-(1 << 18), (1 << 18) - 1)
            reference = (rng.randint(-(1 << 18), (1 << 18) - 1), rng.randint(-(1 << 18), (1 << 18) - 1))
        elif kind == OP_EVAL:
            y = [rng.randint(-(1 << 37), (1 << 37) - 1) >> rng.randint(0, 30) for _ in range(EVAL_TAPS)]
            operand[:EVAL_TAPS] = y
            operand[EVAL_TAPS:2 * EVAL_TAPS] = y
            info["eval_valid"] = 3
            info["eval_slot"] = rng.getrandbits(6)
            info["eval_pulse"] = rng.getrandbits(2)
            info["eval_offset"] = rng.randint(0, 95) | (rng.randint(0, 95) << 7)
        elif kind == OP_AMP:
            info["amp_offset"] = rng.randint(0, 31)
            corner = rng.random()
            if corner < 0.3:
                self._amp_corner(operand, info)
            else:
                top = (1 << 15) + (1 << 17)
                for lane in range(LANES):
                    operand[lane] = rng.randint(-top, top - 1) >> rng.randint(0, 16)
        else:
            info["amp_offset"] = rng.randint(0, 31)
            info["align"] = rng.choice([ALIGN_MIN, ALIGN_MAX, 0, rng.randint(ALIGN_MIN, ALIGN_MAX)]) & 0xFF
            value = rng.randint(-(1 << 17), (1 << 17) - 1)
            if rng.random() < 0.5:
                # Put an exact tie on a lane with an odd coefficient
                lane = rng.randrange(LANES)
                coef = pulse_amp(lane, info["amp_offset"])
                if coef % 2:
                    value = (8192 * pow(coef % 16384, -1, 16384)) % 16384
                    value += 16384 * rng.randint(-7, 6)
            operand = [value] * LANES
        return {"kind": kind, "info": info, "operand": operand, "reference": reference}

    def _amp_corner(self, operand, info):
        """A total next to a rounding or overflow boundary: every lane carries a share of it and
        two odd-coefficient lanes make up the exact remainder."""
        rng = self.rng
        offset = info["amp_offset"]
        coefs = [pulse_amp(lane, offset) for lane in range(LANES)]
        odd = [lane for lane in range(LANES) if coefs[lane] % 2]
        if len(odd) < 2:
            return
        amp = rng.choice([rng.randint(-3000, 3000), (1 << 17) - 1, 1 << 17, -(1 << 17), -(1 << 17) - 1])
        target = int(rng.choice([amp + Fraction(1, 2), Fraction(amp)]) * ENERGY / (1 << 14))
        target += rng.randint(-2, 2)
        first, second = rng.sample(odd, 2)
        share = Fraction(target, sum(abs(c) for c in coefs))
        for lane, coef in enumerate(coefs):
            if lane not in (first, second) and coef:
                operand[lane] = round(share) if coef > 0 else -round(share)
        rest = target - sum(v * c for v, c in zip(operand, coefs))
        pair = solve_pair(rest, coefs[first], coefs[second], 1 << 17)
        if pair:
            operand[first], operand[second] = pair
        else:
            operand[:] = [0] * LANES


class ArrayBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ops = Ops(self.rng)
        self.issued = {"sum": [], "rem": [], "amp": []}
        self.checked = {"sum": 0, "rem": 0, "amp": 0, "tie": 0, "overflow": 0}

    async def start(self):
        dut = self.dut
        dut.context_array_valid.value = 0
        dut.context_array_info.value = 0
        dut.context_array_operand.value = 0
        dut.context_array_reference.value = 0
        dut.engine_array_older.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def present(self, requests, older):
        dut = self.dut
        valid = 0
        info = 0
        operand = 0
        reference = 0
        for ctx, op in enumerate(requests):
            if op is None:
                continue
            valid |= 1 << ctx
            info |= pack(INFO_FIELDS, op["info"]) << (40 * ctx)
            operand |= pack_lanes(op["operand"], OPERAND_W) << (LANES * OPERAND_W * ctx)
            reference |= pack_lanes(op["reference"], COEF_W) << (2 * COEF_W * ctx)
        dut.context_array_valid.value = valid
        dut.context_array_info.value = info
        dut.context_array_operand.value = operand
        dut.context_array_reference.value = reference
        dut.engine_array_older.value = older

    def collect(self):
        dut = self.dut
        for bus, valid in (("sum", dut.array_sum_valid), ("rem", dut.array_rem_valid),
                           ("amp", dut.array_amp_valid)):
            if not int(valid.value):
                continue
            assert self.issued[bus], f"{bus} result with no micro-op in flight"
            ctx, op = self.issued[bus].pop(0)
            tag = unpack(TAG_FIELDS, int(getattr(dut, f"array_{bus}_tag").value))
            assert tag["ctx"] == ctx and tag["kind"] == op["kind"], f"{bus} result out of order"
            want = expected(op)
            if bus == "sum" and op["kind"] == OP_Y:
                got = lanes_of(int(dut.array_sum_y.value), EVAL_TAPS, Y_W)
            elif bus == "sum":
                got = lanes_of(int(dut.array_sum_eval.value), 2, EVAL_W)
            elif bus == "rem":
                got = lanes_of(int(dut.array_rem_value.value), WIN_TAPS, REM_W)
                rem = [Fraction(v * pulse_amp(i, op["info"]["amp_offset"]), 1 << 14)
                       for i, v in enumerate(op["operand"])]
                self.checked["tie"] += sum(1 for r in rem if r.denominator == 2)
            else:
                got = (signed(int(dut.array_amp_value.value), AMP_W), bool(int(dut.array_amp_overflow.value)))
                if want[1]:
                    self.checked["overflow"] += 1
                    got = (None, got[1])
                    want = (None, True)
            assert got == want, f"{bus} op {op['kind']}: got {got}, want {want}"
            self.checked[bus] += 1

    async def run(self, cycles, now=False):
        """Offer micro-ops for cycles cycles; with now, the first one goes out at once."""
        pending = [None, None]
        for cycle in range(cycles):
            if cycle or not now:
                await FallingEdge(self.dut.clk)
            self.collect()
            for ctx in range(2):
                if pending[ctx] is None and (self.rng.random() < 0.6 or (now and cycle == 0)):
                    pending[ctx] = self.ops.make()
            older = self.rng.getrandbits(1)
            self.present(pending, older)
            await ReadOnly()
            grant = int(self.dut.array_context_grant.value)
            if pending[0] is not None and pending[1] is not None:
                assert grant == 1 << older, "both requesting: the older context must win"
            elif pending[0] is not None or pending[1] is not None:
                assert grant == (1 if pending[0] is not None else 2), "a lone request must win"
            else:
                assert grant == 0, "grant with no request"
            for ctx in range(2):
                if grant >> ctx & 1:
                    op = pending[ctx]
                    bus = {OP_Y: "sum", OP_EVAL: "sum", OP_AMP: "amp", OP_REM: "rem"}[op["kind"]]
                    self.issued[bus].append((ctx, op))
                    pending[ctx] = None
        await FallingEdge(self.dut.clk)
        self.collect()
        self.present([None, None], 0)
        for _ in range(10):
            await FallingEdge(self.dut.clk)
            self.collect()
        assert not any(self.issued.values()), "micro-ops without results"


@cocotb.test()
async def test_array_ops(dut):
    """Random and corner micro-ops from both contexts, with grants checked every cycle."""
    bench = ArrayBench(dut, 31)
    await bench.start()
    await bench.run(3000)
    counts = bench.checked
    dut._log.info(f"checked {counts['sum']} Y and EVAL, {counts['amp']} AMP "
                  f"({counts['overflow']} overflowing), {counts['rem']} REM with {counts['tie']} exact ties")
    assert counts["tie"] > 20 and counts["overflow"] > 5 and counts["amp"] > 200


@cocotb.test()
async def test_array_reset(dut):
    """Reset with micro-ops in flight: nothing comes out after it, and the first op issued in
    the first cycle after reset is right."""
    bench = ArrayBench(dut, 32)
    await bench.start()
    await bench.run(40)
    bench.present([bench.ops.make(), bench.ops.make()], 1)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.present([None, None], 0)
    for _ in range(3):
        await FallingEdge(dut.clk)
        for name in ("array_sum_valid", "array_rem_valid", "array_amp_valid"):
            assert not int(getattr(dut, name).value), f"{name} during reset"
    bench.issued = {"sum": [], "rem": [], "amp": []}
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.run(200, now=True)
