"""Register header against the register map of the interface specification"""

import logging
import re
from pathlib import Path

import pytest

from dv.env.regs import parse_header

LOG = logging.getLogger("regs")
SPEC = Path(__file__).resolve().parents[2] / "doc" / "interface.rst"


def list_tables(text):
    """Every list-table of the document as (title line above it, rows of cells)."""
    tables = []
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if not line.strip().startswith(".. list-table::"):
            continue
        title = next((lines[back] for back in range(index - 1, max(index - 6, -1), -1) if lines[back].strip()), "")
        rows = []
        for body in lines[index + 1:]:
            stripped = body.strip()
            if body and not body.startswith(" ") and stripped:
                break
            if stripped.startswith("* - "):
                rows.append([stripped[4:]])
            elif stripped.startswith("- ") and rows:
                rows[-1].append(stripped[2:])
            elif stripped == "-" and rows:
                rows[-1].append("")
            elif stripped == "* -":
                rows.append([""])
            elif stripped and rows and not stripped.startswith(":"):
                rows[-1][-1] += " " + stripped
        tables.append((title, rows))
    return tables


def clean(cell):
    return cell.replace("``", "").strip()


@pytest.fixture(scope="module")
def spec_tables():
    if not SPEC.exists():
        pytest.fail(f"{SPEC} is missing")
    return list_tables(SPEC.read_text())


@pytest.fixture(scope="module")
def header():
    return parse_header()


def find_table(tables, first_header):
    """Rows of every table that starts with these header cells."""
    found = []
    for _, rows in tables:
        if rows and [clean(cell) for cell in rows[0]][:len(first_header)] == first_header:
            found += rows[1:]
    if not found:
        pytest.fail(f"no table with header {first_header} in the specification")
    return found


def test_offsets_match(spec_tables, header):
    rows = find_table(spec_tables, ["Offset", "Name", "Purpose"])
    checked = 0
    for row in rows:
        offset, name = clean(row[0]), clean(row[1])
        if " to " in offset:
            continue
        macro = f"ANF_REG_{name}"
        assert macro in header, f"{macro} missing from sw/anf_regs.h"
        assert header[macro] == int(offset, 16), f"{macro} is {header[macro]:#x}, specified {offset}"
        checked += 1
    LOG.info("%d register offsets match", checked)
    assert checked > 30


def test_reset_values_and_fields(spec_tables, header):
    rows = find_table(spec_tables, ["Register", "Bits", "Field", "Access", "Reset"])
    registers = {}
    current = None
    for row in rows:
        if clean(row[0]):
            current = clean(row[0])
        bits, field, reset = clean(row[1]), clean(row[2]), clean(row[4])
        match = re.fullmatch(r"(\d+)(?::(\d+))?", bits)
        assert match, f"{current}.{field}: bits {bits}"
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        registers.setdefault(current, []).append((field, high, low, reset))

    mismatches = []
    for register, fields in registers.items():
        value = 0
        known = True
        for field, high, low, reset in fields:
            mask = ((1 << (high - low + 1)) - 1) << low
            macro = f"ANF_{register}_{field}_MASK"
            if macro in header and header[macro] != mask:
                mismatches.append(f"{macro} is {header[macro]:#x}, specified bits {high}:{low}")
            if reset == "config":
                known = False
            else:
                value |= int(reset, 16) << low
        macro = f"ANF_{register}_RESET"
        if known and macro in header and header[macro] != value:
            mismatches.append(f"{macro} is {header[macro]:#010x}, specified {value:#010x}")
    for text in mismatches:
        LOG.error("%s", text)
    assert not mismatches, mismatches
    LOG.info("%d registers compared", len(registers))
