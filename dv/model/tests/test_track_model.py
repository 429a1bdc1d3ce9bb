import math

import numpy as np
import pytest

from acfmodel import codes, encoder
from acftxn import constants as k
from acftxn import script as op
from acftxn import write
from acftxn.channel import DriftChannel
from acftxn.framing import ScenarioError
from acftxn.profile import RESET, Profile, cfg_word, map1_word, word_is_legal
from acftxn.scenario import Scenario

REACH = 2


def codeword(rng, code=0):
    c = codes.CODES[code]
    return np.asarray(encoder.encode(code, 0, rng.integers(0, 2, c.k).astype(np.uint8)), dtype=np.uint8)


def setup(limit=1, bound=REACH, slot=0):
    sc = Scenario("t", 1)
    sc.write(k.REG_TRACK_BOUND, bound)
    sc.write(k.staging_addr(slot, 0), cfg_word(0, 0, policy=k.POLICY_HARD))
    sc.write(k.staging_addr(slot, 1), map1_word(RESET.map1, limit))
    sc.commit(slot)
    sc.wait_idle()
    return sc


def images(sc, ups, reach=REACH, code=0):
    """Images per offset whose read 0 has ups[offset] up errors and no down error."""
    word = codeword(sc.rng, code)
    ones = np.flatnonzero(word == 1)
    result = {}
    for offset in range(-reach, reach + 1):
        error = np.zeros_like(word)
        error[ones[: ups[offset]]] = 1
        result[offset] = sc.image(word, [error])
    return result


def steps(sc):
    return [step for step in sc.steps if step[0] != op.KNOBS]


# Profile word 1
def test_limit_field_range():
    assert word_is_legal(1, map1_word((6, -6), 0))
    assert word_is_legal(1, map1_word((6, -6), 1023))
    assert not word_is_legal(1, map1_word((6, -6), 1024))
    assert not word_is_legal(1, 0xFFFF_0000)
    assert not word_is_legal(1, 0x0000_0020)
    assert Profile((RESET.words[0], map1_word((6, -6), 40), *RESET.words[2:])).limit == 40
    assert RESET.limit == 0


def test_limit_write_merges_strobes():
    sc = Scenario("t", 1)
    assert sc.write(k.staging_addr(2, 1), 0x03FF_1A06) == op.ERR_NO
    assert sc.write(k.staging_addr(2, 1), 0x0400_0000, strb=0x8) == op.ERR_YES
    assert sc.staging[2].limit == 1023
    assert sc.write(k.staging_addr(2, 1), 0x0000_0000, strb=0x8) == op.ERR_NO
    assert sc.staging[2].limit == 0xFF


# Registers
def test_bound_register():
    sc = Scenario("t", 1)
    assert sc.bound == k.BOUND_RESET
    assert sc.write(k.REG_TRACK_BOUND, 0x80) == op.ERR_YES
    assert sc.write(k.REG_TRACK_BOUND, 0x105, strb=0x3) == op.ERR_YES
    assert sc.write(k.REG_TRACK_BOUND, 0x100, strb=0x2) == op.ERR_NO
    assert sc.bound == k.BOUND_RESET
    assert sc.write(k.REG_TRACK_BOUND, 0xFFFF_FF05, strb=0x1) == op.ERR_NO
    assert sc.bound == 5
    sc.read(k.REG_TRACK_BOUND)
    assert sc.steps[-1][2] == 5 and sc.steps[-1][4] & 4


