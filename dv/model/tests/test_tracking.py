import itertools

import numpy as np
import pytest

from acfmodel import tracking
from acfmodel.tracking import BOUND_MAX, COUNT_MAX, LIMIT_MAX, Tracker


def counts(balance, corrected=None):
    """(corrected, up) with up - down equal to balance."""
    if corrected is None:
        corrected = abs(balance)
    assert (corrected + balance) % 2 == 0
    return corrected, (corrected + balance) // 2


def feed(tracker, slot, limit, balance, corrected=None):
    return tracker.complete(tracker.admit(slot), limit, *counts(balance, corrected))


def test_reset_state():
    tracker = Tracker()
    assert tracker.offsets == [0] * 8
    assert tracker.accumulators == [0] * 8
    live = tracker.admit(3)
    tracker.write_offset(3, 5)
    feed(tracker, 1, 10, 7)
    tracker.set_bound(20)
    tracker.reset()
    assert tracker.offsets == [0] * 8
    assert tracker.accumulators == [0] * 8
    assert tracker.bound == BOUND_MAX
    # Reset drops live jobs without a completion, marks included
    assert tracker.live == {} and not tracker.is_stale(live)
    with pytest.raises(ValueError):
        tracker.complete(live, 3, 5, 5)


def test_accumulates_up_minus_down():
    tracker = Tracker()
    assert feed(tracker, 2, 10, 3, corrected=9) == 0
    assert tracker.accumulators[2] == 3
    assert feed(tracker, 2, 10, -8, corrected=12) == 0
    assert tracker.accumulators[2] == -5
    assert tracker.offsets[2] == 0
    assert tracker.accumulators[:2] == [0, 0] and tracker.accumulators[3:] == [0] * 5


@pytest.mark.parametrize("limit", [1, 2, 32, 700, LIMIT_MAX])
def test_steps_at_the_limit(limit):
    tracker = Tracker()
    # One short of the limit, then exactly at it
    feed(tracker, 0, limit, limit - 1)
    assert (tracker.offsets[0], tracker.accumulators[0]) == (0, limit - 1)
    assert feed(tracker, 0, limit, 1) == 1
    assert (tracker.offsets[0], tracker.accumulators[0]) == (1, 0)

    feed(tracker, 0, limit, -(limit - 1))
    assert (tracker.offsets[0], tracker.accumulators[0]) == (1, -(limit - 1))
    assert feed(tracker, 0, limit, -1) == -1
    assert (tracker.offsets[0], tracker.accumulators[0]) == (0, 0)
    assert feed(tracker, 0, limit, -1) == (-1 if limit == 1 else 0)


def test_one_step_per_completion():
    tracker = Tracker()
    assert feed(tracker, 4, 5, 1001, corrected=1001) == 1
    assert (tracker.offsets[4], tracker.accumulators[4]) == (1, 0)
    assert feed(tracker, 4, 5, -1023, corrected=1023) == -1
    assert (tracker.offsets[4], tracker.accumulators[4]) == (0, 0)


def test_limit_zero_changes_nothing():
    tracker = Tracker()
    feed(tracker, 5, 10, 4)
    assert feed(tracker, 5, 0, 900, corrected=900) == 0
    assert (tracker.offsets[5], tracker.accumulators[5]) == (0, 4)


def test_completion_order_matters():
    first = Tracker()
    for balance in (9, 9, -9):
        feed(first, 0, 10, balance)
    second = Tracker()
    for balance in (-9, 9, 9):
        feed(second, 0, 10, balance)
    assert (first.offsets[0], first.accumulators[0]) == (1, -9)
    assert (second.offsets[0], second.accumulators[0]) == (0, 9)


def test_clamped_at_the_bound():
    tracker = Tracker(bound=2)
    for _ in range(4):
        feed(tracker, 1, 3, 3)
    assert (tracker.offsets[1], tracker.accumulators[1]) == (2, 0)
    feed(tracker, 1, 3, 2)
    assert feed(tracker, 1, 3, 1) == 0
    assert (tracker.offsets[1], tracker.accumulators[1]) == (2, 0)
    for _ in range(6):
        feed(tracker, 1, 3, -3)
    assert tracker.offsets[1] == -2

    zero = Tracker(bound=0)
    assert feed(zero, 0, 1, 5) == 0
    assert (zero.offsets[0], zero.accumulators[0]) == (0, 0)


def test_offset_write():
    tracker = Tracker(bound=40)
    feed(tracker, 6, 50, 20)
    assert tracker.write_offset(6, -40)
    assert (tracker.offsets[6], tracker.accumulators[6]) == (-40, 0)

    # Beyond the bound: refused, nothing changes
    feed(tracker, 6, 50, 11)
    for value in (41, -41, 127, -128):
        assert not tracker.write_offset(6, value)
    assert (tracker.offsets[6], tracker.accumulators[6]) == (-40, 11)


