"""Abstract LEF views of Liberty timing models"""

import argparse
import math
import re
import sys
from pathlib import Path

CELL = re.compile(r'^\s*cell\s*\(\s*"?([^")]+)"?\s*\)')
AREA = re.compile(r"^\s*area\s*:\s*([0-9.eE+-]+)")
PIN = re.compile(r'^\s*pin\s*\(\s*"?([^")]+)"?\s*\)')
DIRECTION = re.compile(r"^\s*direction\s*:\s*(\w+)")

# Pin shapes on M4, 24 nm squares on a 48 nm pitch
PIN_SIZE = 0.024
PIN_PITCH = 0.048


def read_model(path):
    """Cells of one model with their area and (pin, direction) list."""
    cells = []
    pin = None
    for line in Path(path).read_text().splitlines():
        match = CELL.match(line)
        if match:
            cells.append({"name": match.group(1), "area": 0.0, "pins": []})
            pin = None
            continue
        if not cells:
            continue
        match = AREA.match(line)
        if match and pin is None:
            cells[-1]["area"] = float(match.group(1))
            continue
        match = PIN.match(line)
        if match:
            pin = match.group(1)
            continue
        match = DIRECTION.match(line)
        if match and pin is not None:
            cells[-1]["pins"].append((pin, match.group(1)))
            pin = None
    return cells


def macro(cell):
    pins = cell["pins"]
    columns = max(1, math.ceil(math.sqrt(len(pins))))
    side = max(math.sqrt(cell["area"]), (columns + 1) * PIN_PITCH)
    side = math.ceil(side / PIN_PITCH) * PIN_PITCH
    lines = [
        f"MACRO {cell['name']}",
        "  CLASS BLOCK ;",
        "  ORIGIN 0 0 ;",
        f"  SIZE {side:.3f} BY {side:.3f} ;",
    ]
    for index, (name, direction) in enumerate(pins):
        x = (index % columns + 0.5) * PIN_PITCH
        y = (index // columns + 0.5) * PIN_PITCH
        lines += [
            f"  PIN {name}",
            f"    DIRECTION {direction.upper()} ;",
            "    USE SIGNAL ;",
            "    PORT",
            "      LAYER M4 ;",
            f"        RECT {x:.3f} {y:.3f} {x + PIN_SIZE:.3f} {y + PIN_SIZE:.3f} ;",
            "    END",
            f"  END {name}",
        ]
    lines.append(f"END {cell['name']}")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    cells = read_model(args.model)
    if not cells or not all(cell["pins"] for cell in cells):
        sys.exit(f"model_lef: no cell with pins in {args.model}")

    # Write one macro per model cell
    text = ["VERSION 5.8 ;", 'BUSBITCHARS "[]" ;', 'DIVIDERCHAR "/" ;', ""]
    text += [macro(cell) + "\n" for cell in cells]
    text.append("END LIBRARY")
    Path(args.out).write_text("\n".join(text) + "\n")
    for cell in cells:
        print(f"model_lef: {cell['name']} with {len(cell['pins'])} pins into {args.out}")


if __name__ == "__main__":
    main()
