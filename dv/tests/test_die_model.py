"""Die model checks without a simulator"""

import logging
import zlib

import numpy as np
import pytest

from dv.env import codeword, die_model, onfi
from dv.models import channel

LOG = logging.getLogger("die_model")
VENDOR = onfi.VendorOpcodes()
ROWS = onfi.RowLayout()


class Bus:
    """Builds PhyOp records the way anf_tb_phy closes them."""

    def __init__(self, flash, channel=0, ce=0):
        self.flash = flash
        self.channel = channel
        self.ce = ce
        self.now = 100

    def op(self, cmds, addrs=(), din=b"", status_op=False, flags=0, dout_words=0):
        self.now += 50
        record = onfi.PhyOp(channel=self.channel, ce=self.ce, status_op=status_op, cmds=list(cmds),
                            addr_after=1 if addrs else 0, addrs=list(addrs), din=din, dout_words=dout_words,
                            start=self.now - 10, end=self.now, flags=flags)
        return self.flash.handle(record)

    @staticmethod
    def full_address(block, page, plane, column=0):
        row = ROWS.encode(block, page, plane)
        return [column & 0xFF, column >> 8, row & 0xFF, row >> 8 & 0xFF, row >> 16]

    def program_wordline(self, block, wordline, pages=None):
        actions = []
        for level in range(onfi.LEVELS):
            page = wordline * onfi.LEVELS + level
            for plane in range(2):
                data = pages[(page, plane)] if pages else bytes([page ^ plane]) * onfi.PAGE_DATA_BYTES
                if plane == 0:
                    closing = onfi.PROGRAM_MULTI
                elif level < 2:
                    closing = VENDOR.level_confirm
                else:
                    closing = onfi.PROGRAM_END
                actions = self.op([VENDOR.prefix[level], onfi.PROGRAM, closing],
                                  self.full_address(block, page, plane), data)
        return actions

    def read(self, block, page, plane):
        return self.op([VENDOR.prefix[page % 3], onfi.READ_MODE, onfi.READ_END],
                       self.full_address(block, page, plane))

    def erase(self, block):
        self.op([onfi.ERASE, onfi.ERASE_MULTI], self.full_address(block, 0, 0)[2:])
        return self.op([onfi.ERASE, onfi.ERASE_END], self.full_address(block, 0, 1)[2:])


def loads(actions):
    return [action for action in actions if isinstance(action, die_model.Load)]


def busy(actions):
    return [action for action in actions if isinstance(action, die_model.Busy)][-1]


