"""QC-LDPC encoder, tag layout and syndrome of the Arezzo-NFC code."""

import zlib

import numpy as np

try:
    from . import ldpc_matrix as lm
    from . import randomizer
except ImportError:
    import ldpc_matrix as lm
    import randomizer

Z = lm.CIRCULANT
INFO_BITS = lm.INFO_COLUMNS * Z
CODEWORD_BITS = lm.COLUMNS * Z
USER_BYTES = 1024
TAG_BYTES = 16


def rotate_down(vector, shift):
    """Circulant product P^s x: out[i] = x[(i + s) mod Z]."""
    return np.roll(vector, -shift)


def make_tag(user, lpn, index, sequence):
    """Return the 16 tag bytes: LPN, index and sequence, CRC-32."""
    head = (lpn & 0xFFFFFFFF).to_bytes(4, "little")
    head += ((index & 0x3) | ((sequence & ((1 << 62) - 1)) << 2)).to_bytes(8, "little")
    crc = zlib.crc32(bytes(user) + head)
    return head + crc.to_bytes(4, "little")


def parse_tag(tag):
    lpn = int.from_bytes(tag[0:4], "little")
    word = int.from_bytes(tag[4:12], "little")
    crc = int.from_bytes(tag[12:16], "little")
    return lpn, word & 0x3, word >> 2, crc


def info_bits(user, tag):
    data = np.frombuffer(bytes(user) + bytes(tag), dtype=np.uint8)
    return np.unpackbits(data, bitorder="little")


def parity(info):
    """Parity circulants of an 8,320-bit information vector by accumulation."""
    info = np.asarray(info, dtype=np.uint8).reshape(lm.INFO_COLUMNS, Z)
    partial = np.zeros((lm.ROWS, Z), dtype=np.uint8)
    for c in range(lm.INFO_COLUMNS):
        for r in range(lm.ROWS):
            s = lm.BASE[r][c]
            if s >= 0:
                partial[r] ^= rotate_down(info[c], s)
    first = lm.INFO_COLUMNS
    p = [np.bitwise_xor.reduce(partial, axis=0)]
    for r in range(lm.ROWS - 1):
        nxt = partial[r] ^ p[r] if r > 0 else partial[r].copy()
        s = lm.BASE[r][first]
        if s >= 0:
            nxt ^= rotate_down(p[0], s)
        p.append(nxt)
    return np.concatenate(p)


def encode(info):
    info = np.asarray(info, dtype=np.uint8)
    return np.concatenate([info, parity(info)])


def syndrome(word):
    word = np.asarray(word, dtype=np.uint8).reshape(lm.COLUMNS, Z)
    result = np.zeros((lm.ROWS, Z), dtype=np.uint8)
    for c in range(lm.COLUMNS):
        for r in range(lm.ROWS):
            s = lm.BASE[r][c]
            if s >= 0:
                result[r] ^= rotate_down(word[c], s)
    return result


def build_codeword(user, lpn, index, sequence, start):
    """Full write path of one codeword: tag, CRC, randomizer, encoder."""
    tag = make_tag(user, lpn, index, sequence)
    plain = info_bits(user, tag)
    return encode(randomizer.apply(plain, start)), plain
