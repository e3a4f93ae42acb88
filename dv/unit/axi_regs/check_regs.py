#!/usr/bin/env python3
# =============================================================================
# check_regs.py : register table and C header agree
# =============================================================================

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TABLE = ROOT / "doc" / "interface.rst"
SECTION = "12 Registers"
HEADER = ROOT / "sw" / "qm_regs.h"

ROW = re.compile(r"^(0x[0-9A-Fa-f]+)\s+(\w+)\s+(RO|WO|RW|W1C)\s+(0x[0-9A-Fa-f]+)\s+(.+)$")
# Field list, then an optional description after two or more spaces
FIELDS = re.compile(r"^(\S+(?:, \S+)*)(?:\s{2,}\S.*)?$")
FIELD = re.compile(r"^(\w+)\[(\d+)(?::(\d+))?\]$")
DEFINE = re.compile(r"^#define\s+(\w+)\s+(\S+)")
NOT_REGS = {"QM_REG_COUNTER_BASE", "QM_REG_COUNTER_END"}


def read_table():
    expect = {}
    text = TABLE.read_text()
    if SECTION not in text:
        sys.exit(f"section '{SECTION}' missing from {TABLE.name}")
    for line in text[text.index(SECTION):].splitlines():
        row = ROW.match(line.strip())
        if not row:
            continue
        offset, name, access, reset, rest = row.groups()
        fields = FIELDS.match(rest).group(1)
        expect[f"QM_REG_{name}"] = int(offset, 16)
        expect[f"QM_{name}_ACCESS"] = f"QM_ACCESS_{access}"
        expect[f"QM_{name}_RESET"] = int(reset, 16)
        for text in fields.split(","):
            field = FIELD.match(text.strip())
            if not field:
                sys.exit(f"bad field '{text.strip()}' in {name}")
            fname, hi, lo = field.group(1), int(field.group(2)), field.group(3)
            lo = int(lo) if lo is not None else hi
            expect[f"QM_{name}_{fname}_SHIFT"] = lo
            expect[f"QM_{name}_{fname}_MASK"] = ((1 << (hi - lo + 1)) - 1) << lo
    return expect


def read_header():
    found = {}
    for line in HEADER.read_text().splitlines():
        define = DEFINE.match(line)
        if not define:
            continue
        name, value = define.groups()
        if value.startswith("QM_"):
            found[name] = value
        elif re.match(r"^(0x[0-9A-Fa-f]+|\d+)u?$", value):
            found[name] = int(value.rstrip("u"), 0)
    return found


def main():
    expect = read_table()
    found = read_header()
    errors = []
    if not expect:
        errors.append("no register rows found in the table")
    for name, value in expect.items():
        if name not in found:
            errors.append(f"{name} missing from the header")
        elif found[name] != value:
            errors.append(f"{name} is {found[name]} in the header, {value} in the table")
    for name in found:
        if name.startswith("QM_ACCESS_") or name in NOT_REGS:
            continue
        if name.startswith("QM_") and name not in expect:
            errors.append(f"{name} in the header has no row in the table")
    for line in errors:
        print(f"ERROR {line}")
    print(f"{'FAIL' if errors else 'PASS'} check_regs: {len(expect)} definitions")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
