#!/usr/bin/env python3
"""Soft loader vectors from the reference model: read passes, profile maps and expected groups."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from acfmodel import bits, codes, minsum, tracking  # noqa: E402

LANES = 16
CHAN_LLR_MAX = 15
FLIGHT = 4


def random_map(rng, entries):
    values = rng.integers(-CHAN_LLR_MAX, CHAN_LLR_MAX + 1, entries)
    # Keep a zero entry now and then, whose hard decision is 0
    if rng.random() < 0.2:
        values[int(rng.integers(0, entries))] = 0
    return [int(value) for value in values]


def random_reads(rng, length, three):
    """Read 0 at random, reads 1 and 2 mostly agreeing with it so that every map index occurs."""
    read0 = rng.integers(0, 2, length, dtype=np.uint8)
    if not three:
        return [read0]
    flips1 = (rng.random(length) < 0.3).astype(np.uint8)
    flips2 = (rng.random(length) < 0.3).astype(np.uint8)
    return [read0, read0 ^ flips1, read0 ^ flips2]


def expected_groups(code_id, shortening, reads, map1, map3):
    """Per step: lane LLRs, read 0 bits by lane, remainder-engine word; and the job's count."""
    code = codes.CODES[code_id]
    n = code.n
    if len(reads) == 1:
        chan = minsum.map_one(reads[0], map1)
    else:
        chan = minsum.map_three(reads[0], reads[1], reads[2], map3)
    chan_by_degree = bits.wire_to_degree(chan, n, shortening, fill=CHAN_LLR_MAX)
    read0_by_degree = bits.wire_to_degree(reads[0], n, shortening, fill=0)
    hard_by_degree = (chan_by_degree < 0).astype(np.uint8)
    steps = (n + 1) // LANES
    groups = []
    for step in range(steps):
        base = n - (LANES - 1) - LANES * step
        llrs, read0_mask, data = [], 0, 0
        for lane in range(LANES):
            degree = base + lane
            if degree >= n:
                # The masked lane of step 0 reads as a shortened position
                llr, read0, hard = CHAN_LLR_MAX, 0, 0
            else:
                llr = int(chan_by_degree[degree])
                read0 = int(read0_by_degree[degree])
                hard = int(hard_by_degree[degree])
            llrs.append(llr)
            read0_mask |= read0 << lane
            data |= hard << (LANES - 1 - lane)
        groups.append((llrs, read0_mask, data))
    wire_hard = bits.degree_to_wire(hard_by_degree, n, shortening)
    count = int(np.count_nonzero(wire_hard != reads[0]))
    # The bench counts the up errors from the groups' LLRs and read 0 bits, which must give the
    # tracking model's count, and the acf_mem bench reads the same file, so it carries no up field
    corrected, up = tracking.llr_error_counts(n, shortening, chan_by_degree, reads[0])
    group_up = sum(
        1 for llrs, read0_mask, _ in groups for lane in range(LANES) if llrs[lane] < 0 and not read0_mask >> lane & 1
    )
    if corrected != count or group_up != up:
        raise RuntimeError("tracking model's counts differ from the groups against read 0")
    staging = bits.pack(wire_hard)
    return groups, count, staging


def shortening_choices(rng, k):
    odd = int(rng.integers(0, k // 2)) * 2 + 1
    # Values of s + 1 just below, at and above a word and a half-word boundary exercise the shift
    picks = [0, odd, k - 1, 15, 16, 30, 31]
    picks.append(int(rng.integers(0, k)))
    return sorted({value for value in picks if value < k})


def one_sided_maps(rng, sign):
    """Maps whose every entry has the given sign, so that every hard decision is 1 (sign -1: every
    difference an up error) or 0 (sign +1: none)."""
    map1 = [sign * int(value) for value in rng.integers(1, CHAN_LLR_MAX + 1, 2)]
    map3 = [sign * int(value) for value in rng.integers(1, CHAN_LLR_MAX + 1, 8)]
    return map1, map3


def read1_map(rng):
    """A three-read map whose sign follows read 1 alone (index bit 1), so the hard decisions count
    against read 0 and not against their own sign boundary."""
    return [(-1 if index & 2 else 1) * int(rng.integers(1, CHAN_LLR_MAX + 1)) for index in range(8)]


def write_case(handle, rng, index, code_id, shortening, three, contention, maps=None):
    code = codes.CODES[code_id]
    length = code.n - shortening
    reads = random_reads(rng, length, three)
    map1 = random_map(rng, 2)
    map3 = random_map(rng, 8)
    if maps is not None:
        map1, map3 = maps
    groups, count, staging = expected_groups(code_id, shortening, reads, map1, map3)
    words = (length + 31) // 32
    # Consecutive cases use different job indices, so one can be preloaded while the other loads
    job = index % FLIGHT
    handle.write(f"{code_id} {shortening} {int(three)} {job} {contention} {words} {len(groups)} {count}\n")
    handle.write(" ".join(str(value) for value in map1 + map3) + "\n")
    for bank in range(3):
        if bank < len(reads):
            packed = bits.pack(reads[bank])
        else:
            # Banks the loader must leave alone hold noise
            packed = [int(value) for value in rng.integers(0, 1 << 32, words, dtype=np.uint64)]
        handle.write(" ".join(f"{value:08x}" for value in packed) + "\n")
    handle.write(" ".join(f"{value:08x}" for value in staging) + "\n")
    for llrs, read0_mask, data in groups:
        handle.write(" ".join(str(value) for value in llrs) + f" {read0_mask:04x} {data:04x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path, help="folder for load_vectors.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-cases", type=int, default=60)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    cases = []
    for code_id in codes.CODES:
        for shortening in shortening_choices(rng, codes.CODES[code_id].k):
            for three in (False, True):
                cases.append((code_id, shortening, three, None))
    for _ in range(args.random_cases):
        code_id = int(rng.integers(0, len(codes.CODES)))
        cases.append((code_id, int(rng.integers(0, codes.CODES[code_id].k)), bool(rng.integers(0, 2)), None))

    # Every difference from read 0 in one direction, and a sign boundary at read 1
    for code_id in codes.CODES:
        shortening = int(rng.integers(0, codes.CODES[code_id].k))
        for three in (False, True):
            for sign in (-1, 1):
                cases.append((code_id, shortening, three, one_sided_maps(rng, sign)))
        map3 = read1_map(rng)
        cases.append((code_id, shortening, True, (random_map(rng, 2), map3)))

    args.out.mkdir(parents=True, exist_ok=True)
    path = args.out / "load_vectors.txt"
    with path.open("w") as handle:
        handle.write(f"{len(cases)}\n")
        for index, (code_id, shortening, three, maps) in enumerate(cases):
            # Contention from the output unit's reads of bank 0, in percent of cycles
            contention = [0, 50, 100][index % 3]
            write_case(handle, rng, index, code_id, shortening, three, contention, maps)
    print(f"{len(cases)} load cases written to {path}")


if __name__ == "__main__":
    main()
