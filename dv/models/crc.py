"""CRC-32 in the zlib convention, bit-serial over a bit vector."""

import numpy as np

POLY = 0xEDB88320


def crc32_bits(bits, crc=0):
    """CRC-32 of a bit vector whose bit 0 is the least significant bit of byte 0."""
    state = crc ^ 0xFFFFFFFF
    for bit in np.asarray(bits, dtype=np.uint8).tolist():
        feedback = (state ^ bit) & 1
        state = (state >> 1) ^ (POLY if feedback else 0)
    return state ^ 0xFFFFFFFF


def crc32_bytes(data, crc=0):
    """CRC-32 of a byte string through the bit-serial path."""
    return crc32_bits(bytes_to_bits(data), crc)


def bytes_to_bits(data):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes()


def bits_to_int(bits):
    return int.from_bytes(bits_to_bytes(bits), "little")


def int_to_bits(value, width):
    raw = int(value).to_bytes((width + 7) // 8, "little")
    return bytes_to_bits(raw)[:width].copy()
