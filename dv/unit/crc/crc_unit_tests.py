"""CRC-32 unit tests against zlib."""

import os
import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

DATA_W = int(os.environ["CRC_DATA_W"])
INPUT_REG = int(os.environ["CRC_INPUT_REG"])
WORD_BYTES = DATA_W // 8
SHORT_BYTES = 12
SETTLE = 3 + INPUT_REG


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.valid.value = 0
    dut.first.value = 0
    dut.short_word.value = 0
    dut.data.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


async def send(dut, words, short, gaps):
    """Drive one message, bit 0 of each word first, with idle cycles between words."""
    message = b""
    for index, word in enumerate(words):
        last_short = short and index == len(words) - 1
        dut.valid.value = 1
        dut.first.value = int(index == 0)
        dut.short_word.value = int(last_short)
        dut.data.value = int.from_bytes(word, "little")
        message += word[:SHORT_BYTES] if last_short else word
        await RisingEdge(dut.clk)
        dut.valid.value = 0
        dut.first.value = 0
        dut.short_word.value = 0
        if gaps:
            await ClockCycles(dut.clk, random.randint(0, 2))
    await ClockCycles(dut.clk, SETTLE)
    got = int(dut.crc.value)
    want = zlib.crc32(message)
    assert got == want, f"{len(words)} words, short {short}: CRC {got:08x}, zlib {want:08x}"
    return message


def random_word(generator):
    return bytes(generator.getrandbits(8) for _ in range(WORD_BYTES))


@cocotb.test()
async def fixed_patterns(dut):
    """Zero, ones and counting words at the instance width"""
    await start(dut)
    dut._log.info("width %d, input register %d", DATA_W, INPUT_REG)
    counting = [bytes((index + offset) % 256 for offset in range(WORD_BYTES))
                for index in range(0, 4 * WORD_BYTES, WORD_BYTES)]
    for words in ([bytes(WORD_BYTES)], [b"\xff" * WORD_BYTES] * 2, counting):
        await send(dut, words, False, False)
        dut._log.info("pattern of %d words matches zlib", len(words))


@cocotb.test()
async def random_messages(dut):
    """Random messages, back to back and with gaps, some ending in a short word"""
    await start(dut)
    generator = random.Random(DATA_W)
    for trial in range(40):
        count = generator.randint(1, 6)
        short = count > 1 and generator.random() < 0.5
        words = [random_word(generator) for _ in range(count)]
        await send(dut, words, short, trial % 2 == 1)
    dut._log.info("40 random messages match zlib")
