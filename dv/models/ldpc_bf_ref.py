"""Reference flooding bit-flipping decoder in NumPy (independent of the RTL schedule)."""

import numpy as np

try:
    from . import ldpc_matrix as lm
except ImportError:
    import ldpc_matrix as lm

Z = lm.CIRCULANT


def edges():
    """Return (check index, bit index) arrays of the expanded parity-check matrix."""
    checks = []
    bits = []
    i = np.arange(Z)
    for r in range(lm.ROWS):
        for c in range(lm.COLUMNS):
            s = lm.BASE[r][c]
            if s >= 0:
                checks.append(r * Z + i)
                bits.append(c * Z + (i + s) % Z)
    return np.concatenate(checks), np.concatenate(bits)


CHECKS, BITS = edges()
WEIGHT = np.bincount(BITS, minlength=lm.COLUMNS * Z)
THRESHOLD = np.repeat(np.asarray(lm.THRESHOLD), Z, axis=1)


def syndrome(word):
    return np.bincount(CHECKS, weights=word[BITS], minlength=lm.ROWS * Z).astype(np.int64) & 1


def decode(raw, max_iterations=16):
    """Flood all bits each iteration on the exact syndrome, same flip rule as anf_bf."""
    received = np.asarray(raw, dtype=np.float64)
    word = received.copy()
    for iteration in range(max_iterations + 1):
        s = syndrome(word.astype(np.int64))
        if not s.any():
            return True, iteration, word.astype(np.uint8)
        if iteration == max_iterations:
            break
        unsat = np.bincount(BITS, weights=s[CHECKS].astype(np.float64), minlength=word.size)
        energy = unsat + (word != received)
        flips = energy >= THRESHOLD[iteration % len(THRESHOLD)]
        word = np.where(flips, 1.0 - word, word)
    return False, max_iterations, word.astype(np.uint8)
