"""Two-step iterative decoders: min-sum in fixed point (the RTL's arithmetic) and two float references."""

from dataclasses import dataclass

import numpy as np

from . import bits as bitmod
from . import codes as codemod
from . import encoder

SCALE_SHIFT = 3
SCALE_ONE = 1 << SCALE_SHIFT
FLOAT_SHORTENED_LLR = 1.0e9


@dataclass(frozen=True)
class FixedPoint:
    """Widths in bits. Signed values saturate symmetrically at +-(2^(w-1) - 1).

    Working LLRs carry llr_frac_bits below the channel LLR's unit, so a channel LLR c enters
    the working state and the bit update as c << llr_frac_bits.
    """

    chan_llr_width: int = 5
    llr_frac_bits: int = 2
    llr_width: int = 7
    msg_mag_width: int = 6
    bundle_sum_width: int = 12
    svn_width: int = 10
    update_sum_width: int = 13
    round_half_up: bool = True

    @property
    def chan_max(self):
        return (1 << (self.chan_llr_width - 1)) - 1

    @property
    def llr_max(self):
        return (1 << (self.llr_width - 1)) - 1

    @property
    def msg_mag_max(self):
        return (1 << self.msg_mag_width) - 1

    @property
    def bundle_max(self):
        return (1 << (self.bundle_sum_width - 1)) - 1

    @property
    def svn_max(self):
        return (1 << (self.svn_width - 1)) - 1

    @property
    def update_max(self):
        return (1 << (self.update_sum_width - 1)) - 1

    def scale(self, magnitude, factor8):
        """Magnitude times factor8/8, rounded half up or floored."""
        bias = SCALE_ONE // 2 if self.round_half_up else 0
        return (magnitude * factor8 + bias) >> SCALE_SHIFT

    def widen(self, chan):
        return np.asarray(chan, dtype=np.int64) << self.llr_frac_bits

    @classmethod
    def for_llr(cls, llr_width, llr_frac_bits, max_q=32, round_half_up=True, chan_llr_width=5):
        """Widths that make every step after the line minimum exact for an LLR width."""
        mag = llr_width - 1
        lines_per_bundle = max_q - 1
        chan_top = ((1 << (chan_llr_width - 1)) - 1) << llr_frac_bits
        update_top = chan_top + max_q * ((1 << mag) - 1)
        return cls(
            chan_llr_width=chan_llr_width,
            llr_frac_bits=llr_frac_bits,
            llr_width=llr_width,
            msg_mag_width=mag,
            bundle_sum_width=(lines_per_bundle * ((1 << mag) - 1)).bit_length() + 1,
            svn_width=mag + 3 + 1,
            update_sum_width=update_top.bit_length() + 1,
            round_half_up=round_half_up,
        )


DEFAULT_FIXED = FixedPoint()


def _saturate(values, limit):
    return np.clip(values, -limit, limit)


def _signed(negative, magnitude):
    return np.where(negative, -magnitude, magnitude)


# Channel LLR maps


def map_one(read0, map1):
    table = np.asarray(map1, dtype=np.int64)
    return table[np.asarray(read0, dtype=np.int64)]


def map_three(read0, read1, read2, map3):
    table = np.asarray(map3, dtype=np.int64)
    index = (
        np.asarray(read0, dtype=np.int64)
        + 2 * np.asarray(read1, dtype=np.int64)
        + 4 * np.asarray(read2, dtype=np.int64)
    )
    return table[index]


def quantize_channel(values, scale, fixed=DEFAULT_FIXED):
    """Round values * scale to the nearest integer and clip to the channel LLR range."""
    levels = np.floor(np.asarray(values, dtype=np.float64) * scale + 0.5)
    return np.clip(levels, -fixed.chan_max, fixed.chan_max).astype(np.int64)


# Shared control


def _hard(llr):
    # Zero counts as positive, so a zero LLR decides bit 0
    return (llr < 0).astype(np.uint8)


def _run(code, shortening, chan_by_degree, kmax, iterate):
    """Syndrome before every iteration, stop at zero or after kmax iterations."""
    if not 1 <= kmax <= 8:
        raise ValueError("kmax must be 1..8")
    frames = chan_by_degree.shape[0]
    llr = chan_by_degree.copy()
    iterations = np.zeros(frames, dtype=np.int64)
    done = np.zeros(frames, dtype=bool)
    active = np.arange(frames)
    for k in range(kmax + 1):
        syndrome = encoder.remainder_by_degree(code, _hard(llr[active])).any(axis=-1)
        finished = ~syndrome
        done[active[finished]] = True
        iterations[active[finished]] = k
        active = active[syndrome]
        if k == kmax or active.size == 0:
            break
        llr[active] = iterate(llr[active], chan_by_degree[active], k)
    iterations[active] = kmax
    return _hard(llr), iterations, done, llr


