#!/usr/bin/env python3
"""Vectors for the acf_mlgd unit testbench, with expected results from the reference model."""

import argparse
import itertools
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from acfmodel import bits, codes, encoder, mlgd, tracking  # noqa: E402

WORD_BITS = 32


def words_for(length):
    return (length + WORD_BITS - 1) // WORD_BITS


def aligned_words(wire_bits):
    """Pass bits with (-L) mod 32 leading zeros, packed LSB first."""
    pad = (-len(wire_bits)) % WORD_BITS
    return bits.pack(np.concatenate([np.zeros(pad, dtype=np.uint8), wire_bits]))


class VectorSet:
    def __init__(self, rng):
        self.rng = rng
        self.records = []
        self.tally = {}

    def add(self, code_id, shortening, received, kind, codeword=None):
        code = codes.CODES[code_id]
        received = np.asarray(received, dtype=np.uint8)
        decoded, flips = mlgd.decode(code_id, shortening, received)
        corrected, up = tracking.error_counts(decoded, received)
        if corrected != flips:
            raise RuntimeError(f"model's flips {flips} differ from its corrected count {corrected}")
        if codeword is not None and not np.array_equal(decoded, codeword):
            raise RuntimeError(
                f"model left a correctable pattern uncorrected: code {code_id}, s {shortening}, {kind}"
            )
        info = decoded[: code.k - shortening]
        self.records.append(
            {
                "code": code_id,
                "shortening": shortening,
                "in": aligned_words(received),
                "raw": bits.pack(received),
                "out": aligned_words(decoded),
                "info": bits.pack(info),
                "flips": flips,
                "up": up,
            }
        )
        self.tally[kind] = self.tally.get(kind, 0) + 1

    def codeword(self, code_id, shortening):
        code = codes.CODES[code_id]
        info = self.rng.integers(0, 2, code.k - shortening, dtype=np.uint8)
        return encoder.encode(code_id, shortening, info)

    def with_errors(self, word, weight, positions=None):
        received = word.copy()
        pool = np.arange(len(word)) if positions is None else positions
        received[self.rng.choice(pool, size=weight, replace=False)] ^= 1
        return received

    def write(self, path, mode="w"):
        with open(path, mode) as out:
            out.write(f"{len(self.records)}\n")
            for rec in self.records:
                out.write(
                    f"{rec['code']} {rec['shortening']} {len(rec['in'])} {len(rec['info'])} {rec['flips']} "
                    f"{rec['up']}\n"
                )
                for key in ("in", "raw", "out", "info"):
                    out.write(" ".join(f"{value:08x}" for value in rec[key]) + "\n")


def ties(code_id, shortening, received):
    """(step 1 tie, step 2 tie): some line with exactly J1/2 disagreeing check sums, some bit
    with exactly q/2 line errors."""
    code = codes.CODES[code_id]
    z = bits.wire_to_degree(received, code.n, shortening)
    parity = mlgd.line_parities(code, z)
    weights = mlgd.bundle_weights(code, parity)
    weight_of_line = weights[np.arange(code.n) % code.bundles]
    ones = np.where(parity == 0, weight_of_line, code.q - 1 - weight_of_line)
    errors = mlgd.line_errors(code, parity, weights)
    votes = errors[code.point_lines].sum(axis=-1)[: code.n - shortening]
    return bool((2 * ones == code.j1).any()), bool((2 * votes == code.q).any())


