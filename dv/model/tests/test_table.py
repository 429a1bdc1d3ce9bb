import pathlib

import numpy as np
import pytest

import gen_phi_tables
from acfmodel import bits, codes, encoder, minsum, table

from scalar_table import ScalarTable

CODE_IDS = sorted(codes.CODES)
FIXED = minsum.DEFAULT_FIXED


def awgn_chan(code_id, shortening, count, ebn0_db, rng):
    code = codes.CODES[code_id]
    info = rng.integers(0, 2, (count, code.k - shortening), dtype=np.uint8)
    words = encoder.encode_batch(code_id, shortening, info)
    rate = code.k / code.n
    sigma = np.sqrt(1.0 / (2.0 * rate * 10 ** (ebn0_db / 10.0)))
    received = 1.0 - 2.0 * words + sigma * rng.standard_normal(words.shape)
    llr = 2.0 * received / sigma**2
    return words, llr, minsum.quantize_channel(llr, 1.0)


# Tables


def test_table_values():
    assert table.F[0] == 63 and table.F[1] == 33 and table.F[4] == 12 and table.F[16] == 1 and table.F[17] == 0
    assert table.G[0] == 19 and table.G[1] == 14 and table.G[16] == 3 and table.G[44] == 1 and table.G[45] == 0
    for m in range(1, 64):
        assert table.F[m] == min(63, int(np.floor(16 * minsum.phi(m / 4) + 0.5)))
    for v in range(1, 63):
        assert table.G[v] == min(63, int(np.floor(4 * minsum.phi(v / 16) + 0.5)))


def test_tables_fall_monotonically():
    assert np.all(np.diff(table.F) <= 0) and np.all(np.diff(table.G) <= 0)


def test_zero_properties():
    assert not table.F[table.CHANNEL_TOP :].any()
    assert table.G[table.PHI_MAX] == 0
    assert table.check_properties(table.F, table.G) == []

    # Each property is reported when it breaks
    forward = table.F.copy()
    forward[61] = 1
    inverse = table.G.copy()
    inverse[63] = 1
    broken = table.check_properties(forward, inverse)
    assert len(broken) == 2 and broken[0].startswith("property A") and broken[1].startswith("property B")


def test_committed_package_is_current():
    path = pathlib.Path(gen_phi_tables.__file__).resolve().parents[2] / "rtl" / "pkg" / "acf_phi_tables_pkg.sv"
    assert path.read_text() == gen_phi_tables.render()


# Line phase


def test_line_with_a_zero_llr_has_value_zero():
    code = codes.CODES[1]
    rng = np.random.default_rng(3)
    llr = rng.choice([-1, 1], code.n) * rng.integers(1, 64, code.n)
    points = code.line_points[7]
    llr[points[4]] = 0
    llr[code.line_points[20][0]] = 0
    llr[code.line_points[20][9]] = 0
    lines = table.table_line_phase(code, llr)
    for line in (7, 20):
        assert lines["phi_sum"][line] >= table.F[0]
        assert lines["min1"][line] == 0 and lines["line_value"][line] == 0
    assert lines["own_phi"][20] == 63 and not lines["own_sign"][20]


def test_message_fields_hold_the_phi_sum():
    code = codes.CODES[2]
    rng = np.random.default_rng(5)
    llr = rng.integers(-63, 64, code.n)
    llr[rng.random(code.n) < 0.2] = 0
    lines = table.table_line_phase(code, llr)
    assert lines["phi_sum"].max() <= 32 * 63
    assert np.array_equal((lines["min2"] << 5) | lines["min_index"], lines["phi_sum"])
    assert np.array_equal(lines["own_phi"], table.F[np.abs(llr)])
    assert np.array_equal(lines["own_sign"], llr < 0)


