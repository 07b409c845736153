"""Bit-exact model of the anf_bf level-1 decoder."""

import numpy as np

try:
    from . import ldpc_matrix as lm
except ImportError:
    import ldpc_matrix as lm

Z = lm.CIRCULANT
GROUP_COLUMNS = 8
GROUPS = lm.COLUMNS // GROUP_COLUMNS
MAX_ITERATIONS = lm.MAX_ITERATIONS
PIPELINE = 3
STATUS_OK, STATUS_FAIL, STATUS_CRC, STATUS_TAG = 0, 1, 2, 3


def _update(syndrome, flips, group):
    for k in range(GROUP_COLUMNS):
        c = group * GROUP_COLUMNS + k
        column = flips[k]
        if not column.any():
            continue
        for r in range(lm.ROWS):
            s = lm.BASE[r][c]
            if s >= 0:
                syndrome[r] ^= np.roll(column, -s)


def _decide(syndrome, flipped, group, iteration):
    flips = np.zeros((GROUP_COLUMNS, Z), dtype=np.uint8)
    table = lm.THRESHOLD[iteration]
    for k in range(GROUP_COLUMNS):
        c = group * GROUP_COLUMNS + k
        energy = flipped[k].astype(np.int32)
        for r in range(lm.ROWS):
            s = lm.BASE[r][c]
            if s >= 0:
                energy += np.roll(syndrome[r], s)
        flips[k] = energy >= table[c]
    return flips


class Result:
    def __init__(self, converged, iterations, cycles, errors, word):
        self.converged = converged
        self.iterations = iterations
        self.cycles = cycles
        self.errors = errors
        self.word = word

    def __repr__(self):
        return (f"Result(converged={self.converged}, iterations={self.iterations}, "
                f"cycles={self.cycles}, errors={self.errors})")


def verdict(converged, parity, crc_match, tag_match):
    """Decoder status of a finished decode (0 OK, 1 FAIL, 2 CRC, 3 TAG).

    A data codeword whose CRC-32 and tag match is delivered even when the decode
    stopped at its iteration limit. A parity codeword has no tag, so it is only
    delivered on a zero syndrome.
    """
    if parity:
        return STATUS_OK if converged else STATUS_FAIL
    if not crc_match:
        return STATUS_CRC if converged else STATUS_FAIL
    if not tag_match:
        return STATUS_TAG if converged else STATUS_FAIL
    return STATUS_OK


def iteration_limit(setting):
    """Iteration budget from the policy field (0 or above 16 means 16)."""
    return MAX_ITERATIONS if setting == 0 or setting > MAX_ITERATIONS else setting


def decode(raw, max_iterations=MAX_ITERATIONS):
    """Decode raw hard bits. `cycles` is the decision cycle at which it stopped."""
    raw = np.asarray(raw, dtype=np.uint8).reshape(lm.COLUMNS, Z)
    syndrome = np.zeros((lm.ROWS, Z), dtype=np.uint8)
    for g in range(GROUPS):
        _update(syndrome, raw[g * GROUP_COLUMNS:(g + 1) * GROUP_COLUMNS], g)

    decisions = max_iterations * GROUPS
    flipped = np.zeros((lm.COLUMNS, Z), dtype=np.uint8)
    history = {}
    empty = np.zeros((GROUP_COLUMNS, Z), dtype=np.uint8)

    for t in range(decisions + PIPELINE):
        # Apply the update decided three cycles ago
        old = history.pop(t - PIPELINE, None)
        if old is not None:
            _update(syndrome, old[1], old[0])

        # Stop on a zero syndrome with nothing in flight
        pending = any(history[u][1].any() for u in (t - 1, t - 2) if u in history)
        if not syndrome.any() and not pending:
            iterations = min(max_iterations, -(-t // GROUPS))
            word = (raw ^ flipped).reshape(-1)
            return Result(True, iterations, t, int(flipped.sum()), word)
        if t >= decisions:
            history[t] = (0, empty)
            continue

        # Decide one group with the threshold of this iteration. The syndrome
        # still lacks the flips of the two decisions before, which are in the
        # three-stage update pipeline.
        group = t % GROUPS
        span = slice(group * GROUP_COLUMNS, (group + 1) * GROUP_COLUMNS)
        flips = _decide(syndrome, flipped[span], group, t // GROUPS)
        flipped[span] ^= flips
        history[t] = (group, flips)

    word = (raw ^ flipped).reshape(-1)
    return Result(False, max_iterations, decisions + PIPELINE - 1, int(flipped.sum()), word)
