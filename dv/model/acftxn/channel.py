"""Flash reads from a BI-AWGN channel, each read with its own threshold and read noise."""

import numpy as np
from acfmodel import codes


def noise_sigma(code, ebn0_db):
    """Noise deviation of the stored sample at Eb/N0 in dB, with Eb taken at the rate k/n."""
    c = codes.CODES[code]
    return float(np.sqrt(1.0 / (2.0 * (c.k / c.n) * 10.0 ** (ebn0_db / 10.0))))


def noisy_reads(rng, codeword, sigma, thresholds, read_sigma=0.0):
    """Reads of one stored sample y = 1 - 2c + sigma n. Read r gives the bit (y + e_r < t_r),
    where e_r is that read's own noise with deviation read_sigma.

    With read_sigma 0 the reads nest, so read 0 at the middle threshold always lies between the
    other two and map3 entries 1 and 6 never occur. The read noise breaks that nesting.
    """
    codeword = np.asarray(codeword, dtype=np.uint8)
    stored = 1.0 - 2.0 * codeword + sigma * rng.standard_normal(codeword.size)
    reads = []
    for threshold in thresholds:
        sample = stored
        if read_sigma:
            sample = stored + read_sigma * rng.standard_normal(codeword.size)
        reads.append((sample < threshold).astype(np.uint8))
    return reads


def map3_index(reads):
    """Three-read map index r0 + 2 r1 + 4 r2 of every position."""
    read0, read1, read2 = (np.asarray(read, dtype=np.int64) for read in reads)
    return read0 + 2 * read1 + 4 * read2


def map3_counts(reads, length=None):
    """Positions per three-read map entry, over the first length positions."""
    index = map3_index(reads)
    if length is not None:
        index = index[:length]
    return np.bincount(index, minlength=8)
