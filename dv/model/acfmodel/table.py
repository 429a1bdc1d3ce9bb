"""Table-based Table I decoder: phi from two 64-entry tables, in the RTL's fixed point."""

import numpy as np

from . import bits as bitmod
from .minsum import DEFAULT_FIXED, _bundle_totals, _prepare, _run, _saturate, _signed, phi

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
    # v = 0 stands for every sum below half a phi LSB, so we evaluate it at a quarter LSB instead of
    # taking the saturated phi(0)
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


def forward(value):
    """F of a signed working value, its magnitude saturated at 63."""
    return F[np.minimum(np.abs(value), MAGNITUDE_MAX)]


def inverse(phi_sum):
    """G of a phi sum saturated at 63."""
    return G[np.minimum(phi_sum, PHI_MAX)]


# Fixed point, Table I with the tables

FIXED = DEFAULT_FIXED
PHI_SUM_LOW_BITS = 5


def table_line_phase(code, llr):
    """Per line: sign product, own sign and own phi of tap 0, S, the line value and the message fields."""
    taps = llr[..., code.line_points]
    negative = taps < 0
    sign_product = (negative.sum(axis=-1) & 1).astype(bool)
    phi_taps = forward(taps)
    phi_sum = phi_taps.sum(axis=-1)
    min1 = inverse(phi_sum)
    line_value = _signed(sign_product, min1)
    totals = _saturate(_bundle_totals(code, line_value), FIXED.bundle_max)
    return {
        "sign_product": sign_product,
        "own_sign": negative[..., 0],
        "own_phi": phi_taps[..., 0],
        "phi_sum": phi_sum,
        "min1": min1,
        "min2": phi_sum >> PHI_SUM_LOW_BITS,
        "min_index": phi_sum & ((1 << PHI_SUM_LOW_BITS) - 1),
        "line_value": line_value,
        "bundle_total": totals,
    }


def table_terms(code, lines):
    """Sign (True for negative) and magnitude of each of a bit's q terms, bits on the first axis after
    the frames. Bit j takes its own sign and own phi from line j's message, as the RTL does, and
    never reads its working LLR."""
    line_of = code.point_lines
    line_value = lines["line_value"][..., line_of]
    total = lines["bundle_total"][..., line_of % code.bundles]
    super_value = _saturate(total - line_value, FIXED.svn_max)

    # t goes negative only when own_phi does not match the line sums (an upset working LLR), and
    # is clamped at 0 there instead of wrapping
    own_phi = lines["own_phi"][..., None]
    extrinsic = lines["phi_sum"][..., line_of] - own_phi + forward(super_value)
    extrinsic = np.maximum(extrinsic, 0)

    magnitude = inverse(extrinsic)
    negative = lines["sign_product"][..., line_of] ^ lines["own_sign"][..., None] ^ (super_value < 0)
    return negative, magnitude


def table_bit_phase(code, shortening, chan, lines, lambda8):
    """New working LLRs from the line messages and the widened channel LLRs."""
    negative, magnitude = table_terms(code, lines)
    update = chan + _signed(negative, magnitude).sum(axis=-1)
    update = _saturate(update, FIXED.update_max)

    scaled = np.minimum(FIXED.scale(np.abs(update), lambda8), FIXED.llr_max)
    new_llr = _signed(update < 0, scaled)
    new_llr[..., code.n - shortening :] = FIXED.llr_max
    return new_llr


def decode_table_batch(code, shortening, chan_llr, kmax, lambda8, trace=None):
    """Frames on the first axis. Returns (bits in wire order, iterations, ok, final working LLRs by degree)."""
    if not 1 <= lambda8 <= 8:
        raise ValueError("lambda8 must be 1..8")
    code, chan = _prepare(code, shortening, np.asarray(chan_llr, dtype=np.int64), fill=FIXED.chan_max)
    if np.abs(chan).max() > FIXED.chan_max:
        raise ValueError("channel LLR outside the 5-bit range")

    def iterate(llr, chan_active, k):
        lines = table_line_phase(code, llr)
        new_llr = table_bit_phase(code, shortening, chan_active, lines, lambda8)
        if trace is not None:
            trace.append({"iteration": k, "llr_in": llr.copy(), **lines, "llr_out": new_llr.copy()})
        return new_llr

    working = FIXED.widen(chan)
    hard, iterations, ok, llr = _run(code, shortening, working, kmax, iterate)
    return bitmod.degree_to_wire(hard, code.n, shortening), iterations, ok, llr


def decode_table(code, shortening, chan_llr, kmax, lambda8, trace=None):
    bits, iterations, ok, _ = decode_table_batch(code, shortening, np.asarray(chan_llr)[None, :], kmax, lambda8, trace)
    return bits[0], int(iterations[0]), bool(ok[0])
