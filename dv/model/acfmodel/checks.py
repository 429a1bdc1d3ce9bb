"""Geometry and galois checks of the three codes. Each check returns a list of problems."""

import galois
import numpy as np

from . import codes as codemod


def _all_lines(code):
    """Every line of EG*(2, q) not through the origin, as (exponent set, direction class)."""
    gf = code.gf
    q = code.q
    subfield = gf([0] + [int(code.exp_table[i * (q + 1)]) for i in range(q - 1)])
    elements = gf(np.arange(gf.order))
    lines = {}
    for direction in range(q + 1):
        c = gf(int(code.exp_table[direction]))
        cosets = elements[:, None] + subfield[None, :] * c
        for row in np.asarray(cosets, dtype=np.int64):
            if (row == 0).any():
                continue
            points = frozenset(int(p) for p in code.log_table[row])
            lines[points] = direction
    return lines


def check_lines(code):
    """Line u is the base line shifted by u, for exactly one u, and parallelism is u mod (q+1)."""
    code = codemod.get(code)
    problems = []
    n, q = code.n, code.q
    lines = _all_lines(code)
    if len(lines) != n:
        problems.append(f"({n},{code.k}): found {len(lines)} lines not through the origin, expected {n}")

    shifted = [frozenset(int(p) for p in code.line_points[u]) for u in range(n)]
    if len(set(shifted)) != n:
        problems.append(f"({n},{code.k}): base line shifts repeat, so some line has two indices")
    if set(shifted) != set(lines):
        problems.append(f"({n},{code.k}): the shifts of the base line are not the lines of EG*(2,{q})")
        return problems

    base_direction = lines[shifted[0]]
    for u in range(n):
        if lines[shifted[u]] % (q + 1) != (base_direction + u) % (q + 1):
            problems.append(f"({n},{code.k}): line {u} has direction {lines[shifted[u]]}, not base + u mod {q + 1}")
            break

    incidence = np.zeros((n, n), dtype=np.int64)
    incidence[np.arange(n)[:, None], code.line_points] = 1
    overlap = incidence @ incidence.T
    u = np.arange(n)
    same = u[:, None] == u[None, :]
    parallel = (u[:, None] - u[None, :]) % (q + 1) == 0
    expected = np.where(same, q, np.where(parallel, 0, 1))
    if not np.array_equal(overlap, expected):
        bad = np.argwhere(overlap != expected)[0]
        problems.append(
            f"({n},{code.k}): lines {bad[0]} and {bad[1]} share {overlap[bad[0], bad[1]]} points, "
            f"expected {expected[bad[0], bad[1]]}"
        )
    bundle_sizes = np.bincount(u % (q + 1))
    if len(bundle_sizes) != q + 1 or (bundle_sizes != q - 1).any():
        problems.append(f"({n},{code.k}): bundles are not {q + 1} groups of {q - 1} lines")
    return problems


def frame_matrix(code):
    """Incidence vectors of every pair of distinct parallel lines, one row per (1,2)-frame."""
    code = codemod.get(code)
    n = code.n
    incidence = np.zeros((n, n), dtype=np.uint8)
    incidence[np.arange(n)[:, None], code.line_points] = 1
    rows = []
    for bundle in range(code.bundles):
        members = np.arange(bundle, n, code.bundles)
        for i, first in enumerate(members):
            for second in members[i + 1 :]:
                rows.append(incidence[first] ^ incidence[second])
    return np.array(rows, dtype=np.uint8)


def check_frame_matrix(code):
    code = codemod.get(code)
    problems = []
    frames = frame_matrix(code)
    q = code.q
    expected_rows = code.bundles * (q - 1) * (q - 2) // 2
    if frames.shape[0] != expected_rows:
        problems.append(f"({code.n},{code.k}): {frames.shape[0]} frames, expected {expected_rows}")
    rank = int(np.linalg.matrix_rank(galois.GF2(frames)))
    if rank != code.n - code.k:
        problems.append(f"({code.n},{code.k}): GF(2) rank of the frame matrix is {rank}, expected {code.n - code.k}")
    remainders = (frames.astype(np.int64) @ code.remainder_table.astype(np.int64)) & 1
    if remainders.any():
        problems.append(f"({code.n},{code.k}): {int(remainders.any(axis=1).sum())} frame rows are not multiples of g(X)")
    return problems, rank


def galois_generator(code):
    """g(X) from the root condition, multiplied out in galois and brought down to GF(2)."""
    code = codemod.get(code)
    roots = code.gf(code.exp_table[codemod.generator_roots(code.s_exp)].tolist())
    product = galois.Poly.Roots(roots, field=code.gf)
    coeffs = np.asarray(product.coeffs, dtype=np.int64)
    if ((coeffs != 0) & (coeffs != 1)).any():
        return None
    return galois.Poly(coeffs.tolist(), field=galois.GF2)


def check_generator(code):
    code = codemod.get(code)
    problems = []
    name = f"({code.n},{code.k})"
    g = galois_generator(code)
    if g is None:
        return [f"{name}: g(X) from the root condition is not binary"]
    if g.degree != code.n - code.k:
        problems.append(f"{name}: deg g = {g.degree}, expected {code.n - code.k}")
    x_n_plus_1 = galois.Poly.Degrees([code.n, 0], field=galois.GF2)
    if x_n_plus_1 % g != galois.Poly.Zero(galois.GF2):
        problems.append(f"{name}: g(X) does not divide X^{code.n} + 1")
    if [int(c) for c in g.coeffs[::-1]] != code.gen_poly:
        problems.append(f"{name}: the model's g(X) differs from the galois product")
    for i in range(code.n):
        expected = galois.Poly.Degrees([i], field=galois.GF2) % g
        row = np.zeros(code.n - code.k, dtype=np.uint8)
        coeffs = expected.coeffs[::-1]
        row[: len(coeffs)] = np.asarray(coeffs, dtype=np.uint8)
        if not np.array_equal(row, code.remainder_table[i]):
            problems.append(f"{name}: remainder table row X^{i} disagrees with galois")
            break
    if code.n == 63:
        # galois.BCH builds its own GF(2^6) from x^6 + x + 1 unless told otherwise, and the
        # primitive BCH code that equals this one is the one over our field and alpha.
        bch = galois.BCH(63, 45, extension_field=code.gf)
        if [int(c) for c in bch.generator_poly.coeffs[::-1]] != code.gen_poly:
            problems.append(f"{name}: g(X) differs from galois.BCH(63, 45) over the same GF(2^6)")
    return problems


def run_all(selected=None, frames=True):
    """All checks on the selected codes (default all). Returns {code_id: [problems]}."""
    results = {}
    for code_id in selected if selected is not None else sorted(codemod.CODES):
        code = codemod.CODES[code_id]
        problems = check_lines(code) + check_generator(code)
        if frames:
            problems += check_frame_matrix(code)[0]
        results[code_id] = problems
    return results
