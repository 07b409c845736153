"""Checks of the min-sum model and its schedule tables, no simulator needed."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "models"))

import ldpc_enc  # noqa: E402
import ldpc_matrix as lm  # noqa: E402
import ldpc_ms  # noqa: E402

TABLE = [25, 6, 0, 0, 0, -6, 0, -25, 18, -18]


def test_package_matches_model(tmp_path):
    target = tmp_path / "anf_ms_pkg.sv"
    ldpc_ms.write_package(target)
    with open(os.path.join(ROOT, "rtl", "anf_ms_pkg.sv")) as committed:
        assert target.read_text() == committed.read(), "rtl/anf_ms_pkg.sv is stale, rerun dv/models/ldpc_ms.py"
    print(f"schedule: {ldpc_ms.cycles_per_iteration()} cycles per iteration, gaps {ldpc_ms.GAPS}")


def test_schedule_covers_every_circulant():
    for layer in range(lm.ROWS):
        pairs = ldpc_ms.PAIRS[layer]
        columns = sorted(c for pair in pairs for c in pair if c >= 0)
        assert columns == [c for c in range(lm.COLUMNS) if lm.BASE[layer][c] >= 0]
        assert all(even < 0 or even % 2 == 0 for even, _ in pairs)
        assert all(odd < 0 or odd % 2 == 1 for _, odd in pairs)
        assert len(pairs) <= ldpc_ms.PAIR_SLOTS
    print("schedule: every circulant read once per layer, even columns in slot 0")


def test_read_after_write_lag():
    """Every shared column is read by the next layer after its write back."""
    for layer in range(lm.ROWS):
        after = (layer + 1) % lm.ROWS
        count = len(ldpc_ms.PAIRS[layer])
        written = {c: count + ldpc_ms.WRITE_LAG - 1 + t
                   for t, pair in enumerate(ldpc_ms.PAIRS[layer]) for c in pair if c >= 0}
        for t, pair in enumerate(ldpc_ms.PAIRS[after]):
            for c in pair:
                if c in written:
                    assert ldpc_ms.GAPS[layer] + t > written[c], f"layer {after} reads column {c} too early"
    print("schedule: no read before the write of the layer before")


def test_clean_codewords():
    rng = np.random.default_rng(4)
    words = np.stack([ldpc_enc.encode(rng.integers(0, 2, ldpc_enc.INFO_BITS, dtype=np.uint8)) for _ in range(4)])
    for level3 in (False, True):
        result = ldpc_ms.decode(words, words, words, level3, TABLE, 1, 20)
        assert result.converged.all() and (result.iterations == 1).all() and (result.errors == 0).all()
        assert (result.bits == words).all()
    print("model: clean codewords converge in one iteration at both levels")


def test_order_does_not_change_decisions():
    rng = np.random.default_rng(5)
    words = np.stack([ldpc_enc.encode(rng.integers(0, 2, ldpc_enc.INFO_BITS, dtype=np.uint8)) for _ in range(60)])
    hard = words ^ (rng.random(words.shape) < 0.005).astype(np.uint8)
    searched = ldpc_ms.decode(hard, None, None, False, TABLE, 2, 20)
    saved = ldpc_ms.PAIRS, ldpc_ms.EDGES
    try:
        even = [[c for c in range(0, lm.COLUMNS, 2) if lm.BASE[r][c] >= 0] for r in range(lm.ROWS)]
        odd = [[c for c in range(1, lm.COLUMNS, 2) if lm.BASE[r][c] >= 0] for r in range(lm.ROWS)]
        ldpc_ms.PAIRS = [ldpc_ms.layer_pairs(r, even, odd) for r in range(lm.ROWS)]
        ldpc_ms.EDGES = ldpc_ms._edge_positions()
        ascending = ldpc_ms.decode(hard, None, None, False, TABLE, 2, 20)
    finally:
        ldpc_ms.PAIRS, ldpc_ms.EDGES = saved
    assert (searched.bits == ascending.bits).all()
    assert (searched.iterations == ascending.iterations).all()
    assert (searched.converged == ascending.converged).all()
    print(f"model: column order leaves decisions unchanged, {int(searched.converged.sum())} of 60 converged")
