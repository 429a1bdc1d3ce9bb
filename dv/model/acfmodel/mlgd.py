"""Two-step majority-logic decoder, the exact rule the hard path implements."""

import numpy as np

from . import bits as bitmod
from . import codes as codemod


def line_parities(code, z_by_degree):
    """S(u) for every line u, last axis."""
    code = codemod.get(code)
    z = np.asarray(z_by_degree, dtype=np.uint8)
    return (z[..., code.line_points].sum(axis=-1) & 1).astype(np.uint8)


def bundle_weights(code, line_parity):
    """W(b), the number of lines of bundle b (u mod (q+1) = b) with S = 1."""
    code = codemod.get(code)
    grouped = line_parity.reshape(line_parity.shape[:-1] + (code.lines_per_bundle, code.bundles))
    return grouped.sum(axis=-2, dtype=np.int64)


def line_errors(code, line_parity, weights):
    """E(u): 1 when more than J1/2 of the J1 check sums on line u are 1."""
    code = codemod.get(code)
    bundle_of_line = np.arange(code.n) % code.bundles
    weight_of_line = weights[..., bundle_of_line]
    ones = np.where(line_parity == 0, weight_of_line, code.q - 1 - weight_of_line)
    return (2 * ones > code.j1).astype(np.uint8)


def decode_by_degree(code, shortening, z_by_degree):
    """Batch decode on degree-ordered words (last axis). Returns (decoded, flip mask)."""
    code = codemod.get(code)
    z = np.array(z_by_degree, dtype=np.uint8)
    z[..., code.n - shortening :] = 0
    parity = line_parities(code, z)
    weights = bundle_weights(code, parity)
    errors = line_errors(code, parity, weights)
    votes = errors[..., code.point_lines].sum(axis=-1, dtype=np.int64)
    flip = (2 * votes > code.q).astype(np.uint8)
    flip[..., code.n - shortening :] = 0
    return z ^ flip, flip


def decode_batch(code, shortening, words):
    """Batch decode in wire order. Returns (decoded, flips per frame)."""
    code = codemod.get(code)
    code.check_shortening(shortening)
    z = bitmod.wire_to_degree(np.asarray(words, dtype=np.uint8), code.n, shortening)
    decoded, flip = decode_by_degree(code, shortening, z)
    return bitmod.degree_to_wire(decoded, code.n, shortening), flip.sum(axis=-1)


def decode(code, shortening, word):
    decoded, flips = decode_batch(code, shortening, word)
    return decoded, int(flips)
