import itertools

import numpy as np
import pytest

from acfmodel import checks, codes, encoder, mlgd

CODE_IDS = sorted(codes.CODES)


def random_codewords(code_id, shortening, count, rng):
    code = codes.CODES[code_id]
    info = rng.integers(0, 2, (count, code.k - shortening), dtype=np.uint8)
    return encoder.encode_batch(code_id, shortening, info)


@pytest.mark.parametrize("code_id", CODE_IDS)
@pytest.mark.parametrize("shortening_class", ["none", "odd", "maximum"])
def test_corrects_up_to_half_j1(code_id, shortening_class):
    code = codes.CODES[code_id]
    shortening = {"none": 0, "odd": 13, "maximum": code.k - 1}[shortening_class]
    rng = np.random.default_rng(code_id * 10 + len(shortening_class))
    samples = 60
    for weight in range(1, code.j1 // 2 + 1):
        words = random_codewords(code_id, shortening, samples, rng)
        errors = np.zeros_like(words)
        for row in errors:
            row[rng.choice(code.n - shortening, weight, replace=False)] = 1
        decoded, flips = mlgd.decode_batch(code_id, shortening, words ^ errors)
        assert np.array_equal(decoded, words), f"weight {weight}"
        assert (flips == weight).all()


def test_maximum_shortening_parity_errors_only():
    for code_id, code in codes.CODES.items():
        shortening = code.k - 1
        rng = np.random.default_rng(40 + code_id)
        word = random_codewords(code_id, shortening, 1, rng)[0]
        received = word.copy()
        received[rng.choice(np.arange(1, code.n - shortening), code.j1 // 2, replace=False)] ^= 1
        decoded, flips = mlgd.decode(code_id, shortening, received)
        assert np.array_equal(decoded, word)
        assert flips == code.j1 // 2


def test_exhaustive_weights_one_and_two_on_63():
    code = codes.CODES[0]
    rng = np.random.default_rng(5)
    word = random_codewords(0, 0, 1, rng)[0]
    patterns = []
    for weight in (1, 2):
        for positions in itertools.combinations(range(code.n), weight):
            error = np.zeros(code.n, dtype=np.uint8)
            error[list(positions)] = 1
            patterns.append(error)
    patterns = np.array(patterns)
    decoded, flips = mlgd.decode_batch(0, 0, word[None, :] ^ patterns)
    assert len(patterns) == 63 + 63 * 62 // 2
    assert (decoded == word).all()
    assert np.array_equal(flips, patterns.sum(axis=1))


@pytest.mark.parametrize("code_id", CODE_IDS)
def test_codeword_decodes_to_itself(code_id):
    rng = np.random.default_rng(60 + code_id)
    for shortening in (0, 3, codes.CODES[code_id].k - 1):
        words = random_codewords(code_id, shortening, 10, rng)
        decoded, flips = mlgd.decode_batch(code_id, shortening, words)
        assert np.array_equal(decoded, words)
        assert (flips == 0).all()


@pytest.mark.parametrize("code_id", CODE_IDS)
def test_shortened_positions_never_flip(code_id):
    code = codes.CODES[code_id]
    rng = np.random.default_rng(70 + code_id)
    shortening = code.k // 2
    noise = rng.integers(0, 2, (200, code.n), dtype=np.uint8)
    decoded, flip = mlgd.decode_by_degree(code_id, shortening, noise)
    assert not flip[:, code.n - shortening :].any()
    assert not decoded[:, code.n - shortening :].any()
    assert flip[:, : code.n - shortening].any()


def test_step_one_matches_frame_check_sums():
    """E(u) from the bundle count against a direct majority over the (1,2)-frames on line u."""
    code = codes.CODES[0]
    frames = checks.frame_matrix(code)
    incidence = np.zeros((code.n, code.n), dtype=np.uint8)
    incidence[np.arange(code.n)[:, None], code.line_points] = 1
    rng = np.random.default_rng(8)
    for _ in range(50):
        z = rng.integers(0, 2, code.n, dtype=np.uint8)
        check_sums = (frames.astype(np.int64) @ z) & 1
        parity = mlgd.line_parities(code, z)
        fast = mlgd.line_errors(code, parity, mlgd.bundle_weights(code, parity))
        for u in range(code.n):
            on_line = (frames.astype(np.int64) @ incidence[u]) == code.q
            assert on_line.sum() == code.j1
            ones = int(check_sums[on_line].sum())
            assert fast[u] == (ones > code.j1 // 2)
