#!/usr/bin/env python3
"""Encoder unit vectors from the reference model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from acfmodel import bits, codes, encoder  # noqa: E402

WORD_BITS = 32
WORD_MASK = (1 << WORD_BITS) - 1


def aligned_words(raw, length):
    """Raw beats to aligned words: (-length) mod 32 leading zeros, X^0 at bit 31 of the last word."""
    pad = (-length) % WORD_BITS
    out = []
    for index, word in enumerate(raw):
        previous = raw[index - 1] if index else 0
        value = (word << pad) & WORD_MASK
        if pad:
            value |= previous >> (WORD_BITS - pad)
        out.append(value)
    return out


def make_job(rng, code_id, shortening, dirty):
    code = codes.CODES[code_id]
    length = code.k - shortening
    info = rng.integers(0, 2, length, dtype=np.uint8)
    codeword = encoder.encode(code_id, shortening, info)
    raw = bits.pack(info)
    aligned = aligned_words(raw, length)
    sent = list(raw)
    # Unused top bits of the last beat carry junk that the encoder must drop
    used = length % WORD_BITS
    if dirty and used:
        junk = int(rng.integers(1, 1 << (WORD_BITS - used))) << used
        sent[-1] |= junk
    return code_id, shortening, aligned, sent, bits.pack(codeword)


def shortenings(rng, code_id):
    k = codes.CODES[code_id].k
    odd = int(rng.integers(0, k // 2)) * 2 + 1
    chosen = [0, odd, k - 1, int(rng.integers(0, k))]
    # Every offset of the last information bit in its beat
    chosen += [(k - r) % WORD_BITS for r in range(WORD_BITS) if (k - r) % WORD_BITS < k]
    return chosen


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-jobs", type=int, default=120)
    parser.add_argument("--stream-jobs", type=int, default=40)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    jobs = []
    for code_id in codes.CODES:
        for shortening in shortenings(rng, code_id):
            jobs.append(make_job(rng, code_id, shortening, dirty=rng.random() < 0.5))
    for _ in range(args.random_jobs):
        code_id = int(rng.integers(0, len(codes.CODES)))
        shortening = int(rng.integers(0, codes.CODES[code_id].k))
        jobs.append(make_job(rng, code_id, shortening, dirty=rng.random() < 0.5))
    order = rng.permutation(len(jobs))
    jobs = [jobs[i] for i in order]

    # Back-to-back full-length (1023,813) jobs for the throughput figure
    stream = [make_job(rng, 2, 0, dirty=False) for _ in range(args.stream_jobs)]

    args.out.parent.mkdir(parents=True, exist_ok=True)
    with args.out.open("w") as handle:
        for phase, group in ((0, jobs), (1, stream)):
            for code_id, shortening, aligned, sent, expected in group:
                handle.write(
                    f"{phase} {code_id} {shortening} {len(aligned)} {len(expected)}\n"
                )
                for data, raw in zip(aligned, sent):
                    handle.write(f"{data:08x} {raw:08x}\n")
                for word in expected:
                    handle.write(f"{word:08x}\n")
    print(f"{len(jobs)} random jobs and {len(stream)} stream jobs written to {args.out}")


if __name__ == "__main__":
    main()
