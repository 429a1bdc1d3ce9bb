#!/usr/bin/env python3
"""Confirm the geometry and the generator polynomials of the three codes with galois."""

import sys

import galois

from acfmodel import checks, codes


def main():
    failed = False
    for code_id, code in sorted(codes.CODES.items()):
        name = f"({code.n},{code.k})"
        problems = checks.check_lines(code) + checks.check_generator(code)
        frame_problems, rank = checks.check_frame_matrix(code)
        problems += frame_problems
        print(f"{name} q={code.q} base line {code.base_line}")
        print(f"{name} deg g = {len(code.gen_poly) - 1}, frame matrix rank {rank}, n - k = {code.n - code.k}")
        for problem in problems:
            print(f"FAIL {problem}")
        if problems:
            failed = True
        else:
            print(f"{name} ok: shifted base lines, parallel classes, frame rank, g(X)")

    default_bch = galois.BCH(63, 45).generator_poly.coeffs[::-1].tolist()
    if default_bch != codes.CODES[0].gen_poly:
        print(
            "note: galois.BCH(63, 45) with its own default field (x^6 + x + 1) gives another, equivalent "
            "generator; the comparison above uses GF(2^6) with galois's default field and primitive element"
        )

    if failed:
        print("check_codes: FAILED")
        return 1
    print("check_codes: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
