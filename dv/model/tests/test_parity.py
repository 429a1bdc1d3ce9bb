import dataclasses

import numpy as np
import pytest

from acfmodel import codes, encoder
from acftxn import constants as k
from acftxn import parity
from acftxn.framing import ScenarioError
from acftxn.outcome import Result, job_result
from acftxn.profile import cfg_word, map1_word
from acftxn.scenario import Image, Job, Scenario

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
        (parity.inject_word(parity.LLR, 0, 3, 0) | 1 << 18, 0xF, True),
        (parity.inject_word(parity.LLR, 0, 3, 0), 0x7, True),
        (parity.inject_word(parity.LLR, 2, 3, 0), 0xF, False),
        (parity.inject_word(parity.BUNDLE, 2, 32, 1), 0xF, False),
        (parity.inject_word(parity.LLR, 3, 3, 0), 0xF, True),
        (parity.inject_word(parity.CHAN, 3, 3, 1), 0xF, True),
    ],
)
def test_inject_refusal(value, strb, refused):
    assert parity.inject_refused(value, strb) == refused


def test_inject_word_fields():
    assert parity.inject_word(parity.BUNDLE, 1, 5, parity.NEXT_WRITE) == 0x0011_3005
    assert parity.inject_word(parity.MSG, 2, 1022, parity.AT_ONCE) == 0x0002_23FE
    assert parity.INJECT_FIELDS == 0x0013_33FF


@pytest.mark.parametrize(
    "data, strb, expected",
    [(2, 0xF, (False, 2)), (4, 0xF, (True, 1)), (0xFFFF_FFFF, 0xE, (False, 1)), (3, 0x1, (False, 3)),
     (0x8000_0000, 0xF, (True, 1)), (0x0100_0002, 0x1, (False, 2)), (0x0100_0002, 0x9, (True, 1))],
)
def test_restart_limit_write(data, strb, expected):
    assert parity.restart_write(1, data, strb) == expected


@pytest.mark.parametrize(
    "old, data, strb, expected",
    [
        (3, 2, 0xF, (False, 2)),
        (2, 3, 0xF, (False, 3)),
        (3, 0, 0xF, (True, 3)),
        (3, 1, 0xF, (True, 3)),
        (2, 1, 0x1, (True, 2)),
        (3, 6, 0xF, (True, 3)),
        (3, 0x8000_0002, 0xF, (True, 3)),
        (3, 0x8000_0002, 0x1, (False, 2)),
        (3, 0x0000_0102, 0x3, (True, 3)),
        (3, 0xFFFF_FF00, 0xE, (False, 3)),
        (3, 0x0000_0000, 0xE, (False, 3)),
        (2, 0x0000_0003, 0x1, (False, 3)),
    ],
)
def test_contexts_write(old, data, strb, expected):
    assert parity.contexts_write(old, data, strb) == expected


def test_last_word_context_takes_two_bits():
    assert parity.last_word(0x5A, parity.LLR, 2, parity.BIT) == 0x0012_105A
    assert parity.last_word(0x01, parity.CHAN, 1, parity.LINE) == 0x0001_0001


# Contexts
def test_lone_job_takes_context_0():
    contexts = parity.SoftContexts()
    assert contexts.load("a") == 0


def test_three_jobs_bind_in_turn_and_a_fourth_waits():
    contexts = parity.SoftContexts()
    assert contexts.load("a") == 0
    contexts.first_line_phase_done("a")
    assert contexts.load("b") == 1
    contexts.first_line_phase_done("b")
    assert contexts.load("c") == 2
    contexts.first_line_phase_done("c")
    assert contexts.load("d") is None
    assert contexts.end("a") == 0
    assert contexts.context_of("d") == 0


def test_channel_ring_holds_one_job():
    contexts = parity.SoftContexts()
    contexts.load("a")
    with pytest.raises(ScenarioError):
        contexts.load("b")
    contexts.first_line_phase_done("a")
    assert contexts.load("b") == 1


def test_two_contexts_leave_context_2_unbound():
    contexts = parity.SoftContexts(limit=2)
    contexts.load("a")
    contexts.first_line_phase_done("a")
    contexts.load("b")
    contexts.first_line_phase_done("b")
    assert contexts.load("c") is None
    assert contexts.end("b") == 1
    contexts.first_line_phase_done("c")
    contexts.load("d")
    assert contexts.end("a") == 0
    assert 2 not in [contexts.context_of(job) for job in ("c", "d")]


