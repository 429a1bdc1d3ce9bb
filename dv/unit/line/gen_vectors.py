#!/usr/bin/env python3
"""Words and expected line messages for the acf_line unit testbench, from the reference model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from acfmodel import codes, minsum, table  # noqa: E402

FIXED = minsum.DEFAULT_FIXED
LLR_MAX = FIXED.llr_max
CHAN_MAX = FIXED.chan_max

# line_msg_t fields, most significant first
INDEX_BITS = 5
MAG_BITS = FIXED.msg_mag_width
MIN2_SHIFT = INDEX_BITS
MIN1_SHIFT = MIN2_SHIFT + MAG_BITS
SIGN_SHIFT = MIN1_SHIFT + MAG_BITS
OWN_PHI_SHIFT = SIGN_SHIFT + 1
OWN_SHIFT = OWN_PHI_SHIFT + table.PHI_WIDTH
MSG_HEX_DIGITS = (OWN_SHIFT + 4) // 4

MINSUM = 0
TABLE = 1

# Tie values stay below the background, so a tied pair is the minimum of its line
TIE_TOP = 12
BACKGROUND_LOW = 16
TIE_ATTEMPTS = 5000
CONTEXTS = 3

# Magnitudes around which a line's S is near 63, the largest input of G, for q = 8, 16 and 32
BOUNDARY_CENTRE = {8: 5, 16: 8, 32: 11}
BOUNDARY_SPREAD = 3


def pack_messages(code, llr, tau8, algorithm):
    if algorithm == TABLE:
        lines = table.table_line_phase(code, llr)
        own_phi = lines["own_phi"].astype(np.int64)
    else:
        lines = minsum.fixed_line_phase(code, llr, tau8)
        own_phi = np.zeros(code.n, dtype=np.int64)
    own = (llr < 0).astype(np.int64)
    return (
        (own << OWN_SHIFT)
        | (own_phi << OWN_PHI_SHIFT)
        | (lines["sign_product"].astype(np.int64) << SIGN_SHIFT)
        | (lines["min1"].astype(np.int64) << MIN1_SHIFT)
        | (lines["min2"].astype(np.int64) << MIN2_SHIFT)
        | lines["min_index"].astype(np.int64)
    )


class CaseSet:
    def __init__(self, rng):
        self.rng = rng
        self.cases = []
        self.tally = {}

    def next_tau(self):
        # Every tau from 1 to 8 turns up on every code
        return len(self.cases) % minsum.SCALE_ONE + 1

    def add(self, kind, code_id, algorithm, first, shortening, values, llr):
        code = codes.CODES[code_id]
        tau8 = self.next_tau()
        expected = pack_messages(code, llr, tau8, algorithm)
        self.cases.append((kind, code_id, tau8, first, shortening, algorithm, values, expected))
        name = f"{kind} ({'table' if algorithm == TABLE else 'min-sum'})"
        self.tally[name] = self.tally.get(name, 0) + 1

    def add_working(self, kind, code_id, shortening, llr, algorithm=MINSUM):
        code = codes.CODES[code_id]
        llr = np.asarray(llr, dtype=np.int64).copy()
        llr[code.n - shortening :] = LLR_MAX
        if np.abs(llr).max() > LLR_MAX:
            raise ValueError("working LLR outside -63..63")
        self.add(kind, code_id, algorithm, 0, shortening, llr, llr)
        return llr

    def add_channel(self, kind, code_id, shortening, chan, algorithm=MINSUM):
        code = codes.CODES[code_id]
        chan = np.asarray(chan, dtype=np.int64).copy()
        chan[code.n - shortening :] = CHAN_MAX
        self.add(kind, code_id, algorithm, 1, shortening, chan, FIXED.widen(chan))

    def write(self, path):
        with open(path, "w") as out:
            out.write(f"{len(self.cases)}\n")
            for kind, code_id, tau8, first, shortening, algorithm, values, expected in self.cases:
                out.write(f"{kind} {code_id} {tau8} {first} {shortening} {algorithm}\n")
                out.write(" ".join(str(int(v)) for v in values) + "\n")
                out.write(" ".join(f"{int(e):0{MSG_HEX_DIGITS}x}" for e in expected) + "\n")

    def line_count(self):
        return sum(len(case[6]) for case in self.cases)


def signed(rng, magnitude):
    return np.where(rng.integers(0, 2, np.shape(magnitude)) == 1, -magnitude, magnitude)


def tie_word(rng, code, shortening, pairs):
    """A word in which line u_i has its minimum tied between points k_i and k'_i > k_i, for each
    requested (k_i, k'_i), and no other small value sits on any of these lines."""
    n, q = code.n, code.q
    base = np.asarray(code.base_line)
    llr = signed(rng, rng.integers(BACKGROUND_LOW, LLR_MAX + 1, n))
    small = set()
    targets = []
    for low, high in pairs:
        for _ in range(TIE_ATTEMPTS):
            line = int(rng.integers(0, n))
            points = [int(p) for p in code.line_points[line][[low, high]]]
            if any(p >= n - shortening for p in points) or line in [t[0] for t in targets]:
                continue
            on_line = {int(p) for p in code.line_points[line]}
            if small & on_line:
                continue
            # The new points must not land on an earlier target line
            if any(((p - t[0]) % n) in base for p in points for t in targets):
                continue
            break
        else:
            raise RuntimeError(f"no free line for a tie at k = {low}, {high} on ({n},{code.k})")
        value = int(rng.integers(0, TIE_TOP + 1))
        for p in points:
            llr[p] = value if rng.integers(0, 2) else -value
            small.add(p)
        targets.append((line, low))
    return llr, targets


def check_ties(code, llr, targets, shortening):
    llr = llr.copy()
    llr[code.n - shortening :] = LLR_MAX
    magnitude = np.abs(llr[code.line_points])
    for line, low in targets:
        ordered = np.sort(magnitude[line])
        if ordered[0] != ordered[1] or int(np.argmin(magnitude[line])) != low:
            raise RuntimeError(f"line {line} lost its tie at k = {low}")


def boundary_word(rng, code):
    """Magnitudes at which the sum of F over a line falls on both sides of 63."""
    centre = BOUNDARY_CENTRE[code.q]
    magnitude = rng.integers(centre - BOUNDARY_SPREAD, centre + BOUNDARY_SPREAD + 1, code.n)
    llr = signed(rng, magnitude)
    phi_sum = table.table_line_phase(code, llr)["phi_sum"]
    if not (phi_sum < table.PHI_MAX).any() or not (phi_sum > table.PHI_MAX).any():
        raise RuntimeError(f"no line of ({code.n},{code.k}) on one side of S = 63")
    return llr


def build(rng):
    cs = CaseSet(rng)

    # A channel word of the longest code in each of the three contexts first, so that every message
    # slot holds a written word with its parity before a bit phase reads it
    longest = max(codes.CODES, key=lambda code_id: codes.CODES[code_id].n)
    for _ in range(CONTEXTS):
        chan = rng.integers(-CHAN_MAX, CHAN_MAX + 1, codes.CODES[longest].n)
        cs.add_channel("channel_first", longest, 0, chan)

    for code_id, code in codes.CODES.items():
        n, k, q = code.n, code.k, code.q
        some = int(rng.integers(1, k - 1))

        # Random words
        for shortening in (0, some, k - 1):
            cs.add_working("random", code_id, shortening, rng.integers(-LLR_MAX, LLR_MAX + 1, n))

        # Saturation at both ends
        cs.add_working("all_plus", code_id, 0, np.full(n, LLR_MAX))
        cs.add_working("all_minus", code_id, 0, np.full(n, -LLR_MAX))
        cs.add_working("mixed_ends", code_id, some, signed(rng, np.full(n, LLR_MAX)))
        cs.add_working("all_minus_shortened", code_id, some, np.full(n, -LLR_MAX))

        # Equal magnitudes everywhere, so every line ties across all its points
        cs.add_working("equal", code_id, 0, signed(rng, np.full(n, int(rng.integers(1, LLR_MAX)))))

        # Zero is positive for the sign product
        cs.add_working("zero", code_id, 0, np.zeros(n, dtype=np.int64))
        cs.add_working("near_zero", code_id, some, rng.integers(-2, 3, n))
        cs.add_working("zero_or_minus", code_id, 0, rng.choice([0, -1, -LLR_MAX], n))

        # Ties: every k as the lower point, then every k as the higher point
        lower = [(low, int(rng.integers(low + 1, q))) for low in range(q - 1)]
        higher = [(int(rng.integers(0, high)), high) for high in range(1, q)]
        for kind, pairs, shortening in (("tie_low", lower, 0), ("tie_high", higher, some // 4)):
            llr, targets = tie_word(rng, code, shortening, pairs)
            check_ties(code, llr, targets, shortening)
            cs.add_working(kind, code_id, shortening, llr)

        # First line phase from the channel ring
        cs.add_channel("channel", code_id, 0, rng.integers(-CHAN_MAX, CHAN_MAX + 1, n))
        cs.add_channel("channel", code_id, some, rng.integers(-CHAN_MAX, CHAN_MAX + 1, n))
        cs.add_channel("channel_ends", code_id, 0, rng.choice([-CHAN_MAX, 0, CHAN_MAX], n))

        # Table mode: random words, both saturations, zeros (F(0) = 63, so S saturates G), S on
        # both sides of 63, shortening (F(63) = 0) and the first line phase, whose own phi is F(4|c|)
        for shortening in (0, some, k - 1):
            cs.add_working("random", code_id, shortening, rng.integers(-LLR_MAX, LLR_MAX + 1, n), TABLE)
        cs.add_working("all_plus", code_id, 0, np.full(n, LLR_MAX), TABLE)
        cs.add_working("mixed_ends", code_id, some, signed(rng, np.full(n, LLR_MAX)), TABLE)
        cs.add_working("zero", code_id, 0, np.zeros(n, dtype=np.int64), TABLE)
        cs.add_working("near_zero", code_id, some, rng.integers(-2, 3, n), TABLE)
        cs.add_working("zero_or_minus", code_id, 0, rng.choice([0, -1, -LLR_MAX], n), TABLE)
        cs.add_working("phi_boundary", code_id, 0, boundary_word(rng, code), TABLE)
        cs.add_working("phi_boundary", code_id, some, boundary_word(rng, code), TABLE)
        cs.add_channel("channel", code_id, 0, rng.integers(-CHAN_MAX, CHAN_MAX + 1, n), TABLE)
        cs.add_channel("channel", code_id, some, rng.integers(-CHAN_MAX, CHAN_MAX + 1, n), TABLE)
        cs.add_channel("channel_ends", code_id, 0, rng.choice([-CHAN_MAX, 0, CHAN_MAX], n), TABLE)

    # The words after the first ones go in random order, so that the phases that follow each other
    # differ in context, code, algorithm and tau
    head = cs.cases[:CONTEXTS]
    tail = cs.cases[CONTEXTS:]
    cs.cases = head + [tail[index] for index in rng.permutation(len(tail))]
    return cs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    cases = build(np.random.default_rng(args.seed))
    cases.write(args.out / "vectors.txt")
    for kind, count in cases.tally.items():
        print(f"{kind}: {count}")
    print(f"{len(cases.cases)} words, {cases.line_count()} lines in {args.out}")


if __name__ == "__main__":
    main()