def test_maximally_shortened_line():
    code = codes.CODES[0]
    shortening = code.k - 1
    wire = code.n - shortening
    rng = np.random.default_rng(8)
    _, _, chan = awgn_chan(0, shortening, 1, 3.0, rng)
    trace = []
    table.decode_table_batch(0, shortening, chan[0], 3, 6, trace=trace)
    shortened_taps = (code.line_points >= wire).sum(axis=1)
    whole = np.flatnonzero(shortened_taps == code.q)
    assert whole.size > 0

    # Iteration 0 reads 4 x 15 on a shortened position and later ones 63, and both give F = 0
    llr = bits.wire_to_degree(chan, code.n, shortening, fill=FIXED.chan_max)[0] << 2
    lines = table.table_line_phase(code, llr)
    for step in [lines] + trace:
        for line in range(code.n):
            taps = code.line_points[line]
            open_taps = [int(p) for p in taps if p < wire]
            state = step["llr_in"][0] if "llr_in" in step else llr
            assert step["phi_sum"][..., line].item() == sum(int(table.F[abs(state[p])]) for p in open_taps)
        for line in whole:
            assert step["phi_sum"][..., line].item() == 0
            assert step["line_value"][..., line].item() == table.G[0]
    assert trace
    for step in trace:
        assert np.all(step["llr_out"][0][wire:] == FIXED.llr_max)


# Bit phase


@pytest.mark.parametrize("code_id,shortening", [(0, 0), (0, 30), (0, 44), (1, 0), (1, 100)])
def test_vector_model_matches_scalar_equations(code_id, shortening):
    code = codes.CODES[code_id]
    scalar = ScalarTable(code)
    rng = np.random.default_rng(31 + shortening)
    for lambda8 in (8, 4, 3, 1):
        wire_chan = rng.integers(-15, 16, code.n - shortening)
        chan = FIXED.widen(bits.wire_to_degree(wire_chan, code.n, shortening, fill=FIXED.chan_max))
        llr = chan.copy()
        for iteration in range(3):
            if iteration == 2:
                llr[rng.random(code.n) < 0.1] = 0
                llr[code.n - shortening :] = FIXED.llr_max
            lines = table.table_line_phase(code, llr)
            fast = table.table_bit_phase(code, shortening, chan, lines, lambda8)
            slow = scalar.iterate(list(llr), list(chan), shortening, lambda8)
            assert list(fast) == slow
            llr = fast


def test_saturated_state_matches_scalar_equations():
    code = codes.CODES[1]
    scalar = ScalarTable(code)
    chan = FIXED.widen(np.full(code.n, -FIXED.chan_max))
    for llr in (np.full(code.n, -63), np.zeros(code.n, dtype=np.int64)):
        lines = table.table_line_phase(code, llr)
        fast = table.table_bit_phase(code, 0, chan, lines, 8)
        assert list(fast) == scalar.iterate(list(llr), list(chan), 0, 8)


def test_inconsistent_own_phi_clamps_at_zero():
    code = codes.CODES[1]
    llr = np.full(code.n, 40)
    lines = table.table_line_phase(code, llr)
    assert not lines["phi_sum"].any()

    # Every S is 0 and every |svn| is saturated, so t = 0 - 63 + 0 for bit 5 once its own phi is
    # upset to 63. The clamp makes that term G(0), as it is for an intact bit.
    upset = dict(lines)
    upset["own_phi"] = lines["own_phi"].copy()
    upset["own_phi"][5] = 63
    _, intact = table.table_terms(code, lines)
    _, clamped = table.table_terms(code, upset)
    assert np.all(intact == table.G[0]) and np.all(clamped == table.G[0])

    chan = FIXED.widen(np.full(code.n, 3))
    new_llr = table.table_bit_phase(code, 0, chan, upset, 4)
    assert new_llr[5] == new_llr[6] == min(63, (12 + 16 * 19) * 4 + 4 >> 3)


def test_zero_llr_counts_as_positive():
    code = codes.CODES[0]
    llr = np.full(code.n, -20)
    llr[0] = 0
    lines = table.table_line_phase(code, llr)
    assert not lines["own_sign"][0]
    assert lines["sign_product"][0] == bool((code.q - 1) & 1)


# Whole decodes


