"""Channel and floating-point min-sum model checks without a simulator"""

import logging

import numpy as np

from dv.models import channel, ldpc_enc, ldpc_ms, ldpc_ms_float

LOG = logging.getLogger("decoder_models")


def codewords(count, seed):
    rng = np.random.default_rng(seed)
    return np.array([ldpc_enc.encode(rng.integers(0, 2, ldpc_enc.INFO_BITS, dtype=np.uint8))
                     for _ in range(count)])


def test_tables():
    sigma = channel.sigma_for_crossover(0.01)
    assert abs(channel.tv_hard_crossover(sigma) - 0.01) < 1e-9
    table = channel.tv_table(sigma)
    LOG.info("sigma %.4f: table %s", sigma, channel.quantize(table))
    assert abs(table[8] - channel.UNITS_PER_NAT * np.log(0.99 / 0.01)) < 1e-9
    for low, high in ((0, 7), (1, 5), (8, 9)):
        assert abs(table[low] + table[high]) < 1e-9, "table not symmetric"
    assert table[0] > table[8] > table[1] > 0
    assert [table[index] for index in (2, 3, 4, 6)] == [0.0] * 4
    assert channel.quantize(channel.bsc_table(0.003))[8:] == [23, -23]
    assert channel.quantize([40.0, -33.2, 2.4]) == [31, -31, 2]
    assert channel.table_words([-1, 31, -31]) == [63, 31, 33]


def test_bsc_rate():
    rng = np.random.default_rng(1)
    flipped = channel.bsc_flip(np.zeros((20, 9216), dtype=np.uint8), 0.004, rng)
    assert 0.0035 < flipped.mean() < 0.0045


def test_float_decoder_corrects():
    words = codewords(12, seed=2)
    assert ldpc_ms_float.syndrome_zero(words).all()
    clean = ldpc_ms_float.decode(words, None, None, False, channel.bsc_table(0.003))
    assert clean.converged.all() and (clean.iterations == 0).all()

    rng = np.random.default_rng(3)
    hard = words.copy()
    for row in hard:
        row[rng.choice(row.size, 6, replace=False)] ^= 1
    result = ldpc_ms_float.decode(hard, None, None, False, channel.bsc_table(0.003))
    LOG.info("6 errors per codeword: %s", result)
    assert result.converged.all() and (result.bits == words).all()
    assert (result.errors == 6).all()


def test_float_against_fixed_on_soft_reads():
    """Both models decode all but at most one codeword of a mild threshold-voltage channel."""
    words = codewords(40, seed=4)
    rng = np.random.default_rng(5)
    sigma = 0.42
    hard, lower, upper = channel.tv_reads(channel.cell_voltages(words, sigma, rng))
    table = channel.quantize(channel.tv_table(sigma))
    floating = ldpc_ms_float.decode(hard, lower, upper, True, table)
    fixed = ldpc_ms.decode(hard, lower, upper, True, table, 1, 20)
    good_float = floating.converged & (floating.bits == words).all(axis=1)
    good_fixed = fixed.converged & (fixed.bits == words).all(axis=1)
    LOG.info("float %d and fixed %d of %d codewords decoded", good_float.sum(), good_fixed.sum(), len(words))
    assert good_float.sum() >= len(words) - 1 and good_fixed.sum() >= len(words) - 1