def test_lowering_keeps_bound_jobs_and_stops_bindings():
    contexts = parity.SoftContexts()
    for job in ("a", "b", "c"):
        contexts.load(job)
        contexts.first_line_phase_done(job)
    contexts.load("d")
    assert contexts.set_limit(2) is None
    assert contexts.context_of("c") == 2
    assert contexts.end("a") is None
    assert contexts.end("c") == 0


def test_raising_binds_the_waiting_job():
    contexts = parity.SoftContexts(limit=2)
    for job in ("a", "b"):
        contexts.load(job)
        contexts.first_line_phase_done(job)
    assert contexts.load("c") is None
    assert contexts.set_limit(3) == 2


def test_waiting_job_that_ends_frees_the_ring():
    contexts = parity.SoftContexts(limit=2)
    for job in ("a", "b"):
        contexts.load(job)
        contexts.first_line_phase_done(job)
    contexts.load("c")
    assert contexts.end("c") is None
    assert contexts.load("d") is None
    with pytest.raises(ScenarioError):
        contexts.context_of("c")


def test_context_freed_by_end_is_taken_first():
    contexts = parity.SoftContexts()
    contexts.load("a")
    contexts.first_line_phase_done("a")
    contexts.load("b")
    contexts.first_line_phase_done("b")
    contexts.end("a")
    assert contexts.load("c") == 0


def test_restart_binds_like_any_job():
    contexts = parity.SoftContexts()
    for job in ("a", "b", "c"):
        contexts.load(job)
        contexts.first_line_phase_done(job)
    contexts.load("d")
    assert contexts.end("b") == 1
    contexts.first_line_phase_done("d")
    assert contexts.load("b") is None
    assert contexts.end("a") == 0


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


def test_maybe_outcomes_of_a_channel_flip_take_each_context():
    outcomes = parity.maybe_outcomes(CLEAN, 4, 1, [(parity.CHAN, (0, 2))], kmax=5)
    lasts = {r.state_last for r in outcomes if r.state_errors}
    assert lasts == {parity.last_word(4, parity.CHAN, 0, parity.LINE), parity.last_word(4, parity.CHAN, 2, parity.LINE)}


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


def test_scenario_contexts_register():
    sc = Scenario("t", 1)
    assert sc.decode_addr(k.REG_CONTEXTS) == ("contexts", 0, 0)
    assert sc.wait_states(k.REG_CONTEXTS) == 0
    assert sc.contexts_value == 3 and sc._reset_value(k.REG_CONTEXTS) == 3
    assert sc.contexts(2) == 0 and sc.contexts_value == 2
    assert sc.contexts(1) == 1 and sc.contexts_value == 2
    assert sc.contexts(0x13) == 1 and sc.contexts_value == 2
    assert sc.contexts(0, strb=0xE) == 0 and sc.contexts_value == 2
    assert sc.contexts(0xFF03, strb=0x1) == 0 and sc.contexts_value == 3
    sc.read(k.REG_CONTEXTS)
    assert sc.steps[-1][2] == 3 and sc.steps[-1][4] & 4
    sc.contexts(2)
    sc.reset()
    assert sc.contexts_value == 3


def test_scenario_channel_hit_reports_the_bound_context():
    sc = Scenario("t", 1)
    injection = sc.state_inject(parity.CHAN, 1, 7, parity.NEXT_WRITE)
    assert injection.value >> 16 & 3 == 1
    assert sc.state_inject(parity.CHAN, 3, 7, parity.NEXT_WRITE) is None
    sc.state_hit(_job(sc), injection, context=2)
    assert sc.jobs[-1].state_reads[0].context == 2
    llr = sc.state_inject(parity.LLR, 2, 7, parity.NEXT_WRITE)
    with pytest.raises(ScenarioError):
        sc.state_hit(_job(sc), llr, context=1)


def _job(sc):
    job = Job(len(sc.jobs), sc.epoch, len(sc.jobs), 0, 1, k.OP_DECODE, None)
    sc.jobs.append(job)
    return job


# Next-write injections past the taking job's code
@pytest.mark.parametrize("code", [0, 1, 2])
def test_flips_on_write_ends_at_q_and_n(code):
    c = codes.CODES[code]
    assert parity.flips_on_write(parity.BUNDLE, c.q, code)
    assert not parity.flips_on_write(parity.BUNDLE, c.q + 1, code)
    assert parity.flips_on_write(parity.MSG, c.n - 1, code)
    assert not parity.flips_on_write(parity.CHAN, c.n, code)
    assert parity.ring_has(parity.BUNDLE, 32, code) and not parity.ring_has(parity.LLR, c.n, code)


