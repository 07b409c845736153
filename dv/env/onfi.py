"""ONFI opcodes, PHY operation records and die geometry"""

from dataclasses import dataclass, field

# Standard opcodes
READ_MODE = 0x00
READ_END = 0x30
CACHE_SEQ = 0x31
CACHE_END = 0x3F
READ_MULTI = 0x32
COLUMN_CHANGE = 0x05
COLUMN_CHANGE_ENH = 0x06
COLUMN_END = 0xE0
PROGRAM = 0x80
PROGRAM_END = 0x10
PROGRAM_MULTI = 0x11
PROGRAM_CACHE = 0x15
ERASE = 0x60
ERASE_END = 0xD0
ERASE_MULTI = 0xD1
STATUS = 0x70
STATUS_ENH = 0x78
RESET = 0xFF
RESET_SYNC = 0xFC
RESET_LUN = 0xFA
SET_FEATURES = 0xEF
GET_FEATURES = 0xEE
READ_ID = 0x90
PARAM_PAGE = 0xEC

STATUS_FAIL = 0x01
STATUS_FAILC = 0x02
STATUS_SUSPENDED = 0x04
STATUS_ARDY = 0x20
STATUS_RDY = 0x40
STATUS_WP_N = 0x80

# Flags of a closed operation, as set by anf_tb_phy
FLAG_NAMES = [
    "t_adl", "t_whr", "t_rhw", "t_rr", "t_feat", "t_ccs", "busy_access",
    "dout_no_mode", "overflow", "tx_in_reset", "closed_by_dout",
    "dout_past_page", "no_open_op", "ce_range", "t_wb", "dbsy",
]
FLAG_CLOSED_BY_DOUT = 1 << FLAG_NAMES.index("closed_by_dout")
VIOLATION_MASK = ((1 << len(FLAG_NAMES)) - 1) & ~FLAG_CLOSED_BY_DOUT


def flag_text(flags):
    return ",".join(name for bit, name in enumerate(FLAG_NAMES) if flags >> bit & 1) or "-"


# Page and codeword geometry
PAGE_BYTES = 18592
CW_BYTES = 1152
CW_PER_PAGE = 16
CW_WORDS = CW_BYTES // 4
PAGE_DATA_BYTES = CW_BYTES * CW_PER_PAGE
PAGE_TRANSFER_CYCLES = PAGE_DATA_BYTES // 4
LEVELS = 3
SLOTS_PER_PAGE = 4
SLOT_BYTES = CW_BYTES * 4
CORE_MHZ = 600.0
FRAME_CYCLES = 288
FRAME_PHASE = 36


@dataclass
class Geometry:
    channels: int = 2
    ces: int = 4
    planes: int = 2
    blocks: int = 16
    wordlines: int = 8

    @property
    def dies(self):
        return self.channels * self.ces

    @property
    def pages_per_block(self):
        return self.wordlines * LEVELS

    def die_number(self, channel, ce):
        return ce * self.channels + channel

    def die_channel(self, die):
        return die % self.channels

    def die_ce(self, die):
        return die // self.channels


CI_GEOMETRY = Geometry()


@dataclass
class RowLayout:
    """Row address fields, from bit 0 up: page, plane, block."""

    page_bits: int = 11
    plane_bits: int = 1
    block_bits: int = 12

    @property
    def plane_bit(self):
        return self.page_bits

    def decode(self, row):
        page = row & ((1 << self.page_bits) - 1)
        plane = (row >> self.page_bits) & ((1 << self.plane_bits) - 1)
        block = (row >> (self.page_bits + self.plane_bits)) & ((1 << self.block_bits) - 1)
        return block, page, plane

    def encode(self, block, page, plane):
        return page | plane << self.page_bits | block << (self.page_bits + self.plane_bits)


@dataclass
class VendorOpcodes:
    """Opcode and feature values the testbench loads into the channel table."""

    prefix: tuple = (0x01, 0x02, 0x03)
    level_confirm: int = 0x1A
    prog_suspend: int = 0x84
    prog_resume: int = 0x13
    erase_suspend: int = 0x61
    erase_resume: int = 0xD2
    feat_offset: tuple = (0xA0, 0xA1, 0xA2)
    offset_default: int = 0x00
    offset_values: tuple = tuple(range(-8, 8))

    def busy_opcodes(self):
        return {self.level_confirm, self.prog_suspend, self.prog_resume,
                self.erase_suspend, self.erase_resume}

    def vendor_mask(self):
        mask = 0
        for value in self.busy_opcodes():
            mask |= 1 << value
        return mask


@dataclass
class PhyOp:
    """One operation on one die, as closed by anf_tb_phy."""

    channel: int
    ce: int
    status_op: bool
    cmds: list
    addr_after: int
    addrs: list
    din: bytes
    dout_words: int
    start: int
    end: int
    flags: int
    seq: int = 0
    notes: list = field(default_factory=list)

    @property
    def violations(self):
        return self.flags & VIOLATION_MASK

    def column(self):
        if len(self.addrs) < 2:
            return 0
        return self.addrs[0] | self.addrs[1] << 8

    def row(self):
        if len(self.addrs) < 5:
            return None
        return self.addrs[2] | self.addrs[3] << 8 | self.addrs[4] << 16

    def describe(self):
        cmds = " ".join(f"{value:02X}h" for value in self.cmds)
        addrs = " ".join(f"{value:02X}" for value in self.addrs)
        return (f"ch{self.channel} ce{self.ce} [{cmds}] addr [{addrs}] din {len(self.din)}B "
                f"cycles {self.start}-{self.end} flags {flag_text(self.flags)}")
