#!/usr/bin/env python3
"""Bit phase vectors for the bundle accumulator and bit update bench, from the reference model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from acfmodel import bits, codes, encoder, minsum, tracking  # noqa: E402

FIXED = minsum.DEFAULT_FIXED

# line_msg_t fields, most significant first
MIN_INDEX_WIDTH = 5
PHI_WIDTH = 6
MAG_WIDTH = FIXED.msg_mag_width


def pack_messages(code, llr, lines):
    """Min-sum messages, whose own phi is 0."""
    own_sign = (llr < 0).astype(np.int64)
    sign = lines["sign_product"].astype(np.int64)
    packed = own_sign << PHI_WIDTH
    packed = (packed << 1) | sign
    packed = (packed << MAG_WIDTH) | lines["min1"].astype(np.int64)
    packed = (packed << MAG_WIDTH) | lines["min2"].astype(np.int64)
    packed = (packed << MIN_INDEX_WIDTH) | lines["min_index"].astype(np.int64)
    return packed


def expected_counts(code, shortening, llr_out, read0):
    """Difference and up counts of the new hard decisions against read 0, both in degree order."""
    wire = code.n - shortening
    count = int(np.count_nonzero((llr_out[:wire] < 0).astype(np.uint8) != read0[:wire]))
    read0_wire = bits.degree_to_wire(read0.astype(np.uint8), code.n, shortening)
    corrected, up = tracking.llr_error_counts(code.n, shortening, llr_out, read0_wire)
    if corrected != count:
        raise RuntimeError(f"tracking model's count {corrected} differs from the bit phase's {count}")
    return count, up


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.jobs = []

    def add(self, name, code_id, shortening, tau8, lambda8, chan, read0, llr_in, iterations=1, load=False):
        """One job: iterations of line and bit phase from llr_in, with the channel LLRs chan."""
        code = codes.CODES[code_id]
        chan = np.asarray(chan, dtype=np.int64)
        read0 = np.asarray(read0, dtype=np.int64)
        llr = np.asarray(llr_in, dtype=np.int64)
        assert np.abs(chan).max() <= FIXED.chan_max and np.abs(llr).max() <= FIXED.llr_max
        widened = FIXED.widen(chan)
        phases = []
        for _ in range(iterations):
            lines = minsum.fixed_line_phase(code, llr, tau8, FIXED)
            llr_out = minsum.fixed_bit_phase(code, shortening, llr, widened, lines, tau8, lambda8, FIXED)
            count, up = expected_counts(code, shortening, llr_out, read0)
            phases.append(
                {
                    "taps": llr.copy(),
                    "msgs": pack_messages(code, llr, lines),
                    "llr": llr_out.copy(),
                    "count": count,
                    "up": up,
                }
            )
            llr = llr_out
        self.jobs.append(
            {
                "name": name,
                "code": code_id,
                "shortening": shortening,
                "tau8": tau8,
                "lambda8": lambda8,
                "load": load,
                "chan": chan,
                "read0": read0,
                "phases": phases,
            }
        )

    def write(self, path):
        # Jobs of all codes, tau and lambda in random order, so that the phases of the three
        # contexts that follow each other differ in all of them
        order = self.rng.permutation(len(self.jobs))
        with path.open("w") as out:
            out.write(f"jobs {len(self.jobs)}\n")
            for job in (self.jobs[index] for index in order):
                out.write(
                    f"job {job['name']} {job['code']} {job['shortening']} "
                    f"{job['tau8']} {job['lambda8']} {int(job['load'])} {len(job['phases'])}\n"
                )
                out.write("chan " + " ".join(str(int(v)) for v in job["chan"]) + "\n")
                out.write("read0 " + " ".join(str(int(v)) for v in job["read0"]) + "\n")
                for phase in job["phases"]:
                    # The taps of a line phase are known only when the job loaded its channel ring
                    out.write(f"iter {int(job['load'])}\n")
                    if job["load"]:
                        out.write("taps " + " ".join(str(int(v)) for v in phase["taps"]) + "\n")
                    out.write("msgs " + " ".join(f"{int(v):07x}" for v in phase["msgs"]) + "\n")
                    out.write("llr " + " ".join(str(int(v)) for v in phase["llr"]) + "\n")
                    out.write(f"count {phase['count']} up {phase['up']}\n")


def shortened_channel(code, shortening, chan):
    chan = chan.copy()
    chan[code.n - shortening :] = FIXED.chan_max
    return chan


def read0_for(rng, code, shortening, chan, flips):
    """Hard decisions of the channel LLRs with a few wire positions flipped. Shortened positions
    are no wire positions, so they get random bits that the count must ignore."""
    read0 = (chan < 0).astype(np.int64)
    wire = code.n - shortening
    read0[rng.choice(wire, min(flips, wire), replace=False)] ^= 1
    read0[wire:] = rng.integers(0, 2, code.n - wire)
    return read0


def noisy_job(writer, rng, name, code_id, shortening, noise, iterations):
    """Codeword through BI-AWGN, channel ring loaded, several iterations from 4 c."""
    code = codes.CODES[code_id]
    info = rng.integers(0, 2, code.k - shortening, dtype=np.uint8)
    word = bits.wire_to_degree(encoder.encode(code_id, shortening, info), code.n, shortening)
    received = 1.0 - 2.0 * word + rng.normal(0.0, noise, code.n)
    chan = shortened_channel(code, shortening, minsum.quantize_channel(received, 8.0, FIXED))
    read0 = read0_for(rng, code, shortening, chan, int(rng.integers(0, 6)))
    tau8 = int(rng.integers(1, 9))
    lambda8 = int(rng.integers(1, 9))
    writer.add(name, code_id, shortening, tau8, lambda8, chan, read0, FIXED.widen(chan), iterations, load=True)


def random_chan(rng, code, shortening, low=-FIXED.chan_max, high=FIXED.chan_max):
    return shortened_channel(code, shortening, rng.integers(low, high + 1, code.n))


def pin_shortened(code, shortening, llr):
    llr = llr.copy()
    llr[code.n - shortening :] = FIXED.llr_max
    return llr


def directed_jobs(writer, rng, code_id, shortening):
    """Single bit phases from a chosen working state, with no channel ring load."""
    code = codes.CODES[code_id]
    n = code.n
    top = FIXED.llr_max

    def add(name, llr, chan, tau8, lambda8, flips=3):
        llr = pin_shortened(code, shortening, np.asarray(llr, dtype=np.int64))
        read0 = read0_for(rng, code, shortening, chan, flips)
        writer.add(f"{name}_{n}_s{shortening}", code_id, shortening, tau8, lambda8, chan, read0, llr)

    # Saturation at both ends: every line at 63, totals of 31 x 63 and U at 60 + 32 x 63
    add("sat_high", np.full(n, top), random_chan(rng, code, shortening, FIXED.chan_max), 8, 8)
    add("sat_low", np.full(n, -top), random_chan(rng, code, shortening, -FIXED.chan_max, -FIXED.chan_max), 8, 8)

    # Saturated decisions against a read 0 that differs in half the wire positions, so every
    # difference is an up error or none is
    half = (n - shortening) // 2
    add("up_only", np.full(n, -top), random_chan(rng, code, shortening, -FIXED.chan_max, -FIXED.chan_max), 8, 8, half)
    add("down_only", np.full(n, top), random_chan(rng, code, shortening, FIXED.chan_max), 8, 8, half)

    # One negative point on every line of bundle 0 drives that bundle's total to -31 x 63
    llr = np.full(n, top)
    for line in range(0, n, code.bundles):
        llr[code.line_points[line][int(rng.integers(0, code.q))]] = -top
    add("sat_bundle", llr, random_chan(rng, code, shortening), 8, 8)

    # All magnitudes equal, so every line ties at index 0 and M1 = M2
    magnitude = int(rng.integers(1, top + 1))
    signs = rng.choice([-1, 1], n)
    add("equal", signs * magnitude, random_chan(rng, code, shortening), int(rng.integers(1, 9)), int(rng.integers(1, 9)))

    # Zero magnitudes, everywhere and in part
    add("zero", np.zeros(n, dtype=np.int64), random_chan(rng, code, shortening), int(rng.integers(1, 9)), 1)
    llr = rng.integers(-top, top + 1, n)
    llr[rng.random(n) < 0.3] = 0
    add("zero_mixed", llr, random_chan(rng, code, shortening), int(rng.integers(1, 9)), int(rng.integers(1, 9)))

    # Small updates around the hard decision threshold of the smallest lambdas
    for lambda8 in (1, 2, 3):
        add(
            f"small_l{lambda8}",
            rng.choice([-1, 1], n) * rng.integers(1, 4, n),
            random_chan(rng, code, shortening, -1, 1),
            int(rng.integers(4, 9)),
            lambda8,
        )

    # Tied minimum: on chosen lines two points share the smallest magnitude. The bit with the
    # lower index gets M2 through at_minimum, the other point gets M1.
    llr = rng.choice([-1, 1], n) * rng.integers(24, top + 1, n)
    tied = []
    for line in rng.choice(n, max(4, n // 16), replace=False):
        first, second = sorted(rng.choice(code.q, 2, replace=False))
        points = code.line_points[line]
        if any(points[k] in tied for k in (first, second)):
            continue
        value = int(rng.integers(0, 6))
        llr[points[first]] = value * (1 if rng.random() < 0.5 else -1)
        llr[points[second]] = value * (1 if rng.random() < 0.5 else -1)
        tied += [points[first], points[second]]
    add("tie", llr, random_chan(rng, code, shortening), int(rng.integers(1, 9)), int(rng.integers(1, 9)))

    # Any working state, tau and lambda at both ends
    for tau8, lambda8 in ((1, 8), (8, 1)):
        llr = rng.integers(-top, top + 1, n)
        add(f"random_t{tau8}_l{lambda8}", llr, random_chan(rng, code, shortening), tau8, lambda8)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    writer = Writer(rng)

    for code_id, code in codes.CODES.items():
        k = code.k
        short = [0, int(rng.integers(1, k)), k - 1]
        for shortening in short:
            noisy_job(writer, rng, f"noisy_{code.n}_s{shortening}", code_id, shortening, 0.7, 2)
        for shortening in (0, short[1]):
            directed_jobs(writer, rng, code_id, shortening)

    args.out.parent.mkdir(parents=True, exist_ok=True)
    writer.write(args.out)
    phases = sum(len(job["phases"]) for job in writer.jobs)
    print(f"{len(writer.jobs)} jobs, {phases} bit phases written to {args.out}")


if __name__ == "__main__":
    main()
