#!/usr/bin/env python3
"""Remainder unit vectors from the reference model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from acfmodel import codes, encoder  # noqa: E402

COUNT_LIMIT = 1 << 11


def group_words(wire, width):
    """Pad with leading zeros to a multiple of width and pack each group LSB first."""
    pad = (-len(wire)) % width
    padded = np.concatenate([np.zeros(pad, dtype=np.uint8), wire])
    weights = 1 << np.arange(width, dtype=np.uint64)
    groups = padded.reshape(-1, width).astype(np.uint64)
    return [int(value) for value in (groups * weights).sum(axis=1)]


def received_words(rng, code_id, shortening):
    """Codewords, codewords with errors, and words that are no codeword at all."""
    code = codes.CODES[code_id]
    length = code.n - shortening
    parity = code.parity_bits

    def codeword():
        return encoder.encode(code_id, shortening, rng.integers(0, 2, code.k - shortening, dtype=np.uint8))

    def flipped(word, positions):
        word = word.copy()
        word[positions] ^= 1
        return word

    words = [codeword(), codeword(), np.zeros(length, dtype=np.uint8)]
    words.append(flipped(codeword(), [int(rng.integers(0, length))]))
    weight = int(rng.integers(2, min(8, length) + 1))
    words.append(flipped(codeword(), rng.choice(length, weight, replace=False)))
    words.append(flipped(codeword(), [length - 1 - int(rng.integers(0, parity))]))
    words.append(flipped(codeword(), [0]))
    words.append(rng.integers(0, 2, length, dtype=np.uint8))
    words.append(np.ones(length, dtype=np.uint8))
    return words


def shortenings(rng, code_id):
    k = codes.CODES[code_id].k
    odd = int(rng.integers(0, k // 2)) * 2 + 1
    return [0, odd, k - 1, int(rng.integers(0, k))]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-jobs", type=int, default=120)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    jobs = []
    for code_id in codes.CODES:
        for shortening in shortenings(rng, code_id):
            for word in received_words(rng, code_id, shortening):
                jobs.append((code_id, shortening, word))
    for _ in range(args.random_jobs):
        code_id = int(rng.integers(0, len(codes.CODES)))
        shortening = int(rng.integers(0, codes.CODES[code_id].k))
        choices = received_words(rng, code_id, shortening)
        jobs.append((code_id, shortening, choices[int(rng.integers(0, len(choices)))]))
    order = rng.permutation(len(jobs))

    zero_count = 0
    args.out.parent.mkdir(parents=True, exist_ok=True)
    with args.out.open("w") as handle:
        for index in order:
            code_id, shortening, word = jobs[index]
            zero = int(encoder.syndrome_is_zero(code_id, shortening, word))
            zero_count += zero
            count = int(rng.integers(0, COUNT_LIMIT))
            # Up counts of none, all and some of the count, so a swap of the two shows
            up = [0, count, int(rng.integers(0, count + 1))][int(rng.integers(0, 3))]
            wide = group_words(word, 32)
            narrow = group_words(word, 16)
            handle.write(f"{code_id} {shortening} {zero} {count} {up} {len(wide)} {len(narrow)}\n")
            handle.write(" ".join(f"{value:08x}" for value in wide) + "\n")
            handle.write(" ".join(f"{value:04x}" for value in narrow) + "\n")
    print(f"{len(jobs)} jobs ({zero_count} codewords) written to {args.out}")


if __name__ == "__main__":
    main()