def test_jobs_live_at_a_write_are_stale():
    tracker = Tracker()
    before = [tracker.admit(3) for _ in range(5)]
    tracker.write_offset(3, 10)
    after = tracker.admit(3)
    assert all(tracker.is_stale(job) for job in before) and not tracker.is_stale(after)
    for job in before:
        assert tracker.complete(job, 4, *counts(-30, 40)) == 0
    assert (tracker.offsets[3], tracker.accumulators[3]) == (10, 0)
    assert tracker.complete(after, 4, *counts(-2)) == 0
    assert tracker.accumulators[3] == -2
    assert feed(tracker, 3, 4, -2) == -1
    assert tracker.offsets[3] == 9

    # Another slot's write leaves this slot's jobs alone
    other = tracker.admit(3)
    tracker.write_offset(2, 1)
    assert not tracker.is_stale(other)
    assert tracker.complete(other, 4, *counts(5)) == 1


def test_two_writes_leave_live_jobs_stale():
    tracker = Tracker()
    first = [tracker.admit(1) for _ in range(3)]
    tracker.write_offset(1, 4)
    between = tracker.admit(1)
    tracker.write_offset(1, 5)
    later = tracker.admit(1)
    for job in first + [between]:
        assert tracker.is_stale(job)
        assert tracker.complete(job, 3, *counts(3)) == 0
        assert (tracker.offsets[1], tracker.accumulators[1]) == (5, 0)
    assert tracker.complete(later, 3, *counts(3)) == 1
    assert tracker.offsets[1] == 6


def test_any_number_of_writes():
    tracker = Tracker()
    job = tracker.admit(0)
    for value in (1, 2, 3, -3):
        tracker.write_offset(0, value)
        assert tracker.is_stale(job)
    assert tracker.complete(job, 1, *counts(1)) == 0
    assert tracker.offsets[0] == -3


def test_refused_write_marks_nothing():
    tracker = Tracker(bound=4)
    job = tracker.admit(2)
    assert not tracker.write_offset(2, 5)
    assert not tracker.is_stale(job)
    assert tracker.complete(job, 1, *counts(1)) == 1


def test_write_in_the_cycle_of_an_admission():
    # Admissions of a cycle come before its write, so the job is marked
    tracker = Tracker()
    same = tracker.admit(4)
    tracker.write_offset(4, 2)
    assert tracker.complete(same, 1, *counts(1)) == 0
    # One cycle later the job feeds
    tracker.write_offset(4, 2)
    following = tracker.admit(4)
    assert tracker.complete(following, 1, *counts(1)) == 1
    assert tracker.offsets[4] == 3


def test_write_in_the_cycle_of_a_completion_handshake():
    # The update follows the handshake, so a write in the handshake cycle marks the job
    tracker = Tracker()
    job = tracker.admit(5)
    tracker.write_offset(5, -1)
    assert tracker.complete(job, 1, *counts(-1)) == 0
    assert (tracker.offsets[5], tracker.accumulators[5]) == (-1, 0)

    # A write in the update cycle wins over the update, step or accumulator
    job = tracker.admit(5)
    assert tracker.complete(job, 1, *counts(-1)) == -1
    tracker.write_offset(5, 3)
    job = tracker.admit(5)
    assert tracker.complete(job, 4, *counts(2)) == 0
    tracker.write_offset(5, 3)
    assert (tracker.offsets[5], tracker.accumulators[5]) == (3, 0)


def test_jobs_that_feed_nothing_are_marked_too():
    tracker = Tracker()
    invalid = tracker.admit(6)
    tracker.write_offset(6, 1)
    assert tracker.is_stale(invalid)
    tracker.drop(invalid)
    assert tracker.live == {} and tracker.stale == set()
    with pytest.raises(ValueError):
        tracker.drop(invalid)


def test_random_events_against_write_times():
    """Random admissions, writes and completions, where a job is stale exactly when an accepted
    write of its slot falls between its admission and its completion."""
    rng = np.random.default_rng(13)
    tracker = Tracker(slots=3, bound=3)
    writes = [[] for _ in range(3)]
    admitted = {}
    feeds = stale = twice = 0
    for time in range(20000):
        action = rng.random()
        slot = int(rng.integers(3))
        if action < 0.3:
            admitted[tracker.admit(slot)] = (slot, time)
        elif action < 0.33:
            value = int(rng.integers(-4, 5))
            if tracker.write_offset(slot, value):
                writes[slot].append(time)
            else:
                assert abs(value) == 4
        elif len(admitted) > 6:
            job = list(admitted)[int(rng.integers(len(admitted)))]
            owner, start = admitted.pop(job)
            marks = sum(start <= when for when in writes[owner])
            marked = marks > 0
            twice += marks > 1
            offset, accumulator = tracker.offsets[owner], tracker.accumulators[owner]
            balance = int(rng.choice([-1, 1]))
            change = tracker.complete(job, 2, *counts(balance))
            if marked:
                stale += 1
                assert change == 0
                assert (tracker.offsets[owner], tracker.accumulators[owner]) == (offset, accumulator)
            else:
                feeds += 1
                assert tracker.accumulators[owner] != accumulator or change != 0
    assert stale > 500 and twice > 50 and feeds > 2000


