"""Packed types of tbs_pkg, clock and reset for the front-end and code-generator tests.

The field layouts are read from rtl/tbs_pkg.sv itself, so the tests pack and unpack the same
structs the RTL sees. A struct value is a dict of its fields, a packed array a list with element
0 in the low bits, and a missing field packs as zero.
"""

import os
import re
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

CLOCK_PERIOD_NS = 2.778

ROOT = Path(os.environ.get("TBS_REPO_ROOT", Path(__file__).resolve().parents[3]))
PACKAGE = ROOT / "rtl" / "tbs_pkg.sv"


class Field:
    def __init__(self, name, base, dims, signed):
        self.name = name
        self.base = base  # a type name, or None for plain logic
        self.dims = dims  # packed array lengths, outermost first
        self.signed = signed
        self.bits = 1  # the width of a plain logic element


class PackageTypes:
    def __init__(self, path=PACKAGE):
        self.params = {}
        self.enums = {}
        self.structs = {}
        self._parse(path.read_text())

    def _eval(self, text):
        return int(eval(text.replace("/", "//"), {}, dict(self.params)))

    def _range(self, text):
        high, low = text.split(":")
        return abs(self._eval(high) - self._eval(low)) + 1

    def _parse(self, text):
        text = re.sub(r"//[^\n]*", "", text)
        for name, expr in re.findall(r"localparam\s+int\s+(?:un)?signed\s+(\w+)\s*=\s*([^;]+);", text):
            self.params[name] = self._eval(expr)
        for width, body, name in re.findall(
                r"typedef\s+enum\s+logic\s*(?:\[([^\]]+)\])?\s*\{([^}]*)\}\s*(\w+)\s*;", text):
            values = {}
            for item in body.split(","):
                label, _, literal = item.partition("=")
                literal = literal.strip()
                values[label.strip()] = int(literal.split("'")[1][1:], {"b": 2, "d": 10, "h": 16}[
                    literal.split("'")[1][0]])
            self.enums[name] = (self._range(width) if width else 1, values)
        for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
            fields = []
            for line in body.split(";"):
                line = line.strip()
                if not line:
                    continue
                match = re.match(r"(\w+)(\s+signed)?\s*((?:\[[^\]]+\]\s*)*)(\w+)$", line)
                assert match, f"cannot read struct field '{line}'"
                base, signed, dims_text, field_name = match.groups()
                dims = [self._range(d) for d in re.findall(r"\[([^\]]+)\]", dims_text)]
                if base == "logic":
                    field = Field(field_name, None, dims[:-1], bool(signed))
                    field.bits = dims[-1] if dims else 1
                else:
                    field = Field(field_name, base, dims, bool(signed))
                fields.append(field)
            self.structs[name] = fields

    def width(self, type_name):
        if type_name in self.enums:
            return self.enums[type_name][0]
        return sum(self._field_width(f) for f in self.structs[type_name])

    def _field_width(self, field):
        element = field.bits if field.base is None else self.width(field.base)
        count = 1
        for dim in field.dims:
            count *= dim
        return element * count

    def _element_width(self, field):
        return field.bits if field.base is None else self.width(field.base)

    def pack(self, type_name, value):
        if type_name in self.enums:
            return int(value) & ((1 << self.width(type_name)) - 1)
        result = 0
        for field in self.structs[type_name]:
            width = self._field_width(field)
            result = (result << width) | self._pack_field(field, value.get(field.name, 0), field.dims)
        return result

    def _pack_field(self, field, value, dims):
        element = self._element_width(field)
        if dims:
            inner = element
            for dim in dims[1:]:
                inner *= dim
            items = list(value) if isinstance(value, (list, tuple)) else [value] * dims[0]
            items += [0] * (dims[0] - len(items))
            result = 0
            for index, item in enumerate(items):
                result |= self._pack_field(field, item, dims[1:]) << (index * inner)
            return result
        if field.base is not None:
            if isinstance(value, dict):
                return self.pack(field.base, value)
            return int(value) & ((1 << element) - 1)
        return int(value) & ((1 << element) - 1)

    def unpack(self, type_name, raw):
        if type_name in self.enums:
            return raw
        result = {}
        position = self.width(type_name)
        for field in self.structs[type_name]:
            width = self._field_width(field)
            position -= width
            bits = (raw >> position) & ((1 << width) - 1)
            result[field.name] = self._unpack_field(field, bits, field.dims)
        return result

    def _unpack_field(self, field, bits, dims):
        element = self._element_width(field)
        if dims:
            inner = element
            for dim in dims[1:]:
                inner *= dim
            return [self._unpack_field(field, (bits >> (index * inner)) & ((1 << inner) - 1), dims[1:])
                    for index in range(dims[0])]
        if field.base is not None and field.base in self.structs:
            return self.unpack(field.base, bits)
        if field.signed and bits >> (element - 1):
            return bits - (1 << element)
        return bits


TYPES = PackageTypes()


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


async def start_clock(dut):
    clock = Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns", period_high=CLOCK_PERIOD_NS / 2)
    clock.start(start_high=False)
    await Timer(1, unit="ns")


async def reset(dut, cycles=3):
    """Hold rst_n low for some cycles and release it after a falling edge."""
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def beat_value(handle, type_name="sample_beat_t"):
    """A beat struct whose top bit is valid: the payload must be known only when valid is set."""
    signal = handle.value
    text = str(signal)
    assert text[0] in "01", f"{handle._name} valid is unknown: {text[0]}"
    if text[0] == "0":
        return {"valid": 0}
    assert signal.is_resolvable, f"{handle._name} is unknown on a valid beat: {signal}"
    return TYPES.unpack(type_name, int(signal))


def value(handle):
    """Integer value of a signal, failing the test on any unknown bit."""
    signal = handle.value
    assert signal.is_resolvable, f"{handle._name} is unknown: {signal}"
    return int(signal)
