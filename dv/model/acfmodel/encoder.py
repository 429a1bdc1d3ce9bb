"""Systematic encoder and remainder check, bit by bit as the hardware divides."""

import numpy as np

from . import bits as bitmod
from . import codes as codemod


def remainder_by_degree(code, word_by_degree):
    """Remainder of word(X) mod g(X) for degree-ordered words (last axis), bit r at index r."""
    code = codemod.get(code)
    word = np.asarray(word_by_degree, dtype=np.int64)
    return (word @ code.remainder_table.astype(np.int64)) & 1


def remainder(code, shortening, word):
    code = codemod.get(code)
    degrees = bitmod.wire_to_degree(np.asarray(word, dtype=np.uint8), code.n, shortening)
    return remainder_by_degree(code, degrees).astype(np.uint8)


def syndrome_is_zero(code, shortening, word):
    return not remainder(code, shortening, word).any()


def encode_batch(code, shortening, info):
    """Encode frames of k - s information bits (last axis) to n - s codeword bits in wire order."""
    code = codemod.get(code)
    code.check_shortening(shortening)
    info = np.asarray(info, dtype=np.uint8)
    length = code.k - shortening
    if info.shape[-1] != length:
        raise ValueError(f"expected {length} information bits, got {info.shape[-1]}")
    parity_count = code.parity_bits
    # Wire bit t of the information is the coefficient of X^(n-1-s-t)
    info_degrees = np.arange(code.n - 1 - shortening, parity_count - 1, -1)
    table = code.remainder_table[info_degrees].astype(np.int64)
    parity = (info.astype(np.int64) @ table) & 1
    return np.concatenate([info, parity[..., ::-1].astype(np.uint8)], axis=-1)


def encode(code, shortening, info):
    return encode_batch(code, shortening, info)
