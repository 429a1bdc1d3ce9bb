"""Flash reads: a BI-AWGN channel with read noise, and two drifting cell states read at an offset."""

import math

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


class DriftChannel:
    """Flash cells in two Gaussian states of equal spread sigma, in offset steps. Cells storing 1
    (erased) sit at 0 and cells storing 0 at the programmed level, which moves over the jobs along
    straight lines through points (job, level). A cell reads as 1 below the threshold. Read 0 is
    taken at the nominal threshold plus the offset, and reads 1 and 2 of a three-read command
    spacing steps below and above it."""

    def __init__(self, sigma, points, nominal=None, spacing=None):
        self.sigma = float(sigma)
        self.points = sorted((float(job), float(level)) for job, level in points)
        self.threshold = self.programmed(0) / 2 if nominal is None else float(nominal)
        self.spacing = self.sigma / 2 if spacing is None else float(spacing)

    @classmethod
    def linear(cls, sigma, separation, drift, jobs):
        """The programmed state starts separation above the erased one and moves by drift over the
        jobs."""
        return cls(sigma, [(0, separation), (max(jobs - 1, 1), separation + drift)])

    @property
    def jobs(self):
        """Jobs that the points span."""
        return int(self.points[-1][0]) + 1

    def programmed(self, job):
        jobs, levels = zip(*self.points)
        return float(np.interp(job, jobs, levels))

    def nominal(self):
        return self.threshold

    def best(self, job):
        """Threshold of fewest errors: the midpoint of the means."""
        return self.programmed(job) / 2

    def best_offset(self, job):
        return self.best(job) - self.threshold

    def voltages(self, codeword, job, noise):
        codeword = np.asarray(codeword, dtype=np.uint8)
        return np.where(codeword == 1, 0.0, self.programmed(job)) + self.sigma * np.asarray(noise)

    def thresholds(self, offset, reads=1):
        middle = self.threshold + offset
        return (middle, middle - self.spacing, middle + self.spacing)[:reads]

    def reads(self, voltages, offset, reads=1):
        return [(voltages < threshold).astype(np.uint8) for threshold in self.thresholds(offset, reads)]

    def expected_rate(self, job, threshold):
        erased_high = 0.5 * math.erfc(threshold / (self.sigma * math.sqrt(2)))
        programmed_low = 0.5 * math.erfc((self.programmed(job) - threshold) / (self.sigma * math.sqrt(2)))
        return 0.5 * (erased_high + programmed_low)
