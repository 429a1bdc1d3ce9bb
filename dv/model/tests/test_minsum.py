import numpy as np
import pytest

from acfmodel import bits, codes, encoder, minsum

from scalar_minsum import ScalarMinSum

CODE_IDS = sorted(codes.CODES)


def awgn_frames(code_id, shortening, count, ebn0_db, rng):
    code = codes.CODES[code_id]
    info = rng.integers(0, 2, (count, code.k - shortening), dtype=np.uint8)
    words = encoder.encode_batch(code_id, shortening, info)
    rate = code.k / code.n
    sigma = np.sqrt(1.0 / (2.0 * rate * 10 ** (ebn0_db / 10.0)))
    received = 1.0 - 2.0 * words + sigma * rng.standard_normal(words.shape)
    return words, received, sigma


@pytest.mark.parametrize("code_id", CODE_IDS)
def test_noiseless_word_stops_at_iteration_zero(code_id):
    code = codes.CODES[code_id]
    rng = np.random.default_rng(code_id)
    for shortening in (0, 9, code.k - 1):
        info = rng.integers(0, 2, code.k - shortening, dtype=np.uint8)
        word = encoder.encode(code_id, shortening, info)
        chan = minsum.map_one(word, [15, -15])
        decoded, iterations, ok = minsum.decode_fixed(code_id, shortening, chan, 5, 4, 4)
        assert ok and iterations == 0
        assert np.array_equal(decoded, word)


@pytest.mark.parametrize("code_id", [1, 2])
def test_moderate_noise_decodes(code_id):
    rng = np.random.default_rng(11 + code_id)
    words, received, _ = awgn_frames(code_id, 0, 40, 4.6, rng)
    chan = minsum.quantize_channel(received, 6.0)
    raw_errors = ((chan < 0) != words).sum(axis=1)
    decoded, iterations, ok, _ = minsum.decode_fixed_batch(code_id, 0, chan, 5, 4, 4)
    assert raw_errors.mean() > codes.CODES[code_id].j1 / 4
    assert ok.mean() >= 0.9
    assert (iterations[ok] >= 1).any()
    assert np.array_equal(decoded[ok], words[ok])
    for frame in np.flatnonzero(ok):
        assert encoder.syndrome_is_zero(code_id, 0, decoded[frame])


def test_hopeless_word_exhausts_kmax():
    rng = np.random.default_rng(4)
    code = codes.CODES[1]
    chan = rng.integers(-15, 16, code.n)
    for kmax in (1, 3, 8):
        decoded, iterations, ok = minsum.decode_fixed(1, 0, chan, kmax, 4, 4)
        assert not ok and iterations == kmax
        assert not encoder.syndrome_is_zero(1, 0, decoded)


@pytest.mark.parametrize("shortening", [0, 20, 44])
def test_vector_model_matches_scalar_equations(shortening):
    code = codes.CODES[0]
    scalar = ScalarMinSum(code)
    rng = np.random.default_rng(21 + shortening)
    for tau8, lambda8 in ((4, 4), (3, 7), (8, 8), (1, 2)):
        wire_chan = rng.integers(-6, 7, (3, code.n - shortening))
        chan = bits.wire_to_degree(wire_chan, code.n, shortening, fill=minsum.DEFAULT_FIXED.chan_max)
        chan = minsum.DEFAULT_FIXED.widen(chan)
        for frame in range(chan.shape[0]):
            llr = chan[frame].copy()
            for _ in range(3):
                lines = minsum.fixed_line_phase(code, llr, tau8)
                fast = minsum.fixed_bit_phase(code, shortening, llr, chan[frame], lines, tau8, lambda8)
                slow = scalar.iterate(list(llr), list(chan[frame]), shortening, tau8, lambda8)
                assert list(fast) == slow
                llr = fast


