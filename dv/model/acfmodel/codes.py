"""Two-fold EG codes on EG*(2, 2^s) for s = 3, 4, 5: base lines and generator polynomials."""

from dataclasses import dataclass, field

import galois
import numpy as np

# Code field value, s, k
CODE_TABLE = {0: (3, 45), 1: (4, 191), 2: (5, 813)}


@dataclass
class Code:
    code_id: int
    s_exp: int
    n: int
    k: int
    q: int
    j1: int
    j2: int
    bundles: int
    lines_per_bundle: int
    base_line: list
    gen_poly: list
    gf: type = field(repr=False)
    exp_table: np.ndarray = field(repr=False)
    log_table: np.ndarray = field(repr=False)
    line_points: np.ndarray = field(repr=False)
    point_lines: np.ndarray = field(repr=False)
    remainder_table: np.ndarray = field(repr=False)

    @property
    def parity_bits(self):
        return self.n - self.k

    def wire_length(self, shortening):
        return self.n - shortening

    def check_shortening(self, shortening):
        if not 0 <= shortening <= self.k - 1:
            raise ValueError(f"shortening {shortening} outside 0..{self.k - 1} for ({self.n},{self.k})")


def _field_tables(s_exp):
    gf = galois.GF(2 ** (2 * s_exp))
    n = gf.order - 1
    alpha = gf.primitive_element
    exp_table = np.array(alpha ** np.arange(n), dtype=np.int64)
    log_table = np.full(gf.order, -1, dtype=np.int64)
    log_table[exp_table] = np.arange(n)
    return gf, exp_table, log_table


def _base_line(gf, s_exp, exp_table, log_table):
    q = 2**s_exp
    n = q * q - 1
    subfield = [gf(0)] + [gf(int(exp_table[i * (q + 1)])) for i in range(q - 1)]
    one = gf(1)
    candidates = []
    # Directions in GF(q) give the line through the origin and 1, so skip them
    for direction in range(q + 1):
        if direction % (q + 1) == 0:
            continue
        c = gf(int(exp_table[direction]))
        points = sorted(int(log_table[int(one + beta * c)]) for beta in subfield)
        candidates.append(points)
    best = min(candidates)
    assert best[0] == 0 and len(best) == q and max(best) < n
    return best


def _two_s_weight(h, s_exp):
    mask = (1 << s_exp) - 1
    return (h & mask) + (h >> s_exp)


def generator_roots(s_exp):
    """Exponents h whose alpha^h is a root of g(X) by the 2^s-weight condition (m = 2)."""
    q = 2**s_exp
    n = q * q - 1
    roots = []
    for h in range(n):
        weights = [_two_s_weight((h << l) % n, s_exp) for l in range(2 * s_exp)]
        top = max(weights)
        if 0 < top < (q - 1):
            roots.append(h)
    return roots


def _field_multiply(a, b, exp_table, log_table):
    if a == 0 or b == 0:
        return 0
    n = len(exp_table)
    return int(exp_table[(log_table[a] + log_table[b]) % n])


def _gen_poly(s_exp, exp_table, log_table):
    # Plain table arithmetic here, because galois compiles its polynomial code on first use
    # and that would cost every importer several seconds; check_codes redoes it in galois.
    coeffs = [1]
    for h in generator_roots(s_exp):
        root = int(exp_table[h])
        shifted = [0] + coeffs
        scaled = [_field_multiply(c, root, exp_table, log_table) for c in coeffs] + [0]
        coeffs = [a ^ b for a, b in zip(shifted, scaled)]
    if any(c not in (0, 1) for c in coeffs):
        raise RuntimeError("g(X) from the root condition has coefficients outside GF(2)")
    return coeffs


def remainder_table_for(gen_poly, n):
    """Row i holds X^i mod g(X), bit r at index r."""
    parity = len(gen_poly) - 1
    g_low = np.array(gen_poly[:parity], dtype=np.uint8)
    table = np.zeros((n, parity), dtype=np.uint8)
    state = np.zeros(parity, dtype=np.uint8)
    state[0] = 1
    for i in range(n):
        table[i] = state
        carry = state[-1]
        state = np.roll(state, 1)
        state[0] = 0
        if carry:
            state ^= g_low
    return table


def _build(code_id):
    s_exp, k = CODE_TABLE[code_id]
    gf, exp_table, log_table = _field_tables(s_exp)
    q = 2**s_exp
    n = q * q - 1
    base = _base_line(gf, s_exp, exp_table, log_table)
    gen = _gen_poly(s_exp, exp_table, log_table)
    offsets = np.array(base, dtype=np.int64)
    line_points = (np.arange(n)[:, None] + offsets[None, :]) % n
    point_lines = (np.arange(n)[:, None] - offsets[None, :]) % n
    return Code(
        code_id=code_id,
        s_exp=s_exp,
        n=n,
        k=k,
        q=q,
        j1=q - 2,
        j2=q,
        bundles=q + 1,
        lines_per_bundle=q - 1,
        base_line=base,
        gen_poly=gen,
        gf=gf,
        exp_table=exp_table,
        log_table=log_table,
        line_points=line_points,
        point_lines=point_lines,
        remainder_table=remainder_table_for(gen, n),
    )


CODES = {code_id: _build(code_id) for code_id in CODE_TABLE}


def code_by_n(n):
    for code in CODES.values():
        if code.n == n:
            return code
    raise KeyError(f"no code of length {n}")


def get(code):
    """Accept a code field value, a length or a Code object."""
    if isinstance(code, Code):
        return code
    if code in CODES:
        return CODES[code]
    return code_by_n(code)
