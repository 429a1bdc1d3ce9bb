import dataclasses

import pytest

from acftxn import constants as k
from acftxn import parity
from acftxn.framing import ScenarioError
from acftxn.outcome import Result
from acftxn.scenario import Scenario

CLEAN = Result(status=k.OK, stage=k.STAGE_SOFT1, iterations=3, corrected=7, words=[1, 2], path=k.PATH_SOFT)


def ok_after(iterations):
    return dataclasses.replace(CLEAN, iterations=iterations)


def failed(kmax):
    return dataclasses.replace(CLEAN, status=k.UNCORRECTABLE, iterations=kmax, corrected=0)


# Register words
@pytest.mark.parametrize(
    "value, strb, refused",
    [
        (parity.inject_word(parity.CHAN, 1, 1022, 1), 0xF, False),
        (parity.inject_word(parity.MSG, 0, 1023, 0), 0xF, True),
        (parity.inject_word(parity.BUNDLE, 0, 32, 1), 0xF, False),
        (parity.inject_word(parity.BUNDLE, 0, 33, 1), 0xF, True),
        (parity.inject_word(parity.LLR, 0, 3, 0) | 1 << 10, 0xF, True),
        (parity.inject_word(parity.LLR, 0, 3, 0) | 1 << 31, 0xF, True),
        (parity.inject_word(parity.LLR, 0, 3, 0), 0x7, True),
    ],
)
def test_inject_refusal(value, strb, refused):
    assert parity.inject_refused(value, strb) == refused


def test_inject_word_fields():
    assert parity.inject_word(parity.BUNDLE, 1, 5, parity.NEXT_WRITE) == 0x0011_3005


@pytest.mark.parametrize(
    "data, strb, expected",
    [(2, 0xF, (False, 2)), (4, 0xF, (True, 1)), (0xFFFF_FFFF, 0xE, (False, 1)), (3, 0x1, (False, 3)),
     (0x8000_0000, 0xF, (True, 1))],
)
def test_restart_limit_write(data, strb, expected):
    assert parity.restart_write(1, data, strb) == expected


def test_restart_limit_write_unseen_reserved_bits_are_open():
    with pytest.raises(ScenarioError):
        parity.restart_write(1, 0x0100_0002, 0x1)


# Contexts
def test_lone_job_takes_context_0():
    contexts = parity.SoftContexts()
    assert contexts.load("a") == 0


def test_second_job_while_first_iterates_takes_context_1():
    contexts = parity.SoftContexts()
    contexts.load("a")
    contexts.first_line_phase_done("a")
    assert contexts.load("b") == 1


def test_third_job_waits_behind_the_first_free_ring():
    contexts = parity.SoftContexts()
    contexts.load("a")
    contexts.load("b")
    with pytest.raises(ScenarioError):
        contexts.load("c")
    contexts.first_line_phase_done("b")
    assert contexts.load("c") == 1
    contexts.first_line_phase_done("a")
    assert contexts.load("d") == 0


def test_context_freed_by_end_is_taken_first():
    contexts = parity.SoftContexts()
    contexts.load("a")
    contexts.first_line_phase_done("a")
    contexts.load("b")
    contexts.end("a")
    assert contexts.load("c") == 0


# Which phase reads a next-write injection
@pytest.mark.parametrize(
    "store, iterations, ok, kmax, read",
    [
        (parity.CHAN, 1, True, 5, parity.Read(parity.LINE)),
        (parity.MSG, 1, True, 5, parity.Read(parity.BIT)),
        (parity.BUNDLE, 4, True, 5, parity.Read(parity.LINE)),
        (parity.LLR, 1, True, 5, parity.Read(parity.LINE, speculative=True)),
        (parity.LLR, 2, True, 5, parity.Read(parity.LINE)),
        (parity.LLR, 5, False, 5, parity.Read(parity.LINE)),
        (parity.LLR, 1, True, 1, None),
        (parity.LLR, 1, False, 1, None),
    ],
)
def test_next_write_read(store, iterations, ok, kmax, read):
    assert parity.next_write_read(store, iterations, ok, kmax) == read


def test_next_write_read_after_a_codeword_at_load_is_open():
    with pytest.raises(ScenarioError):
        parity.next_write_read(parity.CHAN, 0, True, 5)


