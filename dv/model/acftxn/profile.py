"""Profile words: field decoding and the write check."""

from dataclasses import dataclass

from acfmodel import codes

from . import constants as k

CFG_FIELDS_MASK = 0x0000_0003 | 0x0000_3FF0 | 0x000F_0000 | 0x00F0_0000 | 0x0F00_0000 | 0x7000_0000 | 0x8000_0000
MAP1_MASK = 0xFFFF_1F1F
MAP3_MASK = 0x1F1F_1F1F
WORD_MASKS = (CFG_FIELDS_MASK, MAP1_MASK, MAP3_MASK, MAP3_MASK)
MAP_ENTRY_MIN = 0x10


def merge(old, data, strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask | data & mask) & 0xFFFF_FFFF


def word_is_legal(word_index, value):
    if value & ~WORD_MASKS[word_index]:
        return False
    if word_index == 0:
        code = value & 3
        if code not in codes.CODES:
            return False
        shortening = value >> 4 & 0x3FF
        if shortening > codes.CODES[code].k - 1:
            return False
        # tau keeps its range check in table mode, which ignores it
        for shift in (16, 20, 24):
            field = value >> shift & 0xF
            if not 1 <= field <= 8:
                return False
        return True
    if word_index == 1 and value >> k.LIMIT_LSB > k.LIMIT_MAX:
        return False
    entries = 2 if word_index == 1 else 4
    return all((value >> (8 * i) & 0x1F) != MAP_ENTRY_MIN for i in range(entries))


def cfg_word(code, shortening, kmax=5, tau=4, lam=4, policy=k.POLICY_HARD, algorithm=k.ALGORITHM_MINSUM):
    if algorithm not in k.ALGORITHM_NAMES:
        raise ValueError(f"algorithm {algorithm} is neither min-sum (0) nor table (1)")
    return code | shortening << 4 | kmax << 16 | tau << 20 | lam << 24 | policy << 28 | algorithm << k.ALGORITHM_BIT


def map_entry(value):
    if not -15 <= value <= 15:
        raise ValueError(f"map entry {value} is outside -15..15")
    return value & 0x1F


def map1_word(entries, limit=0):
    """MAP1: the one-read map's two entries and the tracking limit L in [31:16]."""
    entries = list(entries)
    if len(entries) != 2:
        raise ValueError("the one-read map has two entries")
    if not 0 <= limit <= 0xFFFF:
        raise ValueError(f"limit {limit} does not fit the 16-bit field")
    return map_entry(entries[0]) | map_entry(entries[1]) << 8 | limit << k.LIMIT_LSB


def map3_words(entries):
    """MAP3_LO and MAP3_HI for the eight entries of the three-read map."""
    entries = list(entries)
    if len(entries) != 8:
        raise ValueError("the three-read map has eight entries")
    words = [0, 0]
    for index, value in enumerate(entries):
        words[index // 4] |= map_entry(value) << (8 * (index % 4))
    return tuple(words)


def _entry(word, index):
    value = word >> (8 * index) & 0x1F
    return value - 32 if value & 0x10 else value


@dataclass(frozen=True)
class Profile:
    words: tuple
    corrupt: tuple = (False, False, False, False)

    @property
    def code(self):
        return self.words[0] & 3

    @property
    def shortening(self):
        return self.words[0] >> 4 & 0x3FF

    @property
    def policy(self):
        return self.words[0] >> 28 & 7

    @property
    def kmax(self):
        return self.words[0] >> 16 & 0xF

    @property
    def tau(self):
        return self.words[0] >> 20 & 0xF

    @property
    def lam(self):
        return self.words[0] >> 24 & 0xF

    @property
    def algorithm(self):
        return self.words[0] >> k.ALGORITHM_BIT & 1

    @property
    def map1(self):
        return [_entry(self.words[1], index) for index in range(2)]

    @property
    def map3(self):
        return [_entry(self.words[2 + index // 4], index % 4) for index in range(8)]

    @property
    def limit(self):
        """Tracking limit L; 0 turns tracking off for the bank's jobs."""
        return self.words[1] >> k.LIMIT_LSB & 0xFFFF

    @property
    def parity_ok(self):
        return not any(self.corrupt)

    def pass_bits(self, op):
        code = codes.CODES[self.code]
        if op == k.OP_ENCODE:
            return code.k - self.shortening
        return code.n - self.shortening

    def flipped(self, word):
        corrupt = list(self.corrupt)
        corrupt[word] = not corrupt[word]
        return Profile(self.words, tuple(corrupt))

    def written(self, word, value):
        words = list(self.words)
        corrupt = list(self.corrupt)
        words[word] = value
        corrupt[word] = False
        return Profile(tuple(words), tuple(corrupt))


RESET = Profile(k.RESET_PROFILE)
