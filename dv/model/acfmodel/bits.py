"""Wire order, degree order and 32-bit packing."""

import numpy as np

WORD_BITS = 32


def pack(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    words = []
    for start in range(0, len(bits), WORD_BITS):
        chunk = bits[start : start + WORD_BITS]
        value = 0
        for offset, bit in enumerate(chunk):
            value |= int(bit & 1) << offset
        words.append(value)
    return words


def unpack(words, nbits):
    out = np.zeros(nbits, dtype=np.uint8)
    for t in range(nbits):
        out[t] = (int(words[t // WORD_BITS]) >> (t % WORD_BITS)) & 1
    return out


def wire_to_degree(values, n, shortening, fill=0):
    """Wire order (X^(n-1-s) first) to an array indexed by degree; shortened degrees get fill.

    Works on the last axis, so a batch of frames can go through at once.
    """
    values = np.asarray(values)
    length = n - shortening
    if values.shape[-1] != length:
        raise ValueError(f"expected {length} wire positions, got {values.shape[-1]}")
    out = np.full(values.shape[:-1] + (n,), fill, dtype=values.dtype)
    out[..., :length] = values[..., ::-1]
    return out


def degree_to_wire(values, n, shortening):
    values = np.asarray(values)
    return values[..., : n - shortening][..., ::-1].copy()
