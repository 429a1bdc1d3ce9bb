#!/usr/bin/env python3
"""Bit phase vectors of both algorithms for the bench that drives the bit update alone, from the reference model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from acfmodel import bits, codes, encoder, minsum, table  # noqa: E402
from gen_vectors import expected_counts, random_chan, read0_for, shortened_channel  # noqa: E402

FIXED = minsum.DEFAULT_FIXED
MINSUM = 0
TABLE = 1

# svar_t fields, most significant first. In table mode S takes min2 whole and the low five bits
# of min1 above it.
MAG_WIDTH = FIXED.msg_mag_width
SVN_WIDTH = FIXED.svn_width


def pack_svar(sign, min1, min2, at_minimum, super_value):
    packed = sign.astype(np.int64)
    packed = (packed << MAG_WIDTH) | min1.astype(np.int64)
    packed = (packed << MAG_WIDTH) | min2.astype(np.int64)
    packed = (packed << 1) | at_minimum.astype(np.int64)
    return (packed << SVN_WIDTH) | (super_value.astype(np.int64) & ((1 << SVN_WIDTH) - 1))


def super_values(code, lines):
    line_of = code.point_lines
    total = lines["bundle_total"][line_of % code.bundles]
    return np.clip(total - lines["line_value"][line_of], -FIXED.svn_max, FIXED.svn_max)


def minsum_inputs(code, llr, tau8):
    """What acf_bund hands over in min-sum mode: per bit and line, the line's fields, and the bit's own sign."""
    lines = minsum.fixed_line_phase(code, llr, tau8, FIXED)
    line_of = code.point_lines
    at_minimum = lines["min_index"][line_of] == np.arange(code.q)
    svar = pack_svar(
        lines["sign_product"][line_of],
        lines["min1"][line_of],
        lines["min2"][line_of],
        at_minimum,
        super_values(code, lines),
    )
    own_sign = (llr < 0).astype(np.int64)
    return lines, svar, own_sign, np.zeros(code.n, dtype=np.int64)


def table_inputs(code, lines):
    """The same in table mode: S of each line in min1 and min2, and own sign and own phi from line j."""
    line_of = code.point_lines
    phi_sum = lines["phi_sum"][line_of]
    svar = pack_svar(
        lines["sign_product"][line_of],
        phi_sum >> MAG_WIDTH,
        phi_sum & ((1 << MAG_WIDTH) - 1),
        np.zeros_like(phi_sum, dtype=bool),
        super_values(code, lines),
    )
    return svar, lines["own_sign"].astype(np.int64), lines["own_phi"].astype(np.int64)


class Writer:
    def __init__(self, rng):
        self.rng = rng
        self.phases = []

    def add(self, name, algorithm, code_id, shortening, lambda8, chan, read0, llr, iterations=1, tau8=None,
            upset=None):
        """Bit phases of one job from the working state llr. upset(rng, lines) may change the table-mode
        messages before the bit phase, as an upset of the working state within the line phase would."""
        code = codes.CODES[code_id]
        chan = np.asarray(chan, dtype=np.int64)
        read0 = np.asarray(read0, dtype=np.int64)
        llr = np.asarray(llr, dtype=np.int64)
        widened = FIXED.widen(chan)
        if tau8 is None:
            tau8 = int(self.rng.integers(1, 9))
        for _ in range(iterations):
            if algorithm == TABLE:
                lines = table.table_line_phase(code, llr)
                if upset is not None:
                    upset(self.rng, lines)
                svar, own_sign, own_phi = table_inputs(code, lines)
                llr_out = table.table_bit_phase(code, shortening, widened, lines, lambda8)
            else:
                lines, svar, own_sign, own_phi = minsum_inputs(code, llr, tau8)
                llr_out = minsum.fixed_bit_phase(code, shortening, llr, widened, lines, tau8, lambda8, FIXED)
            count, up = expected_counts(code, shortening, llr_out, read0)
            self.phases.append(
                {
                    "name": name,
                    "algorithm": algorithm,
                    "code": code_id,
                    "shortening": shortening,
                    "tau8": tau8,
                    "lambda8": lambda8,
                    "chan": chan,
                    "read0": read0,
                    "own_sign": own_sign,
                    "own_phi": own_phi,
                    "svar": svar,
                    "llr": llr_out,
                    "count": count,
                    "up": up,
                }
            )
            llr = llr_out

    def write(self, path):
        # Phases in random order, so that both algorithms follow each other in both directions
        order = self.rng.permutation(len(self.phases))
        with path.open("w") as out:
            out.write(f"phases {len(self.phases)}\n")
            for phase in (self.phases[index] for index in order):
                code = codes.CODES[phase["code"]]
                out.write(
                    f"phase {phase['name']} {phase['algorithm']} {phase['code']} {phase['shortening']} "
                    f"{phase['tau8']} {phase['lambda8']} {phase['count']} {phase['up']}\n"
                )
                for position in range(code.n):
                    taps = " ".join(f"{int(v):06x}" for v in phase["svar"][position])
                    out.write(
                        f"{phase['own_sign'][position]} {phase['own_phi'][position]} {phase['chan'][position]} "
                        f"{phase['read0'][position]} {phase['llr'][position]} {taps}\n"
                    )


def pin_shortened(code, shortening, llr):
    llr = np.asarray(llr, dtype=np.int64).copy()
    llr[code.n - shortening :] = FIXED.llr_max
    return llr


def raise_own_phi(fraction):
    """Own phi values above what the line sums hold, on a random part of the bits. The terms of
    those bits whose line sum and F of sigma stay below the new value are held at the clamp."""

    def upset(rng, lines):
        chosen = rng.random(lines["own_phi"].shape[0]) < fraction
        lines["own_phi"] = np.where(chosen, rng.integers(32, table.PHI_MAX + 1, chosen.shape), lines["own_phi"])

    return upset


def noisy_jobs(writer, rng, code_id, shortening, noise):
    """A codeword through BI-AWGN, several phases in each algorithm from 4 c."""
    code = codes.CODES[code_id]
    info = rng.integers(0, 2, code.k - shortening, dtype=np.uint8)
    word = bits.wire_to_degree(encoder.encode(code_id, shortening, info), code.n, shortening)
    received = 1.0 - 2.0 * word + rng.normal(0.0, noise, code.n)
    chan = shortened_channel(code, shortening, minsum.quantize_channel(received, 4.0, FIXED))
    read0 = read0_for(rng, code, shortening, chan, int(rng.integers(0, 6)))
    for algorithm, label in ((TABLE, "table"), (MINSUM, "minsum")):
        lambda8 = int(rng.integers(1, 9))
        name = f"noisy_{label}_{code.n}_s{shortening}"
        writer.add(name, algorithm, code_id, shortening, lambda8, chan, read0, FIXED.widen(chan), iterations=3)


def directed_jobs(writer, rng, code_id, shortening):
    code = codes.CODES[code_id]
    n = code.n
    top = FIXED.llr_max

    def add(name, llr, chan, lambda8, upset=None):
        llr = pin_shortened(code, shortening, llr)
        read0 = read0_for(rng, code, shortening, chan, 3)
        writer.add(f"{name}_{n}_s{shortening}", TABLE, code_id, shortening, lambda8, chan, read0, llr, upset=upset)

    # LLRs of 0 on every point and on a part of them: a line with one has S >= F(0) = 63 and the
    # value 0
    add("zero", np.zeros(n, dtype=np.int64), random_chan(rng, code, shortening), int(rng.integers(1, 9)))
    llr = rng.integers(-top, top + 1, n)
    llr[rng.random(n) < 0.1] = 0
    add("zero_mixed", llr, random_chan(rng, code, shortening), int(rng.integers(1, 9)))

    # Saturation: every line at S = 0 and G(0), totals of 31 G(0) and super values at +-511, and U
    # at its largest with a full channel LLR
    add("sat_high", np.full(n, top), random_chan(rng, code, shortening, FIXED.chan_max), 8)
    add("sat_low", np.full(n, -top), random_chan(rng, code, shortening, -FIXED.chan_max, -FIXED.chan_max), 8)
    llr = rng.choice([-1, 1], n) * top
    add("sat_mixed", llr, random_chan(rng, code, shortening), int(rng.integers(1, 9)))

    # Small magnitudes, where F is large and S saturates G at 63
    add("small", rng.choice([-1, 1], n) * rng.integers(1, 4, n), random_chan(rng, code, shortening, -1, 1),
        int(rng.integers(1, 4)))

    # t at its clamp, from own phi values that the line sums do not hold
    add("clamp_sat", np.full(n, top), random_chan(rng, code, shortening), int(rng.integers(1, 9)),
        upset=raise_own_phi(0.3))
    add("clamp_random", rng.integers(-top, top + 1, n), random_chan(rng, code, shortening),
        int(rng.integers(1, 9)), upset=raise_own_phi(0.2))

    # Any working state, lambda at both ends
    for lambda8 in (1, 8):
        add(f"random_l{lambda8}", rng.integers(-top, top + 1, n), random_chan(rng, code, shortening), lambda8)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    writer = Writer(rng)

    for code_id, code in codes.CODES.items():
        k = code.k
        noisy_jobs(writer, rng, code_id, 0, 0.8)
        noisy_jobs(writer, rng, code_id, int(rng.integers(1, k)), 0.8)
        if code.n < 1023:
            noisy_jobs(writer, rng, code_id, k - 1, 0.8)
        directed_jobs(writer, rng, code_id, 0)
        if code.n < 1023:
            directed_jobs(writer, rng, code_id, int(rng.integers(1, k)))

    args.out.parent.mkdir(parents=True, exist_ok=True)
    writer.write(args.out)
    table_phases = sum(phase["algorithm"] == TABLE for phase in writer.phases)
    print(f"{len(writer.phases)} bit phases ({table_phases} in table mode) written to {args.out}")


if __name__ == "__main__":
    main()
