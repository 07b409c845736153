"""Data-buffer checker of the environment, without a simulator"""

import logging

from dv.env import codeword, onfi, refmodel
from dv.env.env import AnfEnv

LOG = logging.getLogger("env")
BEAT = 32


class FakeDut:
    _log = LOG


def program_slot(env, die, block, wordline, lpn, data, sequence=7):
    """Program one wordline whose first slot holds `data` for `lpn`, the rest padding."""
    flash = env.flash
    vendor = flash.vendor
    channel, ce = flash.geometry.die_channel(die), flash.geometry.die_ce(die)
    time = 1000
    for level in range(onfi.LEVELS):
        page = wordline * onfi.LEVELS + level
        for plane in range(2):
            raw = bytearray()
            for position in range(onfi.CW_PER_PAGE):
                first_slot = level == 0 and plane == 0 and position < 4
                user = data[1024 * position:1024 * (position + 1)] if first_slot else bytes(1024)
                owner = lpn if first_slot else codeword.LPN_PAD
                info = codeword.make_info(user, owner, position % 4, sequence)
                raw += codeword.randomize(info, codeword.seed(die, block, page, plane, position))
                raw += bytes(onfi.CW_BYTES - len(info))
            closing = onfi.PROGRAM_MULTI if plane == 0 else (vendor.level_confirm if level < 2 else onfi.PROGRAM_END)
            row = flash.rows.encode(block, page, plane)
            time += 100
            flash.handle(onfi.PhyOp(channel=channel, ce=ce, status_op=False,
                                    cmds=[vendor.prefix[level], onfi.PROGRAM, closing], addr_after=2,
                                    addrs=[0, 0, row & 0xFF, row >> 8 & 0xFF, row >> 16], din=bytes(raw),
                                    dout_words=0, start=time - 10, end=time, flags=0))


def deliver(env, address, chunk):
    for offset in range(0, len(chunk), BEAT):
        env.observe_data_write(address + offset, chunk[offset:offset + BEAT])


def test_chunks_against_media_tags():
    env = AnfEnv(FakeDut())
    lpn = 77
    data = refmodel.make_write_data(5, lpn, env.rng)
    program_slot(env, die=2, block=1, wordline=0, lpn=lpn, data=data)
    assert not env.flash.errors, env.flash.errors

    read = refmodel.Command(refmodel.READ, lpn=lpn)
    env.take_buffer(read)
    LOG.info("delivering four good chunks in beats")
    for index in range(4):
        deliver(env, read.addr + 1024 * index, data[1024 * index:1024 * (index + 1)])
    assert env.chunk_stats["checked"] == 4 and not env.errors, env.errors

    LOG.info("a flipped byte, a zero chunk and a write nobody owns")
    broken = bytearray(data[:1024])
    broken[100] ^= 0x10
    deliver(env, read.addr, bytes(broken))
    assert len(env.errors) == 1 and "fails its check" in env.errors[0]
    deliver(env, read.addr + 1024, bytes(1024))
    assert env.chunk_stats["zeros"] == 1
    deliver(env, read.addr + 8192, bytes(1024))
    assert "no read in flight" in env.errors[-1]


def test_chunk_with_valid_data_but_wrong_media():
    env = AnfEnv(FakeDut())
    data = refmodel.make_write_data(9, 300, env.rng)
    program_slot(env, die=0, block=2, wordline=0, lpn=300, data=refmodel.make_write_data(8, 300, env.rng))
    read = refmodel.Command(refmodel.READ, lpn=300)
    env.take_buffer(read)
    deliver(env, read.addr, data[:1024])
    assert env.errors and "matches no tag CRC" in env.errors[0]


def test_channel_table_and_fresh_lpns():
    env = AnfEnv(FakeDut(), capacity=64)
    table = env.channel_table()
    assert len(table) == 64 and table[7] == env.vendor.level_confirm
    assert table[16 + 16 * 2 + 0] == 0xF8F8F8F8
    first = env.fresh_lpns(40)
    second = env.fresh_lpns(24)
    assert not set(first) & set(second) and max(first + second) < 64
