"""Read-threshold tracking: up and down error counts and the per-slot offset tracker."""

import numpy as np

from . import bits as bitmod

SLOTS = 8
OFFSET_WIDTH = 8
BOUND_MAX = (1 << (OFFSET_WIDTH - 1)) - 1

# Largest corrected count of one job. A three-read map may ignore read 0 altogether, so an OK
# decode can differ from read 0 in every wire position of (1023,813).
COUNT_MAX = 1023

LIMIT_WIDTH = 10
LIMIT_MAX = (1 << LIMIT_WIDTH) - 1

# Tracking limit per code field value, about n / 20 to n / 25. The drift study sets (255,191) and
# (1023,813); the (63,45) value only follows the same proportion.
RECOMMENDED_LIMIT = {0: 3, 1: 12, 2: 40}


def accumulator_width(limit_max=LIMIT_MAX, count_max=COUNT_MAX):
    """Signed width of the accumulator's sum.

    A stored accumulator is always below the limit of the completion that wrote it, because a
    sum of L or more in magnitude steps and restarts from zero. The largest sum is therefore
    limit_max - 1 + count_max in magnitude, whatever limits the completions carry.
    """
    largest = limit_max - 1 + count_max
    return largest.bit_length() + 1


ACCUMULATOR_WIDTH = accumulator_width()


def error_counts(decoded, read0):
    """(corrected, up) of decoded words against read 0 over wire positions, last axis.

    An up error is a position decoded 1 that read 0 gave as 0, so the cell sat above the
    threshold. The down count is corrected - up.
    """
    decoded = np.asarray(decoded, dtype=np.uint8)
    read0 = np.asarray(read0, dtype=np.uint8)
    if decoded.shape != read0.shape:
        raise ValueError(f"decoded shape {decoded.shape} differs from read 0 {read0.shape}")
    corrected = np.count_nonzero(decoded != read0, axis=-1)
    up = np.count_nonzero((decoded == 1) & (read0 == 0), axis=-1)
    if corrected.ndim == 0:
        return int(corrected), int(up)
    return corrected, up


def llr_error_counts(n, shortening, llr_by_degree, read0):
    """(corrected, up) of the hard decisions of degree-ordered LLRs against read 0 in wire order.

    This is what the loader counts on channel LLRs and the bit update on every bit phase's new
    LLRs. Shortened positions are dropped, because they are not on the wire.
    """
    hard = (np.asarray(llr_by_degree) < 0).astype(np.uint8)
    return error_counts(bitmod.degree_to_wire(hard, n, shortening), read0)


class Tracker:
    """Offsets and accumulators of every slot, updated one completion at a time.

    Events are given in cycle order. A job is live from admit() to its completion, and an
    accepted offset write marks every live job of its slot stale. In one cycle, admissions come
    before the write, so a command accepted in the write's first access cycle is marked.
    complete() stands for the update, one cycle after the handshake: a write in the handshake
    cycle comes before it and marks the job, and a write in the update cycle comes after it and
    overwrites the update.

    Arithmetic follows the hardware: the sum is formed in a signed register of `width` bits and
    an out-of-range sum raises OverflowError instead of wrapping.
    """

    def __init__(self, slots=SLOTS, bound=BOUND_MAX, width=ACCUMULATOR_WIDTH, limit_max=LIMIT_MAX,
                 count_max=COUNT_MAX):
        if not 0 <= bound <= BOUND_MAX:
            raise ValueError(f"bound {bound} outside 0..{BOUND_MAX}")
        self.slots = slots
        self.bound_reset = bound
        self.width = width
        self.limit_max = limit_max
        self.count_max = count_max
        self.next_job = 0
        self.reset()

    def reset(self):
        """Reset drops every live job without a completion."""
        self.bound = self.bound_reset
        self.offsets = [0] * self.slots
        self.accumulators = [0] * self.slots
        self.live = {}
        self.stale = set()
        self.largest_sum = 0

    def admit(self, slot):
        """A command handshake of the slot. Returns the job, live until its completion."""
        job = self.next_job
        self.next_job += 1
        self.live[job] = slot
        return job

    def is_stale(self, job):
        return job in self.stale

    def live_jobs(self, slot):
        return [job for job, owner in self.live.items() if owner == slot]

    def write_offset(self, slot, value):
        """Software write of one offset. False (PSLVERR, no change) beyond the bound."""
        if not -self.bound <= value <= self.bound:
            return False
        self.offsets[slot] = value
        self.accumulators[slot] = 0
        self.stale.update(self.live_jobs(slot))
        return True

    def set_bound(self, bound):
        """New global bound; every offset outside it is clamped at once."""
        if not 0 <= bound <= BOUND_MAX:
            return False
        self.bound = bound
        self.offsets = [min(max(offset, -bound), bound) for offset in self.offsets]
        return True

    def _leave(self, job):
        if job not in self.live:
            raise ValueError(f"job {job} is not live")
        stale = job in self.stale
        self.stale.discard(job)
        return self.live.pop(job), stale

    def drop(self, job):
        """A completion that feeds nothing (a failure, an encode, an INVALID command)."""
        self._leave(job)

    def complete(self, job, limit, corrected, up):
        """One OK DECODE completion with its bank's limit. Returns the offset's change."""
        if not 0 <= limit <= self.limit_max:
            raise ValueError(f"limit {limit} outside 0..{self.limit_max}")
        if not 0 <= up <= corrected <= self.count_max:
            raise ValueError(f"counts corrected {corrected}, up {up} are not 0 <= up <= corrected <= {self.count_max}")
        slot, stale = self._leave(job)
        if limit == 0 or stale:
            return 0

        down = corrected - up
        total = self.accumulators[slot] + up - down
        top = (1 << (self.width - 1)) - 1
        if not -top - 1 <= total <= top:
            raise OverflowError(f"slot {slot}: sum {total} does not fit {self.width} signed bits")
        self.largest_sum = max(self.largest_sum, abs(total))

        if -limit < total < limit:
            self.accumulators[slot] = total
            return 0
        old = self.offsets[slot]
        step = 1 if total > 0 else -1
        self.offsets[slot] = min(max(old + step, -self.bound), self.bound)
        self.accumulators[slot] = 0
        return self.offsets[slot] - old
