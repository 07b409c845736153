"""Register access by the names in sw/anf_regs.h"""

import re
from pathlib import Path

from cocotb.triggers import RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)\s+\(?\s*((?:0[xX][0-9a-fA-F]+|\d+))[uUlL]*\s*\)?")
ARRAY = re.compile(r"^\s*#\s*define\s+(\w+)\(\w+\)\s+\(\s*(0[xX][0-9a-fA-F]+|\d+)[uU]*\s*\+\s*(0[xX][0-9a-fA-F]+|\d+)[uU]*\s*\*")


def header_path():
    return Path(__file__).resolve().parents[2] / "sw" / "anf_regs.h"


def parse_header(path=None):
    """Every integer #define of the header, by name."""
    path = Path(path) if path else header_path()
    if not path.exists():
        raise FileNotFoundError(f"register header {path} is missing")
    values = {}
    for line in path.read_text().splitlines():
        match = DEFINE.match(line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
        array = ARRAY.match(line)
        if array:
            values[array.group(1) + "_BASE"] = int(array.group(2), 0)
            values[array.group(1) + "_STRIDE"] = int(array.group(3), 0)
    if not values:
        raise ValueError(f"no register definitions found in {path}")
    return values


class Registers:
    """APB access to registers named as in the header, with or without its prefix."""

    PREFIXES = ("ANF_REG_", "ANF_", "")
    SUFFIXES = ("", "_OFFSET", "_ADDR")

    def __init__(self, dut, clock, log, definitions=None):
        self.log = log
        self.defs = definitions if definitions is not None else parse_header()
        self.clock = clock
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), clock)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        self.park()

    def park(self):
        """Stop the driver's loop between accesses, because it otherwise wakes on every edge."""
        if self.apb._run_coroutine_obj is not None:
            self.apb._run_coroutine_obj.cancel()
            self.apb._run_coroutine_obj = None

    async def access(self, operation):
        self.apb._restart()
        try:
            return await operation
        finally:
            # Let the driver drop psel and penable before it is parked
            await RisingEdge(self.clock)
            await RisingEdge(self.clock)
            self.park()

    def lookup(self, name):
        for prefix in self.PREFIXES:
            for suffix in self.SUFFIXES:
                key = prefix + name + suffix
                if key in self.defs:
                    return self.defs[key]
        raise KeyError(f"register {name} is not defined in sw/anf_regs.h")

    def has(self, name):
        try:
            self.lookup(name)
            return True
        except KeyError:
            return False

    def field(self, name):
        """Shift and mask of a field, from NAME_SHIFT and NAME_MASK (or NAME_WIDTH)."""
        shift = self.lookup(name + "_SHIFT") if self.has(name + "_SHIFT") else 0
        if self.has(name + "_MASK"):
            mask = self.lookup(name + "_MASK")
        elif self.has(name + "_WIDTH"):
            mask = ((1 << self.lookup(name + "_WIDTH")) - 1) << shift
        else:
            mask = 0xFFFFFFFF
        return shift, mask

    def element(self, name, index):
        """Address of element `index` of a register array such as EVENT_COUNT."""
        return self.lookup(name + "_BASE") + index * self.lookup(name + "_STRIDE")

    async def write(self, name, value, error_expected=False):
        address = self.lookup(name) if isinstance(name, str) else name
        await self.access(self.apb.write(address, value & 0xFFFFFFFF, error_expected=error_expected))

    async def read(self, name, error_expected=False):
        address = self.lookup(name) if isinstance(name, str) else name
        return await self.access(self.apb.read(address, error_expected=error_expected))
