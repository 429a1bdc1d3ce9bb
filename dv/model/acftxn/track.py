"""Read-threshold tracking in the transaction model: registers, per-offset jobs and timed steps.

The model never predicts which offset a job is read at, because that depends on when earlier
completions leave. A tracked job carries one image per offset it can be read at, and the case
gives the result of each; the testbench's own tracker follows the offsets. What the script alone
settles (PSLVERR of every write, the bound, an offset right after a write or reset with no
completion that could have moved it) is predicted here.
"""

from dataclasses import dataclass

from . import constants as k
from . import parity
from . import script as op
from .framing import ScenarioError

INVALID_NONE = 0
ABORT_KNOWN = 1


def signed32(value):
    value &= 0xFFFF_FFFF
    return value - (1 << 32) if value >> 31 else value


@dataclass
class OffsetCheck:
    slot: int
    value: int
    event_position: int
    quiescent: bool


class Tracking:
    """Mixin of Scenario for the tracker's registers and the jobs of tracked slots."""

    # A test may set spread to a function (scenario, job, image) -> images by offset, which then
    # gives the images of a DECODE job on a slot that may have moved
    spread = None

    def _track_power_on(self):
        self.bound = k.BOUND_RESET
        # A slot may move once a job that can feed it was admitted or a nonzero value written
        self.may_move = [False] * k.NUM_SLOTS
        self.offset_writes = [[] for _ in range(k.NUM_SLOTS)]
        self.events.append(("bound", self.bound))

    # Jobs
    def _track_command(self, job, image):
        """Take a command's image, or its images per offset, and check that an untracked job is
        certainly read at offset 0."""
        if not job.event_position:
            job.event_position = len(self.events)
            self.events.append(("command", job.index))
        if isinstance(image, dict):
            reach = max(image)
            if sorted(image) != list(range(-reach, reach + 1)):
                raise ScenarioError(f"job {job.index}: images per offset must cover -R..R")
            if reach < self.bound:
                raise ScenarioError(f"job {job.index}: images up to offset {reach} under bound {self.bound}")
            if job.op != k.OP_DECODE:
                raise ScenarioError("only a DECODE job is read at an offset")
            sizes = {entry.codeword.size for entry in image.values()}
            if len(sizes) != 1:
                raise ScenarioError(f"job {job.index}: images of different lengths")
            job.offset_images = dict(image)
            job.image = image[0]
        else:
            job.image = image
        if job.invalid != INVALID_NONE or job.op != k.OP_DECODE:
            return
        if job.offset_images is None and self.may_move[job.slot] and self.spread is not None:
            self._track_command(job, self.spread(self, job, image))
            return
        if job.offset_images is None and self.may_move[job.slot]:
            raise ScenarioError(f"job {job.index}: slot {job.slot} may have moved from offset 0, so the job "
                                "needs images per offset")
        if any(self.gens[gen].limit for gen in job.candidates):
            self.may_move[job.slot] = True

    def offset_reach(self, job):
        return max(job.offset_images) if job.offset_images else 0

    def _live_tracked(self):
        return [job for job in self._epoch_jobs() if job.offset_images and not job.done_known]

    def same_at_every_offset(self, image, reach):
        """Images per offset that are all the one image, for a job whose offset cannot matter."""
        return {offset: image for offset in range(-reach, reach + 1)}

    def feeds(self, job):
        """True when some result the job may complete with feeds the tracker."""
        if job.op != k.OP_DECODE or job.invalid != INVALID_NONE:
            return False
        if job.abort_state == ABORT_KNOWN and not job.tag_uncertain:
            return False
        for results in self.offset_results(job).values():
            for gen, result in results.items():
                if result.status == k.OK and result.stage != k.STAGE_NONE and self.gens[gen].limit:
                    return True
        return False

    def offset_results(self, job):
        """{offset: {gen: Result}}, with None as the offset of an untracked job."""
        if job.offset_images:
            return job.offset_results
        return {None: job.results}

    def offset_outcomes(self, job):
        if job.offset_images:
            return job.offset_outcome_sets
        return {None: job.outcomes}

    def _track_results(self, job, run):
        """Run the job's results once per offset image, keeping offset 0's as the job's own."""
        if not job.offset_images:
            run(job)
            return
        job.offset_results = {}
        job.offset_outcome_sets = {}
        for offset, image in sorted(job.offset_images.items()):
            job.image = image
            job.results = {}
            job.outcomes = {}
            run(job)
            job.offset_results[offset] = job.results
            job.offset_outcome_sets[offset] = job.outcomes
        job.image = job.offset_images[0]
        job.results = job.offset_results[0]
        job.outcomes = job.offset_outcome_sets[0]

    def job_images(self, job):
        return list(job.offset_images.values()) if job.offset_images else [job.image]

    # Registers
    def _track_write(self, name, slot, data, strb):
        if name == "track_accumulator":
            return op.ERR_YES
        if name == "track_bound":
            if not strb & 1:
                return op.ERR_NO
            reserved, value = parity._byte0_write(self.bound, data, strb, k.BOUND_FIELDS)
            if reserved:
                return op.ERR_YES
            for job in self._live_tracked():
                if value > self.offset_reach(job):
                    raise ScenarioError(f"bound {value} lets job {job.index} be read beyond its images")
            self.bound = value
            self.events.append(("bound", value))
            return op.ERR_NO
        if name == "track_offset":
            value = signed32(data)
            if strb != 0xF or not -self.bound <= value <= self.bound:
                return op.ERR_YES
            self._offset_written(slot, value)
            return op.ERR_NO
        if name == "up":
            self._clear_event("up", slot)
            return op.ERR_NO
        raise AssertionError(name)

    def _offset_written(self, slot, value, admitted_before=()):
        """An accepted offset write. Every job of the slot that is live at the write is stale, and
        one that completed before it was overwritten, so only jobs that may be admitted after it
        can move the slot again."""
        after = frozenset(
            job.index
            for job in self._epoch_jobs()
            if job.slot == slot and job.invalid == INVALID_NONE and not job.admitted_known
            and job not in admitted_before
        )
        self.offset_writes[slot].append((len(self.events), value))
        self.events.append(("offset_write", slot, value, after))
        if value == 0:
            live = [job for job in self._epoch_jobs() if job.slot == slot and not job.done_known]
            if not live:
                self.may_move[slot] = False
        else:
            self.may_move[slot] = True

    def _track_read(self, step, name, slot):
        if name == "track_bound":
            self._fixed(step, self.bound)
            return
        kind = {"track_offset": op.TRACK_OFFSET, "track_accumulator": op.TRACK_ACCUMULATOR, "up": op.TRACK_UP}[name]
        step[4] = kind << 4 | slot << 8
        return kind

    # Steps
    def force_offset(self, slot, bit, cycles=1, job=None, offset=1):
        """Flip one stored bit of a slot's offset codeword by a force held for some cycles, at once
        or from offset cycles after the job's completion handshake."""
        if not 0 <= bit < k.OFFSET_CODE_BITS or cycles < 1:
            raise ScenarioError("a force names one of the 12 stored bits and lasts one or more cycles")
        if job is not None and not 1 <= offset <= 7:
            raise ScenarioError("a force follows its completion by 1 to 7 cycles")
        index = op.NO_JOB if job is None else job.index
        self.steps.append([op.FORCE_OFFSET, slot, bit, cycles, index, (offset if job is not None else 0) + 8])

    def check_offset(self, slot=op.ALL_SLOTS, value=None):
        """Compare read_offset with the testbench's tracker, or with a value the model must know
        from the script alone."""
        mode = op.OFFSET_TRACKER if value is None else op.OFFSET_FIXED
        if value is not None:
            slots = range(k.NUM_SLOTS) if slot == op.ALL_SLOTS else [slot]
            for each in slots:
                self.offset_checks.append(OffsetCheck(each, value, len(self.events), self.quiescent))
        self.steps.append([op.CHECK_OFFSET, slot, mode, (value or 0) & 0xFF, 0, 0])

    def check_steps(self, slot, min_up, min_down, low, high):
        """Ask for at least min_up steps up and min_down steps down of the slot since reset, and its
        offset now within low..high."""
        if not -self.bound <= low <= high <= self.bound:
            raise ScenarioError("the offset range of a step check lies within the bound")
        self.steps.append([op.CHECK_STEPS, slot, min_up, min_down, low & 0xFF, high & 0xFF])

    def timed_offset_write(self, slot, value, job, offset=1):
        """An offset write whose first access cycle is offset cycles after the completion handshake
        of job, which the testbench holds until then (completions held, job's completion next).
        With offset 1 it meets the tracker update of that completion."""
        if not -self.bound <= value <= self.bound:
            raise ScenarioError("a timed offset write must be accepted")
        if not -4 <= offset <= 7:
            raise ScenarioError("a timed write lies -4 to 7 cycles from its event")
        self.steps.append([op.TIMED_WRITE, k.track_offset_addr(slot), value & 0xFFFF_FFFF, job.index,
                           op.EVENT_COMPLETION, offset + 8])
        self._offset_written(slot, value, admitted_before=(job,))

    def timed_bound_write(self, value, job, offset=1):
        """A TRACK_BOUND write timed like timed_offset_write."""
        if not 0 <= value <= k.BOUND_FIELDS or not -4 <= offset <= 7:
            raise ScenarioError("a timed bound write must be accepted and lie -4 to 7 cycles from its event")
        self.steps.append([op.TIMED_WRITE, k.REG_TRACK_BOUND, value, job.index, op.EVENT_COMPLETION, offset + 8])
        self.bound = value
        self.events.append(("bound", value))

    def offset_write_at_admission(self, slot, value, tag, images, reads=1, offset=0):
        """A new command naming the slot whose handshake falls offset cycles before the first access
        cycle of an offset write of the slot. With offset 0 or more the job is live at the write
        and stale."""
        if not -self.bound <= value <= self.bound:
            raise ScenarioError("a timed offset write must be accepted")
        if self.pending[slot] is not None:
            raise ScenarioError("timed write on a slot with a pending commit")
        job = self._new_job(tag, slot, reads, k.OP_DECODE, images)
        if job.invalid != INVALID_NONE or job.tag_uncertain:
            raise ScenarioError("the command of a timed write must own its tag")
        self.steps.append([op.TIMED_WRITE, k.track_offset_addr(slot), value & 0xFFFF_FFFF, job.index,
                           op.EVENT_COMMAND, offset + 8])
        self.quiescent = False
        # The testbench checks that the handshake lands where offset puts it
        self._offset_written(slot, value, admitted_before=(job,) if offset >= 0 else ())
        self.passes(job)
        self.send()
        return job

    # Results at the end
    def _offset_view(self, slot, position, quiet=True):
        """(offset, accumulator) of the slot at an event position, each None where the script
        does not fix it. Only jobs that may be admitted after the slot's last write can move it:
        those commanded after the write and those it left in doubt. At a quiet point they have
        all completed, and elsewhere any of them may have."""
        history = self.events[:position]
        start = max(i for i, event in enumerate(history) if event[0] == "reset")
        offset = 0
        accumulator = 0
        origin = start
        maybe_after = frozenset()
        for index in range(start + 1, len(history)):
            event = history[index]
            if event[0] == "offset_write" and event[1] == slot:
                offset, accumulator, origin, maybe_after = event[2], 0, index, event[3]
            elif event[0] == "bound":
                if offset is not None:
                    offset = max(-event[1], min(event[1], offset))
                elif event[1] == 0:
                    offset = 0
            elif event[0] == ("done" if quiet else "command"):
                job = self.jobs[event[1]]
                if job.slot == slot and (job.event_position > origin or job.index in maybe_after) and self.feeds(job):
                    offset = accumulator = None
        if not quiet and any(self.feeds(self.jobs[index]) for index in maybe_after):
            offset = accumulator = None
        return offset, accumulator

    def _track_resolve(self, check):
        if check.kind in (op.TRACK_OFFSET, op.TRACK_ACCUMULATOR):
            offset, accumulator = self._offset_view(check.slot, check.event_position, check.quiescent)
            value = offset if check.kind == op.TRACK_OFFSET else accumulator
            if value is not None:
                self._fixed(check.step, value & 0xFFFF_FFFF)
            return True
        return False

    def _track_finish(self):
        for check in self.offset_checks:
            offset, _ = self._offset_view(check.slot, check.event_position, check.quiescent)
            if offset is None:
                raise ScenarioError(f"slot {check.slot}: the offset may have moved, so it has no fixed value")
            if offset != check.value:
                raise ScenarioError(f"slot {check.slot}: the test expects offset {check.value}, the model {offset}")

