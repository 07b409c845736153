#!/usr/bin/env python3
"""Frame error rate of the fixed-point min-sum decoder against the float model"""

import argparse
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel
import ldpc_enc
import ldpc_ms
import ldpc_ms_float

TARGET_FER = 0.01
RATIO_LIMIT = 1.5
# MS_OFFSET that goes with the table scale of channel.UNITS_PER_NAT
OFFSET = 2
MAX_ITERATIONS = 20
CHUNK = 500
SEARCH_STEPS = 7

# Bracket of each channel point: BSC crossover, threshold-voltage sigma
BRACKETS = {2: (0.0005, 0.004), 3: (0.35, 0.60)}
POINT_NAMES = {2: "crossover", 3: "sigma"}


def log(text):
    print(text, flush=True)


def encode_batch(count, rng):
    started = time.time()
    words = np.empty((count, ldpc_enc.CODEWORD_BITS), dtype=np.uint8)
    for index in range(count):
        words[index] = ldpc_enc.encode(rng.integers(0, 2, ldpc_enc.INFO_BITS, dtype=np.uint8))
        if (index + 1) % 2000 == 0:
            log(f"  encoded {index + 1} codewords")
    log(f"  {count} codewords in {time.time() - started:.0f} s")
    return words


def read_channel(level, point, words, rng):
    """Read bits and the table before rounding for one channel point."""
    if level == 2:
        return channel.bsc_flip(words, point, rng), None, None, channel.bsc_table(point)
    hard, lower, upper = channel.tv_reads(channel.cell_voltages(words, point, rng))
    return hard, lower, upper, channel.tv_table(point)


def frame_errors(result, words):
    good = result.converged & (result.bits == words).all(axis=1)
    wrong = result.converged & ~good
    return int((~good).sum()), int(wrong.sum())


def float_decode(level, reads, words):
    hard, lower, upper, table = reads
    failures = 0
    miscorrected = 0
    for start in range(0, len(words), CHUNK):
        span = slice(start, start + CHUNK)
        result = ldpc_ms_float.decode(hard[span], None if lower is None else lower[span],
                                      None if upper is None else upper[span], level == 3, table,
                                      float(OFFSET), MAX_ITERATIONS)
        counts = frame_errors(result, words[span])
        failures += counts[0]
        miscorrected += counts[1]
    return failures, miscorrected


def fixed_decode(level, reads, words):
    hard, lower, upper, table = reads
    words_table = channel.table_words(table)
    failures = 0
    miscorrected = 0
    for start in range(0, len(words), CHUNK):
        span = slice(start, start + CHUNK)
        result = ldpc_ms.decode(hard[span], None if lower is None else lower[span],
                                None if upper is None else upper[span], level == 3, words_table,
                                OFFSET, MAX_ITERATIONS)
        counts = frame_errors(result, words[span])
        failures += counts[0]
        miscorrected += counts[1]
    return failures, miscorrected


def search(level, words, rng):
    """Bisect the channel point in log scale for a float frame error rate of 1%."""
    low, high = BRACKETS[level]
    rates = {}
    for step in range(SEARCH_STEPS):
        point = math.sqrt(low * high)
        failures, _ = float_decode(level, read_channel(level, point, words, rng), words)
        rate = failures / len(words)
        rates[point] = rate
        log(f"  search {step + 1}: {POINT_NAMES[level]} {point:.5f}, float FER {rate:.4f}")
        if rate > TARGET_FER:
            high = point
        else:
            low = point
    return math.sqrt(low * high)


def run_level(level, words, search_words, rng):
    log(f"level {level}: searching the {POINT_NAMES[level]} for a float FER of {TARGET_FER:.0%} "
        f"on {len(search_words)} codewords")
    point = search(level, search_words, rng)
    reads = read_channel(level, point, words, rng)
    raw = float((reads[0] != words).mean())
    log(f"level {level}: {POINT_NAMES[level]} {point:.5f}, raw bit error rate {raw:.5f}, "
        f"quantized table {channel.quantize(reads[3])}")

    started = time.time()
    float_failures, float_wrong = float_decode(level, reads, words)
    log(f"  float model: {float_failures} frame errors ({float_wrong} miscorrected) "
        f"in {time.time() - started:.0f} s")
    started = time.time()
    fixed_failures, fixed_wrong = fixed_decode(level, reads, words)
    log(f"  fixed-point model: {fixed_failures} frame errors ({fixed_wrong} miscorrected) "
        f"in {time.time() - started:.0f} s")

    float_rate = float_failures / len(words)
    fixed_rate = fixed_failures / len(words)
    if float_failures:
        ratio = fixed_rate / float_rate
    else:
        ratio = math.inf if fixed_failures else 1.0
    passed = ratio <= RATIO_LIMIT and float_failures > 0
    log(f"level {level}: {POINT_NAMES[level]} {point:.5f}, float FER {float_rate:.4f}, "
        f"fixed FER {fixed_rate:.4f}, ratio {ratio:.3f} (limit {RATIO_LIMIT}) "
        f"{'PASS' if passed else 'FAIL'} over {len(words)} codewords")
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--codewords", type=int, default=10_000)
    parser.add_argument("--search-codewords", type=int, default=2_000)
    parser.add_argument("--levels", type=int, nargs="+", default=[2, 3], choices=[2, 3])
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()

    rng = np.random.default_rng(options.seed)
    log(f"encoding {options.codewords} codewords of random information")
    words = encode_batch(options.codewords, rng)
    search_words = words[:min(options.search_codewords, options.codewords)]
    results = [run_level(level, words, search_words, rng) for level in options.levels]
    return 0 if all(results) else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:
        print(f"fer: {type(error).__name__}: {error}", file=sys.stderr, flush=True)
        sys.exit(2)
