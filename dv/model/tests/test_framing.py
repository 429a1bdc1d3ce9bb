import numpy as np
import pytest

from acfmodel import codes, encoder
from acftxn import constants as k
from acftxn import script as op
from acftxn.framing import ExpectedJob, Item, ScenarioError, simulate
from acftxn.profile import cfg_word
from acftxn.scenario import Scenario

# (63,45) passes are two beats
BEATS = 2


def expected(*jobs):
    """Jobs as (index, tag, passes), each pass of two beats."""
    return [ExpectedJob(index, tag, [BEATS] * passes, fills=frozenset({0})) for index, tag, passes in jobs]


def run(tag, pass_index=0, beats=BEATS, tlast_at=None, first=True, floor=99, ceiling=None):
    return dict(tag=tag, pass_index=pass_index, beats=beats, tlast_at=beats - 1 if tlast_at is None else tlast_at,
                first=first, floor=floor, ceiling=ceiling)


def frame(jobs, runs):
    items = [Item(index=index, job=-1, image=0, read=0, **fields) for index, fields in enumerate(runs)]
    return simulate(jobs, items), items


def statuses(result):
    return {job: result.framing_error[job] for job in result.close}


# Rules of the ingress
def test_first_beat_several_jobs_on_closes_every_pass_ahead():
    # A and B (three reads) lose pass 0, B's pass 1 opens, then B's pass 2 and C's pass 0
    result, items = frame(expected((0, 1, 1), (1, 2, 3), (2, 3, 1)), [run(2, 1), run(2, 2), run(3, 0)])
    assert statuses(result) == {0: True, 1: True, 2: False}
    assert result.close[0] == (0, 0) and result.close[1] == (1, 1) and result.close[2] == (2, 1)
    assert result.early == {0}
    assert [item.stray_from for item in items] == [BEATS] * 3


def test_first_beat_names_a_pending_job_behind_four():
    jobs = expected(*[(index, 10 + index, 1) for index in range(8)])
    result, _ = frame(jobs, [run(16), run(17)])
    assert statuses(result) == {index: index < 6 for index in range(8)}
    assert result.early == set(range(6))
    assert all(result.close[index] == (0, 0) for index in range(6))


def test_first_beat_names_a_later_pass_of_a_later_job():
    result, _ = frame(expected((0, 1, 1), (1, 2, 3)), [run(2, 2)])
    assert statuses(result) == {0: True, 1: True}


def test_late_pass_while_no_job_waits_is_stray_at_once():
    # K's pass closes X as missing, and X's late pass finds no job with its tag
    result, items = frame(expected((0, 205, 1), (1, 125, 1)), [run(125), run(205)])
    assert statuses(result) == {0: True, 1: False}
    assert items[1].stray_from == 0 and items[1].stray_wait == 0


def test_late_pass_that_cuts_an_open_pass_waits_for_its_close_only():
    result, items = frame(expected((0, 205, 1), (1, 125, 1)), [run(125, beats=1, tlast_at=0xFFFF), run(205)])
    assert statuses(result) == {0: True, 1: True}
    assert result.close[1] == (1, 0) and 1 in result.early
    assert items[1].stray_from == 0 and items[1].stray_wait == 1


def test_stray_beats_after_a_short_pass_may_wait_for_its_fill():
    jobs = [ExpectedJob(0, 1, [4], fills=frozenset({0})), ExpectedJob(1, 2, [4])]
    result, items = frame(jobs, [run(1, beats=4, tlast_at=1), run(9, beats=2), run(2, beats=4, tlast_at=1),
                                 run(9, beats=2)])
    assert statuses(result) == {0: True, 1: True}
    assert (items[0].stray_from, items[0].stray_wait) == (2, 2)
    assert items[1].stray_wait == 2
    # A pass that closes in one cycle holds nothing
    assert (items[2].stray_from, items[2].stray_wait) == (2, 0)
    assert items[3].stray_wait == 0


def test_beats_with_no_job_admitted_are_stray():
    result, items = frame([], [run(7), run(7, first=False, beats=3), run(200, 2, beats=1)])
    assert result.close == {}
    assert [item.stray_from for item in items] == [0, 0, 0]