def test_offset_write_checks():
    sc = Scenario("t", 1)
    sc.write(k.REG_TRACK_BOUND, 3)
    assert sc.write(k.track_offset_addr(1), 4) == op.ERR_YES
    assert sc.write(k.track_offset_addr(1), (-4) & 0xFFFF_FFFF) == op.ERR_YES
    assert sc.write(k.track_offset_addr(1), 0x8000_0000) == op.ERR_YES
    assert sc.write(k.track_offset_addr(1), 2, strb=0x7) == op.ERR_YES
    assert sc.write(k.track_offset_addr(1), (-3) & 0xFFFF_FFFF) == op.ERR_NO
    assert sc.write(k.track_accumulator_addr(1), 0) == op.ERR_YES
    assert sc.write(k.up_addr(1), 0) == op.ERR_NO
    assert sc.write(k.REG_IRQ_ENABLE, 0xFFFF_FFFF) == op.ERR_NO
    assert sc.irq_enable == 0x7F


def test_reset_values():
    sc = Scenario("t", 1)
    sc.write(k.REG_TRACK_BOUND, 3)
    sc.reset(first_read=k.REG_TRACK_BOUND)
    assert sc.steps[-1][4] == k.BOUND_RESET
    sc.reset(first_read=k.track_offset_addr(3))
    assert sc.steps[-1][4] == 0
    assert sc.bound == k.BOUND_RESET


# Jobs per offset and the case files
def test_tracked_job_rows(tmp_path):
    sc = setup(limit=3)
    job = sc.command(1, 0, image=images(sc, {-2: 0, -1: 1, 0: 2, 1: 3, 2: 1}))
    sc.wait_idle()
    sc.finish()
    assert sorted(job.offset_results) == [-2, -1, 0, 1, 2]
    assert [job.offset_results[o][1].up for o in range(-2, 3)] == [0, 1, 2, 3, 1]
    write(sc, tmp_path)
    alts = [line.split() for line in (tmp_path / "alts.txt").read_text().splitlines()]
    jobs = [line.split() for line in (tmp_path / "jobs.txt").read_text().splitlines()]
    track = [line.split() for line in (tmp_path / "track.txt").read_text().splitlines()]
    assert all(len(row) == 15 for row in alts) and all(len(row) == 15 for row in jobs)
    assert [int(row[13], 16) for row in alts] == [0, 1, 2, 3, 1]
    assert {int(row[14], 16) for row in alts} == {3}
    assert [row[1] for row in track] == ["fe", "ff", "0", "1", "2"]
    assert [int(row[3], 16) for row in track] == [0, 1, 2, 3, 4]
    # The job's own rows are those of offset 0
    assert int(jobs[0][7], 16) == 1 and int(jobs[0][8], 16) == 2
    assert int(jobs[0][12], 16) == 0 and int(jobs[0][13], 16) == 5
    images_file = (tmp_path / "images.txt").read_text().splitlines()
    assert len({int(row[2], 16) for row in track}) == 5 and len(images_file) >= 5


def test_untracked_rows_and_empty_track(tmp_path):
    sc = Scenario("t", 1)
    word = codeword(sc.rng)
    sc.write(k.staging_addr(0, 0), cfg_word(0, 0, policy=k.POLICY_HARD))
    sc.commit(0)
    sc.command(1, 0, image=sc.image(word))
    sc.wait_idle()
    sc.finish()
    write(sc, tmp_path)
    jobs = (tmp_path / "jobs.txt").read_text().split()
    assert jobs[-3:] == ["ffff", "0", "0"]
    assert (tmp_path / "track.txt").read_text() == ""


def test_images_must_cover_the_bound():
    sc = setup(limit=1, bound=3)
    with pytest.raises(ScenarioError):
        sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)))


def test_untracked_job_on_moving_slot_is_refused():
    sc = setup(limit=1)
    sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)))
    with pytest.raises(ScenarioError):
        sc.command(2, 0, image=sc.image(codeword(sc.rng)))


def test_raising_bound_past_live_images_is_refused():
    sc = setup(limit=1)
    sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)), send=False)
    with pytest.raises(ScenarioError):
        sc.write(k.REG_TRACK_BOUND, 3)


# What the script alone fixes
def read_value(sc, addr):
    sc.read(addr)
    return sc.steps[-1]