def _prepare(code, shortening, chan_llr, fill):
    code = codemod.get(code)
    code.check_shortening(shortening)
    chan = np.atleast_2d(np.asarray(chan_llr))
    chan_by_degree = bitmod.wire_to_degree(chan, code.n, shortening, fill=fill)
    return code, chan_by_degree


def _bundle_totals(code, line_value):
    grouped = line_value.reshape(line_value.shape[:-1] + (code.lines_per_bundle, code.bundles))
    return grouped.sum(axis=-2, dtype=line_value.dtype)


# Fixed point, Table II


def fixed_line_phase(code, llr, tau8, fixed=DEFAULT_FIXED):
    """Per line: sign product, tau x min1, tau x min2, min index (first lane wins a tie), line value."""
    taps = llr[..., code.line_points]
    negative = taps < 0
    sign_product = (negative.sum(axis=-1) & 1).astype(bool)
    magnitude = np.abs(taps)
    min_index = np.argmin(magnitude, axis=-1)
    ordered = np.partition(magnitude, 1, axis=-1)
    min1 = ordered[..., 0]
    min2 = ordered[..., 1]
    scaled1 = np.minimum(fixed.scale(min1, tau8), fixed.msg_mag_max)
    scaled2 = np.minimum(fixed.scale(min2, tau8), fixed.msg_mag_max)
    line_value = _signed(sign_product, scaled1)
    totals = _saturate(_bundle_totals(code, line_value), fixed.bundle_max)
    return {
        "sign_product": sign_product,
        "min1": scaled1,
        "min2": scaled2,
        "min_index": min_index,
        "line_value": line_value,
        "bundle_total": totals,
    }


def fixed_bit_phase(code, shortening, llr, chan, lines, tau8, lambda8, fixed=DEFAULT_FIXED):
    lanes = np.arange(code.q)
    line_of = code.point_lines
    line_value = lines["line_value"][..., line_of]
    total = lines["bundle_total"][..., line_of % code.bundles]
    super_value = _saturate(total - line_value, fixed.svn_max)

    own_negative = (llr < 0)[..., None]
    ext_negative = lines["sign_product"][..., line_of] ^ own_negative
    at_minimum = lines["min_index"][..., line_of] == lanes
    ext_magnitude = np.where(at_minimum, lines["min2"][..., line_of], lines["min1"][..., line_of])

    term_magnitude = np.minimum(ext_magnitude, fixed.scale(np.abs(super_value), tau8))
    term_negative = ext_negative ^ (super_value < 0)
    update = chan + _signed(term_negative, term_magnitude).sum(axis=-1, dtype=term_magnitude.dtype)
    update = _saturate(update, fixed.update_max)

    magnitude = np.minimum(fixed.scale(np.abs(update), lambda8), fixed.llr_max)
    new_llr = _signed(update < 0, magnitude)
    new_llr[..., code.n - shortening :] = fixed.llr_max
    return new_llr


def decode_fixed_batch(code, shortening, chan_llr, kmax, tau8, lambda8, fixed=DEFAULT_FIXED, trace=None):
    """Frames on the first axis. Returns (bits in wire order, iterations, ok, final working LLRs by degree)."""
    if not (1 <= tau8 <= 8 and 1 <= lambda8 <= 8):
        raise ValueError("tau8 and lambda8 must be 1..8")
    code, chan = _prepare(code, shortening, np.asarray(chan_llr, dtype=np.int64), fill=fixed.chan_max)
    if np.abs(chan).max() > fixed.chan_max:
        raise ValueError("channel LLR outside the 5-bit range")

    def iterate(llr, chan_active, k):
        lines = fixed_line_phase(code, llr, tau8, fixed)
        new_llr = fixed_bit_phase(code, shortening, llr, chan_active, lines, tau8, lambda8, fixed)
        if trace is not None:
            trace.append({"iteration": k, "llr_in": llr.copy(), **lines, "llr_out": new_llr.copy()})
        return new_llr

    # 32-bit lanes are wide enough for every sum and run several times faster than 64-bit
    working = fixed.widen(chan).astype(np.int32)
    hard, iterations, ok, llr = _run(code, shortening, working, kmax, iterate)
    return bitmod.degree_to_wire(hard, code.n, shortening), iterations, ok, llr


