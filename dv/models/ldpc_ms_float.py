"""Floating-point layered offset min-sum decoder"""

import numpy as np

try:
    from . import ldpc_matrix as lm
    from . import channel
except ImportError:
    import ldpc_matrix as lm
    import channel

Z = lm.CIRCULANT
CODEWORD_BITS = lm.COLUMNS * Z
INFO_BITS = lm.INFO_COLUMNS * Z
MAX_ITERATIONS = 20
DEFAULT_OFFSET = 1.0


def _layer_positions():
    """Codeword position read by check i of each layer, one row per nonzero circulant.
    Check i of layer r sees bit (i + s) mod 128 of column c for a shift s."""
    offsets = np.arange(Z)
    layers = []
    for r in range(lm.ROWS):
        rows = [c * Z + (offsets + s) % Z for c, s in enumerate(lm.BASE[r]) if s >= 0]
        layers.append(np.array(rows, dtype=np.int64))
    return layers


LAYERS = _layer_positions()


class Result:
    def __init__(self, bits, converged, iterations, errors):
        self.bits = bits
        self.converged = converged
        self.iterations = iterations
        self.errors = errors

    def __repr__(self):
        return (f"Result(frames={len(self.converged)}, converged={int(self.converged.sum())}, "
                f"mean iterations={self.iterations.mean():.2f})")


def syndrome_zero(decisions):
    """True for every frame of a batch whose hard decisions satisfy every check."""
    ok = np.ones(decisions.shape[0], dtype=bool)
    for positions in LAYERS:
        parity = np.bitwise_xor.reduce(decisions[:, positions], axis=1)
        ok &= ~parity.any(axis=1)
    return ok


def _check_update(incoming, offset):
    """Offset min-sum check messages of one layer. incoming is (frames, degree, 128)."""
    magnitude = np.abs(incoming)
    negative = incoming < 0
    parity = np.logical_xor.reduce(negative, axis=1)

    # Find the two smallest magnitudes per check
    order = np.argpartition(magnitude, 1, axis=1)
    smallest = np.take_along_axis(magnitude, order[:, :1], axis=1)
    second = np.take_along_axis(magnitude, order[:, 1:2], axis=1)
    position = np.arange(magnitude.shape[1])[None, :, None]
    chosen = np.where(position == order[:, :1], second, smallest)

    outgoing = np.maximum(chosen - offset, 0.0)
    sign_negative = negative ^ parity[:, None, :]
    return np.where(sign_negative, -outgoing, outgoing)


def decode_llr(llr, offset=DEFAULT_OFFSET, max_iterations=MAX_ITERATIONS):
    """Decode a batch of channel LLRs (frames x 9,216, positive for a 0 bit).

    Layers 0 to 6 are processed in order within an iteration, each one reading the
    posteriors written by the layer before. A frame stops after the first iteration
    that leaves a zero syndrome, and a frame whose input already has one reports 0.
    """
    llr = np.atleast_2d(np.asarray(llr, dtype=np.float64))
    frames = llr.shape[0]
    hard = (llr < 0).astype(np.uint8)
    posterior = llr.copy()
    messages = [np.zeros((frames, len(positions), Z)) for positions in LAYERS]
    converged = syndrome_zero(hard)
    iterations = np.zeros(frames, dtype=np.int64)
    active = np.flatnonzero(~converged)

    for iteration in range(1, max_iterations + 1):
        if active.size == 0:
            break
        state = posterior[active]
        for layer, positions in enumerate(LAYERS):
            incoming = state[:, positions] - messages[layer][active]
            outgoing = _check_update(incoming, offset)
            messages[layer][active] = outgoing
            state[:, positions] = incoming + outgoing
        posterior[active] = state

        # Stop the frames whose decisions now check
        done = syndrome_zero((state < 0).astype(np.uint8))
        iterations[active] = iteration
        converged[active[done]] = True
        active = active[~done]

    bits = (posterior < 0).astype(np.uint8)
    errors = (bits != hard).sum(axis=1)
    return Result(bits, converged, iterations, errors)


def decode(hard, strobe_low, strobe_high, level3, llr_table, offset=DEFAULT_OFFSET,
           max_iterations=MAX_ITERATIONS):
    """Decode read bits through an LLR table of 10 entries kept in floating point."""
    llr = channel.channel_llrs(hard, strobe_low, strobe_high, level3, llr_table)
    return decode_llr(llr, offset, max_iterations)