def _soft_scenario():
    """Slot s decodes code s in SOFT1 at Kmax 5."""
    sc = Scenario("t", 1)
    for code in (0, 1, 2):
        sc.write(k.staging_addr(code, 0), cfg_word(code, 0, kmax=5, policy=k.POLICY_SOFT1))
        sc.write(k.staging_addr(code, 1), map1_word((6, -6)))
        sc.commit(code)
    sc.wait_idle()
    return sc


def _iterating(sc, code, flips):
    """A job of slot code whose word needs at least two iterations and decodes OK."""
    c = codes.CODES[code]
    rng = np.random.default_rng(7)
    for _ in range(200):
        word = np.asarray(encoder.encode(code, 0, rng.integers(0, 2, c.k, dtype=np.uint8)), dtype=np.uint8)
        error = np.zeros(c.n, dtype=np.uint8)
        error[rng.choice(c.n, flips, replace=False)] = 1
        image = Image(0, word, [error, error, error])
        result = job_result(Job(0, 0, 0, code, 1, k.OP_DECODE, image), sc.gens[sc.bank_gen[code][sc.admission[code]]], False, image)
        if result.status == k.OK and result.iterations >= 2:
            return sc.command(len(sc.jobs), code, image=sc.image(word, [error]))
    pytest.fail("no word needs two iterations")


def _final(sc, job):
    return next(iter(job.results.values()))


def test_bundle_past_q_is_spent_without_a_flip():
    sc = _soft_scenario()
    past = sc.state_inject(parity.BUNDLE, 0, 12, parity.NEXT_WRITE)
    first = _iterating(sc, 0, 8)
    sc.state_hit(first, past)
    sc.wait_idle()

    # Bundle 12 exists in (255,191), but the injection is gone
    second = _iterating(sc, 1, 8)
    with pytest.raises(ScenarioError):
        sc.state_hit(second, past)
    sc.wait_idle()
    inside = sc.state_inject(parity.BUNDLE, 0, 16, parity.NEXT_WRITE)
    third = _iterating(sc, 1, 8)
    sc.state_hit(third, inside)
    sc.wait_idle()
    sc.finish()
    assert [(r.status, r.restarts, r.state_errors) for r in map(lambda j: _final(sc, j), (first, second, third))] \
        == [(k.OK, 0, 0), (k.OK, 0, 0), (k.OK, 1, 1)]


def test_open_bundle_flip_past_q_cannot_be_found():
    sc = _soft_scenario()
    injection = sc.state_inject(parity.BUNDLE, 0, 9, parity.NEXT_WRITE)
    small = _iterating(sc, 0, 8)
    sc.wait_idle()
    large = _iterating(sc, 1, 8)
    sc.state_maybe([small, large], injection)
    sc.wait_idle()
    sc.finish()
    assert {r.state_errors for r in small.outcomes[next(iter(small.outcomes))]} == {0}
    assert {r.state_errors for r in large.outcomes[next(iter(large.outcomes))]} == {0, 1}


def test_ring_position_past_n_waits():
    sc = _soft_scenario()
    injection = sc.state_inject(parity.CHAN, 0, 100, parity.NEXT_WRITE)
    small = _iterating(sc, 0, 8)
    with pytest.raises(ScenarioError):
        sc.state_hit(small, injection)
    sc.wait_idle()
    sc.state_hit(_iterating(sc, 1, 8), injection, context=0)


def test_replaced_or_reset_injection_is_refused():
    sc = _soft_scenario()
    first = sc.state_inject(parity.MSG, 1, 3, parity.NEXT_WRITE)
    sc.state_inject(parity.MSG, 1, 4, parity.NEXT_WRITE)
    with pytest.raises(ScenarioError):
        sc.state_hit(_job(sc), first)
    channel = sc.state_inject(parity.CHAN, 0, 3, parity.NEXT_WRITE)
    sc.state_inject(parity.CHAN, 2, 5, parity.NEXT_WRITE)
    with pytest.raises(ScenarioError):
        sc.state_hit(_job(sc), channel, context=0)
    other = sc.state_inject(parity.MSG, 2, 3, parity.NEXT_WRITE)
    sc.reset()
    with pytest.raises(ScenarioError):
        sc.state_hit(_job(sc), other)