# Attempts
def test_one_error_restarts_once():
    final = parity.run_attempts(CLEAN, 9, 1, [(parity.CHAN, 0, parity.Read(parity.LINE))])
    assert (final.status, final.restarts, final.state_errors) == (k.OK, 1, 1)
    assert final.words == CLEAN.words and final.iterations == CLEAN.iterations
    assert final.state_last == parity.last_word(9, parity.CHAN, 0, parity.LINE) == 0x09


def test_no_restart_left_is_state_error():
    final = parity.run_attempts(CLEAN, 3, 0, [(parity.MSG, 1, parity.Read(parity.BIT))])
    assert (final.status, final.restarts, final.state_errors) == (k.STATE_ERROR, 0, 1)
    assert (final.stage, final.iterations, final.corrected, final.words) == (k.STAGE_NONE, 0, 0, [])
    assert final.state_last == 0x0011_2003


def test_every_attempt_corrupt_uses_the_limit():
    reads = [(parity.MSG, 0, parity.Read(parity.BIT))] * 4
    final = parity.run_attempts(CLEAN, 1, 3, reads)
    assert (final.status, final.restarts, final.state_errors) == (k.STATE_ERROR, 3, 4)


def test_speculative_read_counts_without_restart():
    final = parity.run_attempts(ok_after(1), 1, 1, [(parity.LLR, 0, parity.Read(parity.LINE, True))])
    assert (final.status, final.restarts, final.state_errors) == (k.OK, 0, 1)


def test_healed_attempt_is_clean():
    final = parity.run_attempts(CLEAN, 1, 1, [None])
    assert (final.status, final.restarts, final.state_errors) == (k.OK, 0, 0)


def test_bank_flip_before_restart_is_profile_error():
    final = parity.run_attempts(CLEAN, 1, 1, [(parity.CHAN, 0, parity.Read(parity.LINE))], restart_fails=True)
    assert (final.status, final.restarts, final.state_errors, final.words) == (k.PROFILE_ERROR, 1, 1, [])


def test_maybe_outcomes_of_a_bundle_flip():
    outcomes = parity.maybe_outcomes(CLEAN, 2, 1, [(parity.BUNDLE, 0)], kmax=5)
    keys = {(r.status, r.restarts, r.state_errors, r.state_last >> 20) for r in outcomes}
    assert keys == {(k.OK, 0, 0, 0), (k.OK, 0, 1, 0), (k.OK, 1, 1, 0), (k.OK, 1, 1, 1)}
    assert all(r.words == CLEAN.words for r in outcomes)
    assert {r.cover for r in outcomes if r.restarts} == {parity.COVER_STATE_RESTART}
    assert [r.cover for r in outcomes if not r.state_errors] == [parity.COVER_STATE_HEALED]


def test_maybe_outcomes_with_no_restart_left():
    outcomes = parity.maybe_outcomes(failed(5), 2, 0, [(parity.MSG, 1)], kmax=5)
    assert {(r.status, r.restarts, r.state_errors) for r in outcomes} == {(k.UNCORRECTABLE, 0, 0),
                                                                          (k.STATE_ERROR, 0, 1)}


def test_maybe_outcomes_of_two_flips_allow_two_restarts():
    outcomes = parity.maybe_outcomes(CLEAN, 2, 3, [(parity.MSG, 0), (parity.CHAN, 0)], kmax=5)
    assert max(r.restarts for r in outcomes) == 2


# The scenario's register view
def test_scenario_registers():
    sc = Scenario("t", 1)
    assert sc.decode_addr(k.REG_RESTART_LIMIT)[0] == "restart_limit"
    assert sc.decode_addr(k.state_errors_addr(5)) == ("state_errors", 5, 0)
    assert sc.decode_addr(k.REG_STATE_ERROR_LAST)[0] == "state_error_last"
    assert sc.restart_limit(3) == 0 and sc.restart_value == 3
    assert sc.restart_limit(4) == 1 and sc.restart_value == 3
    assert sc.write(k.REG_STATE_ERROR_LAST, 0) == 1
    assert sc.state_inject(parity.BUNDLE, 0, 33, parity.AT_ONCE) is None
    assert sc.state_inject(parity.BUNDLE, 0, 32, parity.AT_ONCE) is not None
    assert sc._reset_value(k.REG_RESTART_LIMIT) == 1