@pytest.mark.parametrize("code_id", CODE_IDS)
def test_noiseless_word_agrees_with_float_table1(code_id):
    code = codes.CODES[code_id]
    rng = np.random.default_rng(40 + code_id)
    for shortening in (0, 9, code.k - 1):
        info = rng.integers(0, 2, code.k - shortening, dtype=np.uint8)
        word = encoder.encode(code_id, shortening, info)
        chan = minsum.map_one(word, [15, -15])
        decoded, iterations, ok = table.decode_table(code_id, shortening, chan, 5, 4)
        reference, float_iterations, float_ok = minsum.decode_float(code_id, shortening, chan.astype(float), 5, 0.5)
        assert ok and float_ok and iterations == float_iterations == 0
        assert np.array_equal(decoded, word) and np.array_equal(reference, word)

        # One forced iteration of a noiseless word can only add confidence, because every term
        # carries the sign of its bit
        for magnitude in (2, 8):
            weak = minsum.map_one(word, [magnitude, -magnitude])
            llr = FIXED.widen(bits.wire_to_degree(weak, code.n, shortening, fill=FIXED.chan_max))
            lines = table.table_line_phase(code, llr)
            new_llr = table.table_bit_phase(code, shortening, llr, lines, 8)
            assert np.array_equal(new_llr < 0, llr < 0)
            assert np.all(np.abs(new_llr) >= np.abs(llr))


@pytest.mark.parametrize("code_id", [1, 2])
def test_weak_errors_agree_with_float_table1(code_id):
    code = codes.CODES[code_id]
    rng = np.random.default_rng(50 + code_id)
    info = rng.integers(0, 2, (20, code.k), dtype=np.uint8)
    words = encoder.encode_batch(code_id, 0, info)
    # floor(J1 / 2) weak errors among confident bits
    chan = np.where(words == 1, -4, 4)
    for frame in range(len(words)):
        flips = rng.choice(code.n, code.j1 // 2, replace=False)
        chan[frame, flips] = -np.sign(chan[frame, flips]) * rng.integers(1, 3, flips.size)
    decoded, iterations, ok, _ = table.decode_table_batch(code_id, 0, chan, 5, 4)
    reference, _, float_ok = minsum.decode_float_batch(code_id, 0, chan.astype(float), 5, 0.5)
    assert ok.all() and float_ok.all()
    assert np.array_equal(decoded, words) and np.array_equal(reference, words)
    assert (iterations >= 1).all()


@pytest.mark.parametrize("code_id", [1, 2])
def test_moderate_noise_decodes(code_id):
    rng = np.random.default_rng(60 + code_id)
    words, _, chan = awgn_chan(code_id, 0, 40, 4.2, rng)
    decoded, iterations, ok, _ = table.decode_table_batch(code_id, 0, chan, 5, 4)
    assert ok.mean() >= 0.9
    assert np.array_equal(decoded[ok], words[ok])
    for frame in np.flatnonzero(ok):
        assert encoder.syndrome_is_zero(code_id, 0, decoded[frame])


def test_hopeless_word_exhausts_kmax():
    rng = np.random.default_rng(4)
    chan = rng.integers(-15, 16, codes.CODES[1].n)
    for kmax in (1, 3, 8):
        decoded, iterations, ok = table.decode_table(1, 0, chan, kmax, 4)
        assert not ok and iterations == kmax
        assert not encoder.syndrome_is_zero(1, 0, decoded)


def test_trace_records_each_iteration():
    code = codes.CODES[0]
    rng = np.random.default_rng(9)
    chan = rng.integers(-15, 16, code.n)
    trace = []
    _, iterations, _, final = table.decode_table_batch(0, 0, chan, 4, 5, trace=trace)
    assert len(trace) == iterations[0]
    assert np.array_equal(trace[0]["llr_in"][0], chan[::-1] << 2)
    assert np.array_equal(trace[-1]["llr_out"], final)
    for before, after in zip(trace, trace[1:]):
        assert np.array_equal(before["llr_out"], after["llr_in"])