def test_lowering_the_bound_clamps_every_offset():
    tracker = Tracker()
    for slot, value in enumerate([100, -100, 30, -30, 29, -29, 0, 127]):
        assert tracker.write_offset(slot, value)
    feed(tracker, 0, 50, 12)
    assert tracker.set_bound(29)
    assert tracker.offsets == [29, -29, 29, -29, 29, -29, 0, 29]
    assert tracker.accumulators[0] == 12
    assert tracker.set_bound(60)
    assert tracker.offsets == [29, -29, 29, -29, 29, -29, 0, 29]
    assert not tracker.set_bound(128)
    assert tracker.bound == 60
    assert tracker.set_bound(0)
    assert tracker.offsets == [0] * 8


def test_checks_its_inputs():
    tracker = Tracker()
    job = tracker.admit(0)
    with pytest.raises(ValueError):
        tracker.complete(job, LIMIT_MAX + 1, 0, 0)
    with pytest.raises(ValueError):
        tracker.complete(job, 5, 3, 4)
    with pytest.raises(ValueError):
        tracker.complete(job, 5, COUNT_MAX + 1, 0)
    with pytest.raises(ValueError):
        tracker.complete(job + 1, 5, 1, 1)


def test_random_run_keeps_its_ranges():
    rng = np.random.default_rng(11)
    tracker = Tracker()
    for _ in range(20000):
        slot = int(rng.integers(8))
        action = rng.random()
        if action < 0.01:
            tracker.set_bound(int(rng.integers(0, 128)))
        elif action < 0.02:
            tracker.write_offset(slot, int(rng.integers(-127, 128)))
        else:
            corrected = int(rng.integers(0, COUNT_MAX + 1))
            up = int(rng.integers(0, corrected + 1))
            tracker.complete(tracker.admit(slot), int(rng.integers(0, 40)), corrected, up)
        assert all(-tracker.bound <= offset <= tracker.bound for offset in tracker.offsets)
        assert all(-128 <= offset <= 127 for offset in tracker.offsets)


# Accumulator width


def test_widths():
    assert LIMIT_MAX == 1023 and COUNT_MAX == 1023
    assert tracking.ACCUMULATOR_WIDTH == 12
    assert tracking.accumulator_width(255, 1023) == 12
    assert tracking.accumulator_width(1024, 1023) == 12
    assert tracking.accumulator_width(1026, 1023) == 13
    # A 16-bit accumulator would allow limits up to 31745
    assert tracking.accumulator_width(31745, 1023) == 16
    assert tracking.accumulator_width(31746, 1023) == 17
    assert all(0 < limit <= LIMIT_MAX for limit in tracking.RECOMMENDED_LIMIT.values())


def worst_sequence(tracker, limit):
    """Bring the accumulator to limit - 1, then add the largest count, in both directions."""
    for sign in (1, -1):
        feed(tracker, 0, limit, sign * (limit - 1), corrected=limit - 1)
        feed(tracker, 0, limit, sign * COUNT_MAX, corrected=COUNT_MAX)
        # Largest stored value under the largest limit, then a completion of a small limit
        feed(tracker, 0, limit, sign * (limit - 1), corrected=limit - 1)
        feed(tracker, 0, 1, sign * COUNT_MAX, corrected=COUNT_MAX)


def test_no_overflow_at_the_largest_limit():
    tracker = Tracker()
    worst_sequence(tracker, LIMIT_MAX)
    assert tracker.largest_sum == LIMIT_MAX - 1 + COUNT_MAX
    assert tracker.largest_sum <= (1 << (tracking.ACCUMULATOR_WIDTH - 1)) - 1

    narrow = Tracker(width=tracking.ACCUMULATOR_WIDTH - 1)
    with pytest.raises(OverflowError):
        worst_sequence(narrow, LIMIT_MAX)


def test_random_limits_never_overflow():
    rng = np.random.default_rng(12)
    tracker = Tracker()
    for _ in range(20000):
        limit = int(rng.choice([int(rng.integers(1, LIMIT_MAX + 1)), LIMIT_MAX, 1]))
        corrected = int(rng.choice([COUNT_MAX, int(rng.integers(0, COUNT_MAX + 1))]))
        up = int(rng.choice([0, corrected, int(rng.integers(0, corrected + 1))]))
        tracker.complete(tracker.admit(0), limit, corrected, up)
        assert abs(tracker.accumulators[0]) < LIMIT_MAX
    assert tracker.largest_sum <= LIMIT_MAX - 1 + COUNT_MAX


@pytest.mark.parametrize("limit_max, count_max", [(3, 2), (5, 7), (8, 3)])
def test_largest_sum_by_search(limit_max, count_max):
    """Every accumulator value reachable at small sizes, and the largest sum formed from them."""
    reachable = {0}
    frontier = [0]
    largest = 0
    while frontier:
        value = frontier.pop()
        for limit, balance in itertools.product(range(1, limit_max + 1), range(-count_max, count_max + 1)):
            total = value + balance
            largest = max(largest, abs(total))
            following = total if -limit < total < limit else 0
            if following not in reachable:
                reachable.add(following)
                frontier.append(following)
    assert largest == limit_max - 1 + count_max
    width = tracking.accumulator_width(limit_max, count_max)
    assert largest <= (1 << (width - 1)) - 1 < largest * 2
