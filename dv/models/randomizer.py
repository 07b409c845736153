"""Data randomizer: a 64-bit Fibonacci LFSR keyed by the codeword's address."""

import numpy as np

try:
    from . import ldpc_matrix as lm
except ImportError:
    import ldpc_matrix as lm

INFO_BITS = lm.INFO_COLUMNS * lm.CIRCULANT
MARKER = 1 << 63


def seed(die, block, page, plane, codeword):
    """Pack the address fields into the LFSR start state (never zero)."""
    value = die & 0x3F
    value |= (block & 0xFFF) << 6
    value |= (page & 0x7FF) << 18
    value |= (plane & 0x1) << 29
    value |= (codeword & 0xF) << 30
    return value | MARKER


def sequence(start, length=INFO_BITS):
    """Return `length` randomizer bits, skipping the first RANDOMIZER_SKIP steps."""
    total = lm.RANDOMIZER_SKIP + length
    bits = np.zeros(total, dtype=np.uint8)
    for i in range(lm.LFSR_WIDTH):
        bits[i] = (start >> i) & 1
    t0, t1, t2, t3 = lm.LFSR_TAPS
    for n in range(total - lm.LFSR_WIDTH):
        bits[n + lm.LFSR_WIDTH] = bits[n + t0] ^ bits[n + t1] ^ bits[n + t2] ^ bits[n + t3]
    return bits[lm.RANDOMIZER_SKIP:]


def apply(info_bits, start):
    """Randomize or de-randomize the 8,320 information bits."""
    info = np.asarray(info_bits, dtype=np.uint8)
    return info ^ sequence(start, len(info))
