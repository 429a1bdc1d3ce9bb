import math

import numpy as np
import pytest

from acfmodel import codes, encoder, minsum
from acftxn import channel

LOW_FIRST = (0.0, -0.4, 0.4)
HIGH_FIRST = (0.0, 0.4, -0.4)


def codeword(code, rng):
    c = codes.CODES[code]
    info = rng.integers(0, 2, c.k, dtype=np.uint8)
    return np.asarray(encoder.encode(code, 0, info), dtype=np.uint8)


def entries_seen(reads):
    return set(np.flatnonzero(channel.map3_counts(reads)).tolist())


@pytest.mark.parametrize("code", [0, 1, 2])
@pytest.mark.parametrize("ebn0", [0.0, 3.0, 6.0])
def test_noise_sigma_gives_the_energy_per_bit(code, ebn0):
    c = codes.CODES[code]
    sigma = channel.noise_sigma(code, ebn0)
    assert 2.0 * (c.k / c.n) * 10.0 ** (ebn0 / 10.0) * sigma**2 == pytest.approx(1.0)


def test_index_is_read0_plus_twice_read1_plus_four_times_read2():
    patterns = [(index & 1, index >> 1 & 1, index >> 2 & 1) for index in range(8)]
    reads = [np.array([pattern[r] for pattern in patterns], dtype=np.uint8) for r in range(3)]
    assert channel.map3_index(reads).tolist() == list(range(8))
    assert channel.map3_counts(reads).tolist() == [1] * 8
    assert channel.map3_counts(reads, length=5).tolist() == [1] * 5 + [0] * 3
    # The decoder's own mapping agrees
    assert minsum.map_three(*reads, list(range(10, 18))).tolist() == list(range(10, 18))


@pytest.mark.parametrize("thresholds, nested", [(LOW_FIRST, {0, 4, 5, 7}), (HIGH_FIRST, {0, 2, 3, 7})])
def test_reads_without_read_noise_nest(thresholds, nested):
    rng = np.random.default_rng(5)
    word = codeword(2, rng)
    seen = set()
    for _ in range(20):
        seen |= entries_seen(channel.noisy_reads(rng, word, 0.8, thresholds))
    assert seen == nested


@pytest.mark.parametrize("thresholds", [LOW_FIRST, HIGH_FIRST])
def test_read_noise_reaches_every_entry(thresholds):
    rng = np.random.default_rng(6)
    word = codeword(2, rng)
    counts = np.zeros(8, dtype=np.int64)
    for _ in range(20):
        counts += channel.map3_counts(channel.noisy_reads(rng, word, 0.6, thresholds, read_sigma=0.25))
    assert counts.all()
    # Read 0 outside the other two stays the exception
    outside = counts[[1, 6]].sum()
    assert 0 < outside < 0.02 * counts.sum()


def test_one_read_at_zero_is_the_hard_decision_of_the_stored_sample():
    rng = np.random.default_rng(7)
    word = codeword(1, rng)
    sigma = 0.7
    (read,) = channel.noisy_reads(np.random.default_rng(8), word, sigma, (0.0,))
    stored = 1.0 - 2.0 * word + sigma * np.random.default_rng(8).standard_normal(word.size)
    assert np.array_equal(read, (stored < 0).astype(np.uint8))


def normal_cdf(x):
    return 0.5 * (1.0 + np.vectorize(math.erf)(x / math.sqrt(2.0)))


def test_reads_at_one_threshold_disagree_at_the_rate_of_independent_read_noise():
    # Two reads at 0 of a stored 0 bit disagree with probability E[2 p (1 - p)], p = P(y + e < 0)
    sigma, read_sigma, size = 0.5, 0.3, 400_000
    rng = np.random.default_rng(9)
    reads = channel.noisy_reads(rng, np.zeros(size, dtype=np.uint8), sigma, (0.0, 0.0), read_sigma)
    measured = np.mean(reads[0] != reads[1])
    y = np.linspace(1.0 - 8 * sigma, 1.0 + 8 * sigma, 20001)
    density = np.exp(-0.5 * ((y - 1.0) / sigma) ** 2) / (sigma * math.sqrt(2.0 * math.pi))
    p = normal_cdf(-y / read_sigma)
    expected = np.sum(density * 2.0 * p * (1.0 - p)) * (y[1] - y[0])
    assert measured == pytest.approx(expected, rel=0.05)
    assert expected > 0.01


def test_same_seed_same_reads():
    word = codeword(0, np.random.default_rng(10))
    first = channel.noisy_reads(np.random.default_rng(11), word, 0.6, LOW_FIRST, 0.25)
    again = channel.noisy_reads(np.random.default_rng(11), word, 0.6, LOW_FIRST, 0.25)
    for a, b in zip(first, again):
        assert np.array_equal(a, b)