def functional(rng):
    vs = VectorSet(rng)
    for code_id, code in codes.CODES.items():
        n, k, q = code.n, code.k, code.q
        correctable = code.j1 // 2
        odd = int(rng.integers(0, (k - 1) // 2)) * 2 + 1

        # Maximum shortening with parity errors, right after an unshortened word of ones
        parity_positions = np.arange(1, n - k + 1)
        for weight in (0, 1, correctable):
            vs.add(code_id, 0, np.ones(n, dtype=np.uint8), "ones")
            word = vs.codeword(code_id, k - 1)
            received = vs.with_errors(word, weight, len(word) - parity_positions)
            vs.add(code_id, k - 1, received, "max shortening, parity errors", word)

        # Correctable weights at shortening 0, odd and a word-aligned length
        # n - s a multiple of 32, so the words carry no pad
        aligned = n % WORD_BITS + WORD_BITS * int(rng.integers(0, (k - 1 - n % WORD_BITS) // WORD_BITS + 1))
        for shortening in (0, odd, aligned, k - 1):
            for weight in range(correctable + 1):
                repeats = 2 if shortening == 0 else 1
                for _ in range(repeats):
                    word = vs.codeword(code_id, shortening)
                    vs.add(code_id, shortening, vs.with_errors(word, weight), "correctable", word)

        # Every error in one direction, so that up and down differ as far as they can
        for shortening in (0, odd):
            for read_as in (0, 1):
                word = vs.codeword(code_id, shortening)
                received = vs.with_errors(word, correctable, np.flatnonzero(word != read_as))
                vs.add(code_id, shortening, received, "one direction", word)

        # Heavier patterns
        for shortening in (0, odd):
            for weight in list(range(correctable + 1, correctable + 5)) + [q, 2 * q]:
                word = vs.codeword(code_id, shortening)
                vs.add(code_id, shortening, vs.with_errors(word, weight), "heavy")

        # Ties in step 1 and in step 2
        found = {0: False, 1: False}
        for attempt in range(20000):
            shortening = 0 if attempt % 2 == 0 else odd
            word = vs.codeword(code_id, shortening)
            weight = int(rng.integers(correctable + 1, 2 * q))
            received = vs.with_errors(word, weight)
            line_tie, bit_tie = ties(code_id, shortening, received)
            if line_tie and not found[0]:
                vs.add(code_id, shortening, received, "line tie")
                found[0] = True
            if bit_tie and not found[1]:
                vs.add(code_id, shortening, received, "bit tie")
                found[1] = True
            if all(found.values()):
                break
        if not all(found.values()):
            raise RuntimeError(f"no tie pattern found for code {code_id}")

        # Random shortenings and weights
        for _ in range(6):
            shortening = int(rng.integers(0, k))
            word = vs.codeword(code_id, shortening)
            weight = int(rng.integers(0, 2 * q))
            vs.add(code_id, shortening, vs.with_errors(word, weight), "random")
    return vs


def sweep_codewords(rng, count):
    """Codewords for the bench's sweep of every weight-floor(J1/2) pattern of (63,45). The bench
    expects each pattern to decode to its codeword with floor(J1/2) flips, and we check here that
    the model does the same."""
    vs = VectorSet(rng)
    code = codes.CODES[0]
    weight = code.j1 // 2
    patterns = np.array(list(itertools.combinations(range(code.n), weight)))
    errors = np.zeros((len(patterns), code.n), dtype=np.uint8)
    errors[np.arange(len(patterns))[:, None], patterns] = 1
    for _ in range(count):
        word = vs.codeword(0, 0)
        decoded, flips = mlgd.decode_batch(0, 0, errors ^ word)
        if not (decoded == word).all() or not (flips == weight).all():
            raise RuntimeError("model left a weight-floor(J1/2) pattern of (63,45) uncorrected")
        vs.add(0, 0, word, "sweep codeword", word)
    return vs, len(patterns)


def throughput(rng, count):
    vs = VectorSet(rng)
    for _ in range(count):
        word = vs.codeword(2, 0)
        vs.add(2, 0, vs.with_errors(word, int(rng.integers(0, 16))), "back to back", word)
    return vs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--throughput-words", type=int, default=24)
    parser.add_argument("--sweep-words", type=int, default=5)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    vectors = functional(rng)
    sweep, patterns = sweep_codewords(rng, args.sweep_words)
    vectors.write(args.out / "vectors.txt")
    sweep.write(args.out / "vectors.txt", mode="a")
    stream = throughput(rng, args.throughput_words)
    stream.write(args.out / "throughput.txt")
    for kind, count in vectors.tally.items():
        print(f"{kind}: {count}")
    print(f"{patterns} weight-3 patterns of (63,45) checked in the model over {len(sweep.records)} codewords")
    print(f"{len(vectors.records)} vectors, {len(stream.records)} back-to-back words in {args.out}")


if __name__ == "__main__":
    main()