def test_beat_presented_before_the_command_of_its_tag_is_stray():
    # The command of job 0 is admitted after the first beat is presented (its ceiling)
    result, items = frame(expected((0, 5, 1)), [run(5, floor=-1, ceiling=-1), run(5, floor=0)])
    assert statuses(result) == {0: False}
    assert items[0].stray_from == 0 and items[1].stray_from == BEATS


def test_beat_that_may_come_before_or_after_its_command_is_refused():
    with pytest.raises(ScenarioError):
        frame(expected((0, 5, 1)), [run(5, floor=-1, ceiling=None)])


def test_pass_of_another_image_is_refused():
    jobs = [ExpectedJob(0, 5, [BEATS], image=3)]
    with pytest.raises(ScenarioError):
        frame(jobs, [run(5)])


# Scenarios
def codeword(sc):
    c = codes.CODES[0]
    return np.asarray(encoder.encode(0, 0, sc.rng.integers(0, 2, c.k).astype(np.uint8)), dtype=np.uint8)


def hard_scenario():
    sc = Scenario("t", 1)
    sc.write(k.staging_addr(0, 0), cfg_word(0, 0, policy=k.POLICY_HARD))
    sc.commit(0)
    sc.wait_idle()
    return sc


def stale_round(sc, ordered=True):
    """X (tag 205) closes as missing at K's pass, X's pass follows late, then tag 205 again."""
    stale = sc.command(205, 0, image=sc.image(codeword(sc)), passes=False, send=False)
    other = sc.command(125, 0, image=sc.image(codeword(sc)), passes=False, send=False)
    sc.item(other, 0)
    sc.item(None, tag=205, pass_index=0, beats=BEATS, image=stale.image)
    sc.send()
    sc.wait_cpl(stale)
    if ordered:
        sc.wait_input(presented=True)
    fresh = sc.command(205, 0, image=sc.image(codeword(sc)))
    sc.wait_idle()
    sc.read(k.REG_DROP_COUNT)
    return stale, other, fresh


def test_late_pass_before_tag_reuse():
    sc = hard_scenario()
    stale, other, fresh = stale_round(sc)
    sc.finish()
    assert [sc._job_final(job).status for job in (stale, other, fresh)] == [k.FRAMING_ERROR, k.OK, k.OK]
    assert sc._job_final(fresh).words
    wait = [step for step in sc.steps if step[0] == op.WAIT_INPUT]
    assert wait and wait[-1][1] == 1
    drop = [step for step in sc.steps if step[0] == op.READ and step[1] == k.REG_DROP_COUNT][-1]
    assert drop[4] & 4 and drop[2] == BEATS


def test_late_pass_racing_tag_reuse_is_refused():
    sc = hard_scenario()
    stale_round(sc, ordered=False)
    with pytest.raises(ScenarioError):
        sc.finish()


def test_beat_in_the_first_cycle_after_reset_is_stray():
    sc = hard_scenario()
    word = codeword(sc)
    sc.reset(first_beat=True, first_job_args=dict(tag=3, slot=0, image=sc.image(np.zeros(1023, dtype=np.uint8))))
    sc.wait_idle()
    sc.read(k.REG_DROP_COUNT)
    sc.reset(first_stray=dict(tag=4, pass_index=0, beats=3, image=sc.image(word)))
    sc.wait_idle()
    sc.read(k.REG_DROP_COUNT)
    sc.finish()
    first = [item for item in sc.items if item.ceiling is not None and item.job == -1]
    assert [item.stray_from for item in first] == [0, 0]
    drops = [step for step in sc.steps if step[0] == op.READ and step[1] == k.REG_DROP_COUNT]
    assert [step[2] for step in drops] == [1, 3]
    assert sc._job_final(sc.jobs[-1]).status == k.OK


def test_job_skipped_by_a_later_beat_is_not_known_live():
    sc = hard_scenario()
    held = sc.command(1, 0, image=sc.image(codeword(sc)), passes=False, send=False)
    later = sc.command(2, 0, image=sc.image(codeword(sc)), send=False)
    sc.wait_cmd(later)
    assert sc._known_live(held)
    sc.send()
    assert not sc._known_live(held)
    sc.wait_idle()
    sc.finish()
    assert sc._job_final(held).status == k.FRAMING_ERROR and sc._job_final(later).status == k.OK
