"""Read channels of the level-2 and level-3 decoders"""

import math

import numpy as np

LLR_BITS = 6
LLR_LIMIT = (1 << (LLR_BITS - 1)) - 1
# Leaves headroom below the decoder's 5-bit message magnitude, which a
# table entry at 31 would saturate from the first layer on
UNITS_PER_NAT = 4.0
STROBE_STEP = 0.3
LEVEL = 1.0
SOFT_ENTRIES = 8
HARD_ZERO = 8
HARD_ONE = 9
TABLE_ENTRIES = 10
TINY = 1e-300


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def log_ratio(zero, one):
    """Natural-log likelihood ratio, positive for a 0 bit."""
    return math.log(zero / one)


def to_units(values):
    """Natural-log LLRs in table units."""
    return [UNITS_PER_NAT * value for value in values]


def quantize(values):
    """Round table values to signed 6-bit entries."""
    return [int(max(-LLR_LIMIT, min(LLR_LIMIT, round(value)))) for value in values]


# Binary symmetric channel
def bsc_flip(bits, crossover, rng):
    bits = np.asarray(bits, dtype=np.uint8)
    return bits ^ (rng.random(bits.shape) < crossover).astype(np.uint8)


def bsc_table(crossover):
    """Table in LLR units before rounding: soft entries unused, hard entries 8 and 9."""
    magnitude = log_ratio(1.0 - crossover, crossover)
    return to_units([0.0] * SOFT_ENTRIES + [magnitude, -magnitude])


# Threshold-voltage channel
def soft_index(hard, lower, upper):
    return (np.asarray(hard, dtype=np.int64) << 2) | (np.asarray(lower, dtype=np.int64) << 1) \
        | np.asarray(upper, dtype=np.int64)


def cell_voltages(bits, sigma, rng):
    """A 0 bit is stored at +1, a 1 bit at -1, each with Gaussian noise of sigma."""
    bits = np.asarray(bits, dtype=np.uint8)
    mean = LEVEL - 2.0 * LEVEL * bits.astype(np.float64)
    return mean + sigma * rng.standard_normal(bits.shape)


def compare(voltages, threshold):
    """A cell below the read level conducts and reads 1."""
    return (np.asarray(voltages) < threshold).astype(np.uint8)


def tv_reads(voltages, step=STROBE_STEP, centre=0.0):
    """Hard read at the centre level, strobes one step below and one step above."""
    return compare(voltages, centre), compare(voltages, centre - step), compare(voltages, centre + step)


def tv_region_probabilities(sigma, step=STROBE_STEP):
    """Probability of each soft index for a stored 0 and a stored 1."""
    cuts = [-math.inf, -step, 0.0, step, math.inf]
    # Regions from low to high voltage and the index each one reads
    indices = [0b111, 0b101, 0b001, 0b000]

    def region(mean, low, high):
        upper = 1.0 if low == -math.inf else q_function((low - mean) / sigma)
        lower = 0.0 if high == math.inf else q_function((high - mean) / sigma)
        return upper - lower

    zero = [0.0] * SOFT_ENTRIES
    one = [0.0] * SOFT_ENTRIES
    for k, index in enumerate(indices):
        zero[index] = region(LEVEL, cuts[k], cuts[k + 1])
        one[index] = region(-LEVEL, cuts[k], cuts[k + 1])
    return zero, one


def tv_table(sigma, step=STROBE_STEP):
    """Table in LLR units before rounding. Indices that the three reads cannot give
    (a strobe disagreeing with the order of the levels) get zero."""
    zero, one = tv_region_probabilities(sigma, step)
    soft = []
    for index in range(SOFT_ENTRIES):
        if zero[index] + one[index] == 0.0:
            soft.append(0.0)
        else:
            soft.append(log_ratio(max(zero[index], TINY), max(one[index], TINY)))
    raw = tv_hard_crossover(sigma)
    magnitude = log_ratio(1.0 - raw, raw)
    return to_units(soft + [magnitude, -magnitude])


def tv_hard_crossover(sigma):
    return q_function(LEVEL / sigma)


def sigma_for_crossover(crossover):
    """Noise that gives a hard-read bit error rate of crossover."""
    low, high = 1e-3, 10.0
    for _ in range(100):
        middle = 0.5 * (low + high)
        if tv_hard_crossover(middle) < crossover:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def table_words(table):
    """Quantized entries as the unsigned 6-bit values written through the table window."""
    return [value & ((1 << LLR_BITS) - 1) for value in quantize(table)]


def channel_llrs(hard, lower, upper, level3, table):
    """LLR of every position from the read bits and a 10-entry table (any number type)."""
    table = np.asarray(table, dtype=np.float64)
    hard = np.asarray(hard, dtype=np.int64)
    if level3:
        return table[soft_index(hard, lower, upper)]
    return table[HARD_ZERO + hard]


# Read-level sweep
def sweep_histogram(reads):
    """Bits that differ between the reads at successive offset steps."""
    return [int(np.count_nonzero(np.asarray(reads[k]) != np.asarray(reads[k + 1]))) for k in range(len(reads) - 1)]


def sweep_calibrated_step(reads):
    """Step after the valley of the [1 2 1] filtered histogram, edge bins repeated,
    the lowest bin among equal values. One read gives step 0."""
    if len(reads) < 2:
        return 0
    bins = sweep_histogram(reads)
    padded = [bins[0]] + bins + [bins[-1]]
    filtered = [padded[k] + 2 * padded[k + 1] + padded[k + 2] for k in range(len(bins))]
    valley = min(range(len(bins)), key=lambda k: (filtered[k], k))
    return valley + 1
