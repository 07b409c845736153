"""Tag extraction from stored codewords, with zlib's CRC-32"""

import struct
import zlib
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import onfi

INFO_BITS = 8320
INFO_BYTES = INFO_BITS // 8
USER_BYTES = 1024
SKIP = 1024
LPN_PAD = 0xFFFFFFFF


@lru_cache(maxsize=1)
def seed_columns():
    """Randomizer output per seed bit, packed. The LFSR is linear, so the output of
    any seed is the XOR of the columns of its set bits."""
    state = [1 << bit for bit in range(64)]
    for step in range(SKIP + INFO_BITS - 64):
        state.append(state[step] ^ state[step + 1] ^ state[step + 3] ^ state[step + 4])
    rows = state[SKIP:SKIP + INFO_BITS]
    columns = np.zeros((64, INFO_BYTES), dtype=np.uint8)
    for bit in range(64):
        stream = np.array([mask >> bit & 1 for mask in rows], dtype=np.uint8)
        columns[bit] = np.packbits(stream, bitorder="little")
    return columns


def seed(die, block, page, plane, codeword):
    return die | block << 6 | page << 18 | plane << 29 | codeword << 30 | 1 << 63


@lru_cache(maxsize=4096)
def sequence_bytes(value):
    columns = seed_columns()
    result = np.zeros(INFO_BYTES, dtype=np.uint8)
    for bit in range(64):
        if value >> bit & 1:
            result ^= columns[bit]
    return result.tobytes()


@dataclass
class Tag:
    lpn: int
    cw_index: int
    sequence: int
    crc: int
    crc_ok: bool
    user: bytes


def derandomize(info, seed_value):
    mask = np.frombuffer(sequence_bytes(seed_value), dtype=np.uint8)
    return (np.frombuffer(info, dtype=np.uint8) ^ mask).tobytes()


def read_tag(page_data, die, block, page, plane, position):
    """Decode the information of codeword `position` (0-15) of a stored page."""
    start = position * onfi.CW_BYTES
    info = derandomize(page_data[start:start + INFO_BYTES], seed(die, block, page, plane, position))
    user = info[:USER_BYTES]
    tag = info[USER_BYTES:]
    lpn, index_seq, crc = struct.unpack("<IQI", tag)
    return Tag(lpn=lpn, cw_index=index_seq & 3, sequence=index_seq >> 2, crc=crc,
               crc_ok=zlib.crc32(user + tag[:12]) == crc, user=user)


def make_info(user, lpn, cw_index, sequence):
    """Plain information of one codeword, for self-tests."""
    head = struct.pack("<IQ", lpn, cw_index | sequence << 2)
    return user + head + struct.pack("<I", zlib.crc32(user + head))


def randomize(info, seed_value):
    return derandomize(info, seed_value)
