import galois
import numpy as np
import pytest

from acfmodel import bits, codes, encoder

CODE_IDS = sorted(codes.CODES)


def shortenings(code):
    return [0, 1, 7, code.k - 2 if (code.k - 2) % 2 else code.k - 3, code.k - 1]


@pytest.mark.parametrize("code_id", CODE_IDS)
def test_codewords_have_zero_syndrome(code_id):
    code = codes.CODES[code_id]
    rng = np.random.default_rng(100 + code_id)
    for shortening in shortenings(code):
        info = rng.integers(0, 2, (20, code.k - shortening), dtype=np.uint8)
        words = encoder.encode_batch(code_id, shortening, info)
        assert words.shape == (20, code.n - shortening)
        assert np.array_equal(words[:, : code.k - shortening], info)
        for word in words:
            assert encoder.syndrome_is_zero(code_id, shortening, word)
            position = rng.integers(0, len(word))
            damaged = word.copy()
            damaged[position] ^= 1
            assert not encoder.syndrome_is_zero(code_id, shortening, damaged)


@pytest.mark.parametrize("code_id", CODE_IDS)
def test_parity_matches_galois_division(code_id):
    code = codes.CODES[code_id]
    rng = np.random.default_rng(200 + code_id)
    g = galois.Poly(code.gen_poly[::-1], field=galois.GF2)
    for shortening in (0, 5, code.k - 1):
        info = rng.integers(0, 2, code.k - shortening, dtype=np.uint8)
        word = encoder.encode(code_id, shortening, info)
        # Wire bit 0 is the highest degree, which is galois's coefficient order
        info_poly = galois.Poly(info.tolist(), field=galois.GF2)
        parity_poly = (info_poly * galois.Poly.Degrees([code.n - code.k], field=galois.GF2)) % g
        expected = np.zeros(code.n - code.k, dtype=np.uint8)
        coeffs = np.asarray(parity_poly.coeffs, dtype=np.uint8)
        expected[len(expected) - len(coeffs) :] = coeffs
        assert np.array_equal(word[code.k - shortening :], expected)


def test_pack_unpack_lsb_first():
    word = np.zeros(40, dtype=np.uint8)
    word[0] = 1
    word[33] = 1
    assert bits.pack(word) == [0x1, 0x2]
    rng = np.random.default_rng(3)
    for length in (1, 31, 32, 33, 211, 1023):
        values = rng.integers(0, 2, length, dtype=np.uint8)
        words = bits.pack(values)
        assert len(words) == (length + 31) // 32
        assert words[-1] >> (length - 32 * (len(words) - 1)) == 0
        assert np.array_equal(bits.unpack(words, length), values)


def test_wire_order_is_highest_degree_first():
    code = codes.CODES[0]
    by_degree = np.zeros(code.n, dtype=np.uint8)
    by_degree[code.n - 1 - 4] = 1
    wire = bits.degree_to_wire(by_degree, code.n, 4)
    assert wire[0] == 1 and wire.sum() == 1
    assert np.array_equal(bits.wire_to_degree(wire, code.n, 4), by_degree)
