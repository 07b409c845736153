"""Stimulus helpers shared by the level-1 decoder tests."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", "models")))

import crc  # noqa: E402
import ldpc_bf  # noqa: E402
import ldpc_enc  # noqa: E402
import randomizer  # noqa: E402

GROUP_BITS = 1024
GROUPS = 9


def make_ppa(block, page, plane, slot, die):
    return (block << 20) | (page << 9) | (plane << 8) | (slot << 6) | die


def split_ppa(ppa):
    return {
        "block": (ppa >> 20) & 0xFFF,
        "page": (ppa >> 9) & 0x7FF,
        "plane": (ppa >> 8) & 1,
        "slot": (ppa >> 6) & 3,
        "die": ppa & 0x3F,
    }


def codeword_seed(ppa, cw_index):
    f = split_ppa(ppa)
    return randomizer.seed(f["die"], f["block"], f["page"], f["plane"], f["slot"] * 4 + cw_index)


def make_codeword(rng, ppa, cw_index, lpn, sequence):
    """Encode random user data for one address, return (codeword bits, plain info bits)."""
    user = rng.integers(0, 256, 1024, dtype=np.uint8).tobytes()
    return ldpc_enc.build_codeword(user, lpn, cw_index, sequence, codeword_seed(ppa, cw_index))


def add_errors(rng, word, rate):
    return word ^ (rng.random(word.size) < rate).astype(np.uint8)


def groups_of(word):
    return [crc.bits_to_int(word[g * GROUP_BITS:(g + 1) * GROUP_BITS]) for g in range(GROUPS)]


def beats_of(word, width=32):
    return [crc.bits_to_int(word[i:i + width]) for i in range(0, word.size, width)]