def test_offset_known_after_write_and_lost_after_feeder():
    sc = setup(limit=1)
    sc.write(k.track_offset_addr(0), 2)
    known = read_value(sc, k.track_offset_addr(0))
    sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)))
    sc.wait_idle()
    moved = read_value(sc, k.track_offset_addr(0))
    accumulator = read_value(sc, k.track_accumulator_addr(0))
    up = read_value(sc, k.up_addr(0))
    sc.finish()
    assert known[4] & 4 and known[2] == 2 and (known[4] >> 4) & 0xF == op.TRACK_OFFSET
    assert not moved[4] & 4 and not accumulator[4] & 4
    # Every offset gives one up error, so UP is certain
    assert up[4] & 4 and up[2] == 1


def test_jobs_admitted_before_a_write_are_stale():
    sc = setup(limit=1)
    jobs = [sc.command(n, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)), send=False) for n in range(3)]
    sc.wait_cmd(jobs[-1])
    sc.write(k.track_offset_addr(0), (-1) & 0xFFFF_FFFF)
    sc.send()
    sc.wait_idle()
    seeded = read_value(sc, k.track_offset_addr(0))
    accumulator = read_value(sc, k.track_accumulator_addr(0))
    sc.check_offset(0, -1)
    sc.finish()
    assert seeded[4] & 4 and seeded[2] == 0xFFFF_FFFF
    assert accumulator[4] & 4 and accumulator[2] == 0


def test_jobs_maybe_admitted_after_a_write_feed():
    sc = setup(limit=1)
    sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)), send=False)
    sc.write(k.track_offset_addr(0), 1)
    sc.send()
    sc.wait_idle()
    sc.check_offset(0, 1)
    with pytest.raises(ScenarioError):
        sc.finish()


def test_limit_zero_and_failures_feed_nothing():
    sc = setup(limit=0)
    sc.write(k.track_offset_addr(0), 1)
    sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)))
    sc.wait_idle()
    sc.check_offset(0, 1)
    sc.finish()


def test_bound_zero_fixes_a_moved_offset():
    sc = setup(limit=1)
    sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)))
    sc.wait_idle()
    sc.write(k.REG_TRACK_BOUND, 0)
    sc.check_offset(0, 0)
    accumulator = read_value(sc, k.track_accumulator_addr(0))
    sc.finish()
    assert not accumulator[4] & 4


def test_second_write_with_older_jobs_live():
    sc = setup(limit=1)
    first = [sc.command(n, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)), send=False) for n in range(3)]
    sc.wait_cmd(first[-1])
    sc.write(k.track_offset_addr(0), 1)
    between = sc.command(3, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)), send=False)
    sc.wait_cmd(between)
    assert sc.write(k.track_offset_addr(0), (-2) & 0xFFFF_FFFF) == op.ERR_NO
    sc.send()
    reads = []
    for job in first + [between]:
        sc.wait_cpl(job)
        sc.check_offset(0, -2)
        reads.append((read_value(sc, k.track_offset_addr(0)), read_value(sc, k.track_accumulator_addr(0))))
    later = sc.command(4, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)))
    moving = read_value(sc, k.track_offset_addr(0))
    sc.wait_cpl(later)
    sc.wait_idle()
    moved = read_value(sc, k.track_offset_addr(0))
    sc.finish()
    for offset, accumulator in reads:
        assert offset[4] & 4 and offset[2] == 0xFFFF_FFFE
        assert accumulator[4] & 4 and accumulator[2] == 0
    assert not moving[4] & 4 and not moved[4] & 4


def test_fixed_check_refused_while_a_later_job_may_feed():
    sc = setup(limit=1)
    sc.write(k.track_offset_addr(0), 1)
    sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)))
    sc.check_offset(0, 1)
    with pytest.raises(ScenarioError):
        sc.finish()


