"""Checks of the LDPC models and generated tables, no simulator needed."""

import os
import sys
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "models"))
sys.path.insert(0, os.path.join(ROOT, "scripts"))

import crc  # noqa: E402
import gen_ldpc  # noqa: E402
import ldpc_bf  # noqa: E402
import ldpc_bf_ref  # noqa: E402
import ldpc_enc  # noqa: E402
import ldpc_matrix  # noqa: E402
import randomizer  # noqa: E402


def test_crc_matches_zlib():
    rng = np.random.default_rng(1)
    for length in (0, 1, 12, 1036, 1040):
        data = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        assert crc.crc32_bytes(data) == zlib.crc32(data)
    print("crc: bit-serial CRC-32 equals zlib")


def test_crc_tables():
    """The 256-bit step matrices give the bit-serial CRC."""
    rng = np.random.default_rng(2)
    state_rows, data_rows = gen_ldpc.crc_step_matrix(256)
    for _ in range(8):
        state = int(rng.integers(0, 1 << 32))
        data = int.from_bytes(rng.integers(0, 256, 32, dtype=np.uint8).tobytes(), "little")
        serial = state
        for i in range(256):
            fb = (serial ^ (data >> i)) & 1
            serial = (serial >> 1) ^ (crc.POLY if fb else 0)
        table = 0
        for i in range(32):
            bit = bin(state_rows[i] & state).count("1") + bin(data_rows[i] & data).count("1")
            table |= (bit & 1) << i
        assert table == serial
    print("crc: table step equals the serial step")


def test_matrix_matches_generator():
    base = gen_ldpc.build_base(gen_ldpc.SEED)
    assert base == ldpc_matrix.BASE, "dv/models/ldpc_matrix.py is stale, rerun scripts/gen_ldpc.py"
    assert gen_ldpc.four_cycles(base) == 0
    assert gen_ldpc.check_encodable(base)
    print("matrix: table is current, girth at least 6, dual-diagonal parity")


def test_randomizer_tables():
    """Jump and output matrices reproduce the bit-serial LFSR."""
    start = randomizer.seed(5, 1000, 777, 1, 9)
    serial = randomizer.sequence(start, 2048)
    jump_1024, output = gen_ldpc.lfsr_matrices(1024)
    jump_256, _ = gen_ldpc.lfsr_matrices(256)

    def apply(rows, vector):
        return sum((bin(row & vector).count("1") & 1) << i for i, row in enumerate(rows))

    state = apply(jump_1024, start)
    for beat in range(8):
        mask = apply(output[:256], state)
        assert mask == crc.bits_to_int(serial[256 * beat:256 * (beat + 1)]), f"beat {beat}"
        state = apply(jump_256, state)
    print("randomizer: 256-bit table steps equal the serial LFSR")


def test_encoder_and_decoders():
    rng = np.random.default_rng(3)
    for n in range(6):
        user = rng.integers(0, 256, 1024, dtype=np.uint8).tobytes()
        word, plain = ldpc_enc.build_codeword(user, n, n & 3, n, randomizer.seed(n, n, n, 0, n))
        assert not ldpc_enc.syndrome(word).any()
        data = crc.bits_to_bytes(plain)
        lpn, index, seq, tag_crc = ldpc_enc.parse_tag(data[1024:1040])
        assert (lpn, index, seq) == (n, n & 3, n)
        assert zlib.crc32(data[:1036]) == tag_crc
        raw = word ^ (rng.random(word.size) < 0.001).astype(np.uint8)
        result = ldpc_bf.decode(raw)
        assert result.converged and (result.word == word).all()
        converged, _, flooded = ldpc_bf_ref.decode(raw)
        assert converged and (flooded == word).all()
    print("codec: codewords have zero syndrome, both decoders correct 0.1% raw errors")