def make_page(die, block, page, plane, lpn_base, sequence):
    """A page of real data codewords (information only, parity left zero)."""
    data = bytearray(onfi.PAGE_BYTES)
    for position in range(onfi.CW_PER_PAGE):
        user = bytes([(position * 7 + lpn_base) & 0xFF]) * 1024
        info = codeword.make_info(user, lpn_base + position // 4, position % 4, sequence)
        stored = codeword.randomize(info, codeword.seed(die, block, page, plane, position))
        data[position * onfi.CW_BYTES:position * onfi.CW_BYTES + len(stored)] = stored
    return bytes(data[:onfi.PAGE_DATA_BYTES])


def test_program_and_read_back():
    flash = die_model.Flash()
    bus = Bus(flash)
    LOG.info("programming block 2 wordline 0 of die 0")
    actions = bus.program_wordline(2, 0)
    assert busy(actions).cycles == flash.timing.t_prog
    assert not flash.errors, flash.errors
    bus.now += flash.timing.t_prog
    actions = bus.read(2, 1, 1)
    assert loads(actions)[0].data[:onfi.PAGE_DATA_BYTES] == bytes([1 ^ 1]) * onfi.PAGE_DATA_BYTES
    assert busy(actions).cycles == flash.timing.t_r
    assert not flash.errors, flash.errors


def test_order_rules():
    flash = die_model.Flash()
    bus = Bus(flash)
    LOG.info("wordline 1 before wordline 0 is an error")
    bus.program_wordline(3, 1)
    assert any("expected wordline 0" in text for text in flash.errors)
    flash.errors.clear()

    LOG.info("reprogram without erase is an error, after erase it is fine")
    bus.now += 10 ** 6
    bus.program_wordline(4, 0)
    bus.now += 10 ** 6
    bus.program_wordline(4, 0)
    assert any("expected wordline 1" in text for text in flash.errors)
    flash.errors.clear()
    bus.now += 10 ** 6
    bus.erase(4)
    bus.now += 10 ** 6
    bus.program_wordline(4, 0)
    assert not flash.errors, flash.errors

    LOG.info("upper page before middle page is an error")
    bus.now += 10 ** 6
    bus.op([VENDOR.prefix[2], onfi.PROGRAM, onfi.PROGRAM_MULTI], Bus.full_address(5, 2, 0),
           b"\0" * onfi.PAGE_DATA_BYTES)
    assert any("program order" in text for text in flash.errors)


def test_erased_read_and_missing_prefix():
    flash = die_model.Flash()
    bus = Bus(flash)
    bus.read(1, 0, 0)
    assert any("erased page" in text for text in flash.errors)
    flash.errors.clear()
    bus.op([onfi.READ_MODE, onfi.READ_END], Bus.full_address(1, 0, 0))
    assert any("needs prefix" in text for text in flash.errors)


def test_bit_errors_follow_offset():
    errors = die_model.ErrorModel(base_ber=0.0005, slope=0.002, shift_max=6)
    flash = die_model.Flash(errors=errors, seed=7)
    bus = Bus(flash)
    bus.program_wordline(6, 0)
    bus.now += 10 ** 6
    die = flash.dies[0]
    shift = flash.block_shift(0, 6)[1]
    stored = flash.pages[(0, 6, 1, 0)]

    def error_bits():
        data = loads(bus.read(6, 1, 0))[0].data
        bus.now += 10 ** 5
        difference = np.frombuffer(data, np.uint8) ^ np.frombuffer(stored, np.uint8)
        return int(np.unpackbits(difference).sum())

    far = error_bits()
    value = shift & 0xFF
    bus.op([onfi.SET_FEATURES], [VENDOR.feat_offset[1]], bytes([value, 0, 0, 0]))
    assert die.offsets[1] == shift
    near = error_bits()
    LOG.info("block shift %d: %d bit errors at offset 0, %d at the calibrated offset", shift, far, near)
    assert near < far or shift == 0
    assert near > 0


def test_suspend_resume_and_injection():
    flash = die_model.Flash()
    bus = Bus(flash)
    die = flash.dies[0]
    bus.program_wordline(0, 0)
    start = bus.now
    bus.now += 1000
    actions = bus.op([VENDOR.prog_suspend])
    assert busy(actions).cycles == flash.timing.t_susp
    remaining = die.suspended
    assert remaining == flash.timing.t_prog - (bus.now - start)
    bus.read(7, 0, 0)
    flash.errors = [text for text in flash.errors if "erased page" not in text]
    actions = bus.op([VENDOR.prog_resume])
    assert busy(actions).cycles == remaining
    assert not flash.errors, flash.errors

    LOG.info("injected erase failure sets FAIL")
    bus.now += 10 ** 6
    flash.inject("erase_fail", 0)
    actions = bus.erase(9)
    assert busy(actions).status & onfi.STATUS_FAIL
    bus.now += 10 ** 6
    flash.inject("stuck_read", 0)
    bus.program_wordline(9, 0)
    bus.now += 10 ** 6
    actions = bus.read(9, 0, 0)
    assert busy(actions).cycles == die_model.STUCK_CYCLES


def test_reset_first_after_block_reset():
    flash = die_model.Flash()
    bus = Bus(flash, ce=1)
    flash.block_reset()
    bus.read(0, 0, 0)
    assert any("before the start-up reset" in text for text in flash.errors)
    flash.errors.clear()
    flash.block_reset()
    bus.op([onfi.RESET])
    bus.ce = 0
    bus.op([onfi.RESET])
    assert any("chip-enable order" in text for text in flash.errors)


def test_tags_from_stored_codewords():
    flash = die_model.Flash()
    bus = Bus(flash)
    die = flash.geometry.die_number(0, 0)
    pages = {(page, plane): make_page(die, 11, page, plane, 100 + 10 * page + plane, 5)
             for page in range(3) for plane in range(2)}
    bus.program_wordline(11, 0, pages)
    tag = flash.codeword_tag(die, 11, 1, 1, 6)
    assert tag.crc_ok and tag.lpn == 111 + 1 and tag.cw_index == 2 and tag.sequence == 5
    assert (die, 11, 1, 1, 6) in flash.find_codewords(112, 2)
    assert zlib.crc32(tag.user + (112).to_bytes(4, "little") + (2 | 5 << 2).to_bytes(8, "little")) == tag.crc


def test_timing_profiles():
    realistic = die_model.DieTiming.realistic()
    ratio = realistic.read_to_transfer()
    LOG.info("array read %d cycles, %.2f page transfers", realistic.t_r, ratio)
    assert 6.0 < ratio < 7.0
    assert die_model.DieTiming.scaled(0.1).t_r == pytest.approx(realistic.t_r * 0.1, rel=0.01)


def test_suspend_with_nothing_to_suspend():
    flash = die_model.Flash()
    bus = Bus(flash)
    for opcode in (VENDOR.prog_suspend, VENDOR.erase_resume):
        actions = bus.op([opcode])
        assert busy(actions).cycles == 0
    assert not flash.errors, flash.errors
    assert flash.stats["suspend_ignored"] == 1 and flash.stats["resume_ignored"] == 1


def test_chosen_bit_errors():
    flash = die_model.Flash()
    bus = Bus(flash)
    bus.program_wordline(2, 0)
    bus.now += 10 ** 6
    stored = flash.pages[(0, 2, 1, 0)]
    positions = [0, 13, 9215, 8 * onfi.CW_BYTES * 5 + 77]
    flash.add_bit_errors(0, 2, 1, 0, positions)
    for _ in range(2):
        data = loads(bus.read(2, 1, 0))[0].data
        bus.now += 10 ** 5
        difference = np.unpackbits(np.frombuffer(data, np.uint8) ^ np.frombuffer(stored, np.uint8),
                                   bitorder="little")
        assert sorted(np.flatnonzero(difference)) == positions
    LOG.info("erase drops the chosen errors with the page")
    bus.erase(2)
    assert (0, 2, 1, 0) not in flash.bit_errors


def test_voltage_reads_and_strobes():
    sigma = channel.sigma_for_crossover(0.004)
    flash = die_model.Flash(errors=die_model.ErrorModel(sigma=sigma), seed=3)
    bus = Bus(flash)
    pages = {(page, plane): np.random.default_rng(page * 2 + plane).bytes(onfi.PAGE_DATA_BYTES)
             for page in range(3) for plane in range(2)}
    bus.program_wordline(6, 0, pages)
    bus.now += 10 ** 6
    stored = np.unpackbits(np.frombuffer(pages[(1, 0)], np.uint8), bitorder="little")

    def read_at(value):
        bus.op([onfi.SET_FEATURES], [VENDOR.feat_offset[1]], bytes([value & 0xFF, 0, 0, 0]))
        data = loads(bus.read(6, 1, 0))[0].data[:onfi.PAGE_DATA_BYTES]
        bus.now += 10 ** 5
        return np.unpackbits(np.frombuffer(data, np.uint8), bitorder="little")

    hard = read_at(0)
    again = read_at(0)
    lower = read_at(-1)
    upper = read_at(1)
    rate = float((hard != stored).mean())
    LOG.info("hard read bit error rate %.5f at sigma %.4f (channel %.5f)", rate, sigma,
             channel.tv_hard_crossover(sigma))
    assert (hard == again).all(), "two hard reads of one page differ"
    assert 0.0025 < rate < 0.0055
    assert (lower <= hard).all() and (hard <= upper).all(), "strobe reads out of voltage order"
    index = channel.soft_index(hard, lower, upper)
    assert set(np.unique(index)) <= {0, 1, 5, 7}

    LOG.info("soft table ordered by voltage, and right outside the strobes")
    table = np.array(channel.quantize(channel.tv_table(sigma)))
    assert table[0] > table[1] > 0 > table[5] > table[7]
    outside = (index == 0) | (index == 7)
    assert ((table[index] < 0) == (stored == 1))[outside].mean() > 0.999


def test_stream_error_model():
    """The threshold-voltage model of the streaming run reads at the stream's raw bit error
    rate at the default read levels, on every page level."""
    errors = die_model.ErrorModel.voltage(die_model.STREAM_BER)
    flash = die_model.Flash(errors=errors, seed=5)
    bus = Bus(flash)
    rng = np.random.default_rng(11)
    wordlines = 8
    flipped = np.zeros(onfi.LEVELS, dtype=np.int64)
    total = np.zeros(onfi.LEVELS, dtype=np.int64)
    for wordline in range(wordlines):
        pages = {(page, plane): rng.bytes(onfi.PAGE_DATA_BYTES)
                 for page in range(wordline * onfi.LEVELS, (wordline + 1) * onfi.LEVELS) for plane in range(2)}
        bus.program_wordline(2, wordline, pages)
        bus.now += 10 ** 6
        for (page, plane), data in pages.items():
            read = loads(bus.read(2, page, plane))[0].data[:onfi.PAGE_DATA_BYTES]
            bus.now += 10 ** 5
            stored = np.unpackbits(np.frombuffer(data, np.uint8), bitorder="little")
            bits = np.unpackbits(np.frombuffer(read, np.uint8), bitorder="little")
            flipped[page % onfi.LEVELS] += int((bits != stored).sum())
            total[page % onfi.LEVELS] += bits.size
    assert not flash.errors, flash.errors[:3]
    rate = flipped.sum() / total.sum()
    LOG.info("sigma %.4f: raw bit error rate %.5f over %d bits (per level %s), target %.4f", errors.sigma, rate,
             total.sum(), " ".join(f"{value:.5f}" for value in flipped / total), die_model.STREAM_BER)
    # About 21,000 errors are expected, so 3% is over four standard deviations
    assert abs(rate - die_model.STREAM_BER) < 0.03 * die_model.STREAM_BER
    assert (np.abs(flipped / total - die_model.STREAM_BER) < 0.06 * die_model.STREAM_BER).all()


def test_stopped_data_out_continues():
    """A data out stopped between codewords for another die continues at the next codeword
    with a column change. One that skips or repeats codewords, or stops inside one, is an error."""
    flash = die_model.Flash(strict_erased_read=False)
    bus = Bus(flash)
    bus.read(3, 6, 1)
    slot = 2 * onfi.SLOT_BYTES
    column_change = [onfi.COLUMN_CHANGE_ENH, onfi.COLUMN_END]
    bus.op(column_change, bus.full_address(3, 6, 1, slot))
    bus.op(column_change, bus.full_address(3, 6, 1, slot + onfi.CW_BYTES), dout_words=onfi.CW_WORDS)
    bus.op(column_change, bus.full_address(3, 6, 1, slot + onfi.SLOT_BYTES), dout_words=3 * onfi.CW_WORDS)
    assert not flash.errors, flash.errors
    assert flash.stats["data_outs_continued"] == 1

    LOG.info("a continuation that skips a codeword")
    bus.op(column_change, bus.full_address(3, 6, 1, onfi.SLOT_BYTES * 3 + 3 * onfi.CW_BYTES),
           dout_words=onfi.CW_WORDS)
    assert any("in a slot whose data out stopped" in text for text in flash.errors), flash.errors
    flash.errors.clear()

    LOG.info("a data out stopped inside a codeword")
    bus.op([onfi.STATUS], status_op=True, dout_words=100)
    assert any("inside a codeword" in text for text in flash.errors), flash.errors