def test_a_job_in_doubt_at_a_write_keeps_the_offset_open():
    # The command may be admitted before or after the write, so the read is left to the testbench
    sc = setup(limit=1)
    sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)), send=False)
    sc.write(k.track_offset_addr(0), 2)
    open_read = read_value(sc, k.track_offset_addr(0))
    sc.finish()
    assert not open_read[4] & 4


@pytest.mark.parametrize("lag, fixed", [(0, True), (1, True), (2, True), (-1, False)])
def test_write_at_admission_fixes_a_stale_job(lag, fixed):
    sc = setup(limit=1)
    sc.offset_write_at_admission(0, 1, 5, images(sc, dict.fromkeys(range(-2, 3), 1)), offset=lag)
    sc.wait_idle()
    offset = read_value(sc, k.track_offset_addr(0))
    accumulator = read_value(sc, k.track_accumulator_addr(0))
    sc.finish()
    assert bool(offset[4] & 4) == fixed and bool(accumulator[4] & 4) == fixed
    if fixed:
        assert offset[2] == 1 and accumulator[2] == 0


def test_irq_track_left_to_the_testbench_after_a_feeder():
    sc = setup(limit=1)
    sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)))
    sc.wait_idle()
    status = read_value(sc, k.REG_IRQ_STATUS)
    sc.finish()
    assert status[4] & 4 and not status[3] & k.IRQ_TRACK and status[3] & k.IRQ_DONE


def test_timed_steps():
    sc = setup(limit=1)
    job = sc.command(1, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)))
    sc.force_offset(0, 11, cycles=3, job=job, offset=1)
    assert sc.steps[-1] == [op.FORCE_OFFSET, 0, 11, 3, job.index, 9]
    sc.wait_cpl(job)
    sc.hold_completions(True)
    other = sc.command(2, 0, image=images(sc, dict.fromkeys(range(-2, 3), 1)))
    sc.timed_offset_write(0, -2, other, offset=1)
    assert sc.steps[-1] == [op.TIMED_WRITE, k.track_offset_addr(0), 0xFFFF_FFFE, other.index, op.EVENT_COMPLETION, 9]
    sc.hold_completions(False)
    sc.wait_idle()
    sc.check_offset(0, -2)
    admitted = sc.offset_write_at_admission(0, 1, 3, images(sc, dict.fromkeys(range(-2, 3), 1)))
    assert sc.steps[-2][:6] == [op.TIMED_WRITE, k.track_offset_addr(0), 1, admitted.index, op.EVENT_COMMAND, 8]
    sc.wait_idle()
    sc.check_steps(0, 1, 0, -2, 2)
    with pytest.raises(ScenarioError):
        sc.check_steps(0, 1, 0, -3, 2)
    sc.finish()


# Flash channel
def test_drift_channel_linear_matches_the_study():
    channel = DriftChannel.linear(10.0, 70.0, -24.0, 3000)
    assert channel.jobs == 3000
    assert channel.nominal() == 35.0
    assert channel.programmed(2999) == pytest.approx(46.0)
    assert channel.best_offset(2999) == pytest.approx(-12.0)
    expected = 0.5 * (0.5 * math.erfc(35 / (10 * math.sqrt(2))) + 0.5 * math.erfc(35 / (10 * math.sqrt(2))))
    assert channel.expected_rate(0, 35.0) == pytest.approx(expected)


def test_drift_channel_reads_nest():
    rng = np.random.default_rng(3)
    channel = DriftChannel(10.0, [(0, 50), (99, 30)])
    word = codeword(rng, 1)
    voltages = channel.voltages(word, 40, rng.standard_normal(word.size))
    read0, read1, read2 = channel.reads(voltages, 0, 3)
    assert np.all(read2 >= read0) and np.all(read0 >= read1)
    previous = None
    for offset in range(-4, 5):
        read0 = channel.reads(voltages, offset)[0]
        if previous is not None:
            assert np.all(read0 >= previous)
        previous = read0