def test_tied_minimum_on_a_line():
    """Two points of line 0 share the smallest magnitude, one of them with a negative sign."""
    code = codes.CODES[0]
    tau8 = 4
    llr = np.full(code.n, 12, dtype=np.int64)
    points = code.line_points[0]
    llr[points[2]] = 5
    llr[points[5]] = -5
    lines = minsum.fixed_line_phase(code, llr, tau8)
    assert lines["min_index"][0] == 2
    assert lines["min1"][0] == lines["min2"][0] == minsum.DEFAULT_FIXED.scale(5, tau8)
    assert lines["sign_product"][0]

    # Either tied point sees the other one as the minimum of the rest of the line
    scalar = ScalarMinSum(code)
    for lane in (2, 5):
        j = int(points[lane])
        expected = scalar.line_message(list(llr), 0, tau8, skip=j)
        message_magnitude = lines["min2"][0] if lines["min_index"][0] == lane else lines["min1"][0]
        message_negative = bool(lines["sign_product"][0]) ^ (llr[j] < 0)
        assert (-message_magnitude if message_negative else message_magnitude) == expected

    # The update does not depend on which tied lane holds the index
    swapped = dict(lines)
    swapped["min_index"] = lines["min_index"].copy()
    swapped["min_index"][0] = 5
    first = minsum.fixed_bit_phase(code, 0, llr, llr, lines, tau8, 4)
    second = minsum.fixed_bit_phase(code, 0, llr, llr, swapped, tau8, 4)
    assert np.array_equal(first, second)


def test_zero_llr_decides_zero():
    code = codes.CODES[0]
    chan = np.zeros(code.n, dtype=np.int64)
    decoded, iterations, ok = minsum.decode_fixed(0, 0, chan, 2, 4, 4)
    assert ok and iterations == 0 and not decoded.any()


def test_channel_maps():
    reads = [np.array([0, 1, 0, 1, 0, 1, 0, 1]), np.array([0, 0, 1, 1, 0, 0, 1, 1]), np.array([0, 0, 0, 0, 1, 1, 1, 1])]
    map3 = [12, 4, 4, -4, 4, -4, -4, -12]
    assert list(minsum.map_three(*reads, map3)) == map3
    assert list(minsum.map_one(np.array([0, 1, 1]), [6, -6])) == [6, -6, -6]


def test_float_decoders_agree_at_high_snr():
    rng = np.random.default_rng(9)
    words, received, sigma = awgn_frames(1, 0, 20, 5.5, rng)
    llr = 2.0 * received / sigma**2
    for decoded, iterations, ok in (
        minsum.decode_minsum_float_batch(1, 0, llr, 5, 0.5, 0.5),
        minsum.decode_float_batch(1, 0, llr, 5, 0.5),
    ):
        assert ok.all()
        assert np.array_equal(decoded, words)


def test_default_widths_are_exact_after_the_line_minimum():
    """Bundle, super-variable and update widths never change a result against unbounded ones."""
    fixed = minsum.DEFAULT_FIXED
    assert fixed == minsum.FixedPoint.for_llr(fixed.llr_width, fixed.llr_frac_bits)
    unbounded = minsum.FixedPoint(
        llr_frac_bits=fixed.llr_frac_bits,
        llr_width=fixed.llr_width,
        msg_mag_width=fixed.msg_mag_width,
        bundle_sum_width=30,
        svn_width=30,
        update_sum_width=30,
    )
    code = codes.CODES[2]
    rng = np.random.default_rng(31)
    for tau8, lambda8 in ((1, 1), (4, 4), (8, 8), (2, 7)):
        # Large magnitudes on one side push every sum to its extreme
        llr = rng.integers(fixed.llr_max - 3, fixed.llr_max + 1, (4, code.n))
        llr[1] = -llr[1]
        llr[2] = rng.integers(-fixed.llr_max, fixed.llr_max + 1, code.n)
        chan = fixed.widen(np.where(llr[:, :] < 0, -fixed.chan_max, fixed.chan_max))
        lines = minsum.fixed_line_phase(code, llr, tau8, fixed)
        wide_lines = minsum.fixed_line_phase(code, llr, tau8, unbounded)
        assert np.array_equal(lines["bundle_total"], wide_lines["bundle_total"])
        narrow = minsum.fixed_bit_phase(code, 0, llr, chan, lines, tau8, lambda8, fixed)
        wide = minsum.fixed_bit_phase(code, 0, llr, chan, wide_lines, tau8, lambda8, unbounded)
        assert np.array_equal(narrow, wide)
