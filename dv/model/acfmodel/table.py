"""Table-based Table I decoder: phi from two 64-entry tables, in the RTL's fixed point."""

import numpy as np

from .minsum import phi

PHI_WIDTH = 6
PHI_FRAC_BITS = 4
PHI_MAX = (1 << PHI_WIDTH) - 1
MAGNITUDE_MAX = 63

# Working LLRs carry two fractional bits, so one working LSB is a quarter of the channel unit (1 nat)
LLR_FRAC_BITS = 2

# The largest channel LLR (15) as it enters the working state, which a shortened position also holds
CHANNEL_TOP = 15 << LLR_FRAC_BITS


def _round_half_up(values):
    return np.floor(np.asarray(values, dtype=np.float64) + 0.5).astype(np.int64)


def _forward_table():
    magnitude = np.arange(MAGNITUDE_MAX + 1)
    table = np.empty(MAGNITUDE_MAX + 1, dtype=np.int64)
    table[0] = PHI_MAX
    exact = phi(magnitude[1:] / (1 << LLR_FRAC_BITS))
    table[1:] = np.minimum(PHI_MAX, _round_half_up(exact * (1 << PHI_FRAC_BITS)))
    return table


def _inverse_table():
    value = np.arange(PHI_MAX + 1, dtype=np.float64)
    # v = 0 stands for every sum below half a phi LSB, and we evaluate it at a quarter LSB. Taking
    # phi(0) there instead (63) makes the decoder lose about 0.2 dB.
    value[0] = 0.25
    exact = phi(value / (1 << PHI_FRAC_BITS))
    table = np.minimum(MAGNITUDE_MAX, _round_half_up(exact * (1 << LLR_FRAC_BITS)))
    return table


def check_properties(forward, inverse):
    """Return the list of broken table properties (empty when both hold)."""
    broken = []
    if np.any(forward[CHANNEL_TOP:] != 0):
        broken.append(f"property A: F(m) is not 0 for every m >= {CHANNEL_TOP}")
    if inverse[PHI_MAX] != 0:
        broken.append(f"property B: G({PHI_MAX}) is not 0")
    return broken


F = _forward_table()
G = _inverse_table()
F.setflags(write=False)
G.setflags(write=False)