def decode_fixed(code, shortening, chan_llr, kmax, tau8, lambda8, fixed=DEFAULT_FIXED, trace=None):
    bits, iterations, ok, _ = decode_fixed_batch(
        code, shortening, np.asarray(chan_llr)[None, :], kmax, tau8, lambda8, fixed, trace
    )
    return bits[0], int(iterations[0]), bool(ok[0])


# Floating point, Table II


def decode_minsum_float_batch(code, shortening, chan_llr, kmax, tau, lam):
    code, chan = _prepare(code, shortening, np.asarray(chan_llr, dtype=np.float64), fill=FLOAT_SHORTENED_LLR)
    lanes = np.arange(code.q)
    line_of = code.point_lines

    def iterate(llr, chan_active, k):
        taps = llr[..., code.line_points]
        sign_product = ((taps < 0).sum(axis=-1) & 1).astype(bool)
        magnitude = np.abs(taps)
        min_index = np.argmin(magnitude, axis=-1)
        ordered = np.partition(magnitude, 1, axis=-1)
        min1 = tau * ordered[..., 0]
        min2 = tau * ordered[..., 1]
        line_value = _signed(sign_product, min1)
        totals = _bundle_totals(code, line_value)

        super_value = totals[..., line_of % code.bundles] - line_value[..., line_of]
        ext_negative = sign_product[..., line_of] ^ (llr < 0)[..., None]
        ext_magnitude = np.where(min_index[..., line_of] == lanes, min2[..., line_of], min1[..., line_of])
        term_magnitude = np.minimum(ext_magnitude, tau * np.abs(super_value))
        term_negative = ext_negative ^ (super_value < 0)
        new_llr = lam * (chan_active + _signed(term_negative, term_magnitude).sum(axis=-1))
        new_llr[..., code.n - shortening :] = FLOAT_SHORTENED_LLR
        return new_llr

    hard, iterations, ok, _ = _run(code, shortening, chan, kmax, iterate)
    return bitmod.degree_to_wire(hard, code.n, shortening), iterations, ok


def decode_minsum_float(code, shortening, chan_llr_float, kmax, tau, lam):
    bits, iterations, ok = decode_minsum_float_batch(
        code, shortening, np.asarray(chan_llr_float)[None, :], kmax, tau, lam
    )
    return bits[0], int(iterations[0]), bool(ok[0])


# Floating point, Table I (phi)

PHI_FLOOR = 1.0e-12
PHI_CEILING = 40.0


def phi(x):
    x = np.clip(x, PHI_FLOOR, PHI_CEILING)
    return -np.log(np.tanh(x / 2.0))


def decode_float_batch(code, shortening, chan_llr, kmax, lam):
    code, chan = _prepare(code, shortening, np.asarray(chan_llr, dtype=np.float64), fill=FLOAT_SHORTENED_LLR)
    line_of = code.point_lines
    lanes = np.arange(code.q)

    def iterate(llr, chan_active, k):
        taps = llr[..., code.line_points]
        sign_product = ((taps < 0).sum(axis=-1) & 1).astype(bool)
        phi_taps = phi(np.abs(taps))
        phi_sum = phi_taps.sum(axis=-1)
        line_value = _signed(sign_product, phi(phi_sum))
        totals = _bundle_totals(code, line_value)

        super_value = totals[..., line_of % code.bundles] - line_value[..., line_of]
        ext_negative = sign_product[..., line_of] ^ (llr < 0)[..., None]
        # phi(|L\j|) is the line's phi sum without bit j's own term
        own_phi = phi_taps[..., line_of, lanes]
        ext_phi = np.maximum(phi_sum[..., line_of] - own_phi, PHI_FLOOR)
        term_magnitude = phi(ext_phi + phi(np.abs(super_value)))
        term_negative = ext_negative ^ (super_value < 0)
        new_llr = lam * (chan_active + _signed(term_negative, term_magnitude).sum(axis=-1))
        new_llr[..., code.n - shortening :] = FLOAT_SHORTENED_LLR
        return new_llr

    hard, iterations, ok, _ = _run(code, shortening, chan, kmax, iterate)
    return bitmod.degree_to_wire(hard, code.n, shortening), iterations, ok


def decode_float(code, shortening, chan_llr_float, kmax, lam):
    bits, iterations, ok = decode_float_batch(code, shortening, np.asarray(chan_llr_float)[None, :], kmax, lam)
    return bits[0], int(iterations[0]), bool(ok[0])
