#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to dv/mutants/mutants.tsv.

Candidate lines of the units' RTL are split into control and datapath lines, and shuf draws
half of the rows from each with a random source made from --seed, so a draw can be repeated.
Each drawn line gets one fault from a fixed list of operators. Existing rows are never changed,
and a line that is already in the table is not drawn again.
"""

import argparse
import fnmatch
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
UNIT_TESTS = ROOT / "dv" / "mutants" / "unit_tests.txt"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
NOTE = "# Deliberate one-line test bugs (mutants), each applied to a copy of the RTL only\n"
UNITS = [
    "ingress", "derotator", "resampler", "codegen", "accumulator",
    "postcorr", "compressor", "readout", "control", "firstpath", "acquisition", "tracking",
]

CONTROL_NAME = re.compile(
    r"(valid|ready|enable|_en\b|state|count|fire|busy|full|empty|last|start|done|ptr|pointer|"
    r"owner|lock|select|pending|active|stall|flag|index|addr|take|load|clear|restart|wrap|abort)",
    re.IGNORECASE,
)
SKIP_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule\b|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|"
    r"localparam\b|parameter\b|typedef\b|import\b|package\b|endpackage\b|genvar\b|function\b|"
    r"endfunction\b|end\b|begin\b|else\s*$|endcase\b|default\s*:\s*$|\.|\)|assert\b|assume\b|"
    r"cover\b|\$)"
)
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?([A-Za-z_][\w\.\[\]:+\-]*)\s*(<=|=)\s*(.+);\s*$")


def operators():
    """The fault operators in their fixed order: (name, pattern, replacement)."""
    return [
        ("swap_eq_ne", re.compile(r"=="), "!="),
        ("swap_ne_eq", re.compile(r"!="), "=="),
        ("lt_to_le", re.compile(r"(?<![<=!])<(?![<=])"), "<="),
        ("gt_to_ge", re.compile(r"(?<![>=\-])>(?![>=])"), ">="),
        ("add_to_sub", re.compile(r"(?<=\s)\+(?=\s)"), "-"),
        ("sub_to_add", re.compile(r"(?<=\s)-(?=\s)"), "+"),
        ("and_to_or", re.compile(r"&&"), "||"),
        ("or_to_and", re.compile(r"\|\|"), "&&"),
        ("bitand_to_bitor", re.compile(r"(?<=\s)&(?=\s)"), "|"),
        ("bitor_to_bitand", re.compile(r"(?<=\s)\|(?=\s)"), "&"),
        ("invert_condition", re.compile(r"\b(if\s*)\((.*)\)(\s*begin)?\s*$"), None),
        ("constant_plus_one", re.compile(r"\b(\d+)'([dhb])([0-9a-fA-F_]+)\b"), None),
        ("drop_enable_term", re.compile(r"\s*&&\s*[!~]?[\w\.\[\]]+(?=\s*\)\s*(begin)?\s*$)"), ""),
        ("stuck_handshake", re.compile(r"^(\s*assign\s+\w*(valid|ready)\w*\s*=\s*)(.+);"), None),
    ]


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def mutate(operator, line):
    """The mutated line, or None if the operator does not apply."""
    name, pattern, replacement = operator
    code = code_part(line)
    match = pattern.search(code)
    if not match:
        return None
    if name == "invert_condition":
        new = code[:match.start()] + f"{match.group(1)}(!({match.group(2)})){match.group(3) or ''}"
    elif name == "constant_plus_one":
        width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = (int(digits, radix) + 1) % (1 << int(width))
        text = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        new = code[:match.start()] + f"{width}'{base}{text}" + code[match.end():]
    elif name == "stuck_handshake":
        stuck = "1'b1" if match.group(2) == "ready" else "1'b0"
        if match.group(3).strip() == stuck:
            return None
        new = f"{match.group(1)}{stuck};"
    elif name in ("lt_to_le", "gt_to_ge") and not re.search(r"\b(if|assign)\b|\?", code):
        return None
    else:
        new = code[:match.start()] + replacement + code[match.end():]
    return new if new != code else None


def unit_files(unit):
    """RTL files of a unit from its list, packages and generated tables left out."""
    filelist = ROOT / "rtl" / "units" / f"{unit}.f"
    files = []
    for raw in filelist.read_text().splitlines():
        entry = raw.split("//", 1)[0].strip()
        if not entry or entry.startswith(("-", "+")):
            continue
        path = (filelist.parent / entry).resolve()
        if path.name.endswith("_pkg.sv") or not path.is_file():
            continue
        files.append(path)
    return files


def candidates(path):
    """(line number, text, kind) of every line that a fault can be put on."""
    found = []
    in_block = False
    depth = 0
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        code = code_part(line)
        stripped = code.strip()
        if re.match(r"^(always_ff|always_comb|always_latch|always)\b", stripped):
            in_block = True
            depth = 0
        if in_block:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if not stripped or SKIP_LINE.match(stripped):
            if in_block and depth <= 0 and re.match(r"^end\b", stripped):
                in_block = False
            continue
        if "rst_n" in code or not any(mutate(operator, line) for operator in operators()):
            continue
        assignment = ASSIGNMENT.match(code)
        target = assignment.group(2) if assignment else ""
        condition = re.search(r"\b(if|case)\b|==|!=|\?", code)
        control = bool(CONTROL_NAME.search(target)) or (in_block and bool(condition))
        if not assignment and not condition:
            continue
        found.append((number, stripped, "control" if control else "datapath"))
    return found


def pick_operator(path, number, line):
    applicable = [operator for operator in operators() if mutate(operator, line)]
    digest = hashlib.sha256(f"{path.relative_to(ROOT)}:{number}".encode()).hexdigest()
    return applicable[int(digest, 16) % len(applicable)]


def random_source(seed, folder):
    """A byte stream made from the seed, for shuf --random-source."""
    path = Path(folder) / "random_source"
    with open(path, "wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuf(lines, count, source):
    if not lines or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True,
    )
    return result.stdout.splitlines()


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    lines = [raw for raw in TABLE.read_text().splitlines() if not raw.startswith("#")]
    for raw in lines[1:]:
        if raw.strip():
            rows.append(dict(zip(COLUMNS, raw.split("\t"))))
    return rows


def unit_tests():
    """Map each unit to its entries: a list of (file pattern, entry), the first match wins."""
    tests = {}
    if UNIT_TESTS.exists():
        for raw in UNIT_TESTS.read_text().splitlines():
            fields = raw.split("#", 1)[0].split()
            if len(fields) == 2:
                tests.setdefault(fields[0], []).append(("*", fields[1]))
            elif len(fields) == 3:
                tests.setdefault(fields[0], []).append((fields[1], fields[2]))
    return tests


def test_for(tests, unit, relative):
    for pattern, entry in tests[unit]:
        if fnmatch.fnmatch(Path(relative).name, pattern):
            return entry
    raise SystemExit(f"draw: no test in {UNIT_TESTS.relative_to(ROOT)} matches {relative}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=30, help="rows to add, half control")
    parser.add_argument("--seed", default="tabernas", help="seed of the random source")
    parser.add_argument("--unit", action="append", default=[], help="draw from these units only")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, change nothing")
    args = parser.parse_args()

    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    tests = unit_tests()
    untested = [unit for unit in (args.unit or UNITS) if unit not in tests]
    if untested:
        print(f"draw: no test named for {', '.join(untested)} in {UNIT_TESTS.relative_to(ROOT)}",
              file=sys.stderr)
        return 1
    pools = {"control": [], "datapath": []}
    for unit in args.unit or UNITS:
        if not (ROOT / "rtl" / "units" / f"{unit}.f").exists():
            print(f"draw: rtl/units/{unit}.f is missing", file=sys.stderr)
            return 1
        for path in unit_files(unit):
            relative = str(path.relative_to(ROOT))
            for number, _, kind in candidates(path):
                if (relative, str(number)) not in taken:
                    pools[kind].append(f"{unit}\t{relative}\t{number}")

    with tempfile.TemporaryDirectory() as folder:
        source = random_source(args.seed, folder)
        control_count = args.count // 2
        drawn = shuf(sorted(pools["control"]), control_count, source)
        drawn += shuf(sorted(pools["datapath"]), args.count - control_count, source)

    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    new_rows = []
    for item in drawn:
        unit, relative, number = item.split("\t")
        path = ROOT / relative
        line = path.read_text().splitlines()[int(number) - 1]
        operator = pick_operator(path, int(number), line)
        new_rows.append({
            "id": f"M{next_id:03d}",
            "unit": unit,
            "file": relative,
            "line": number,
            "old": line.strip(),
            "new": mutate(operator, line).strip(),
            "test": test_for(tests, unit, relative),
            "status": f"drawn ({operator[0]})",
        })
        next_id += 1

    print(f"draw: {len(pools['control'])} control and {len(pools['datapath'])} datapath lines, "
          f"{len(new_rows)} drawn")
    text = "".join("\t".join(row[column] for column in COLUMNS) + "\n" for row in new_rows)
    if args.dry_run:
        sys.stdout.write(text)
        return 0
    if not TABLE.exists():
        TABLE.write_text(NOTE + "\t".join(COLUMNS) + "\n")
    with open(TABLE, "a") as table:
        table.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
