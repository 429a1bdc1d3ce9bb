"""Transaction-level model of the whole block, driven by a scenario in script order."""

import dataclasses
from dataclasses import dataclass, field, replace

import numpy as np

from acfmodel import codes

from . import constants as k
from . import parity
from . import script as op
from .framing import ExpectedJob, Item, ScenarioError, simulate
from .outcome import completion_path, job_result, no_data
from .profile import RESET, merge, word_is_legal
from .track import Tracking

NO_GEN = 0xFFFF
ABORT_NONE = 0
ABORT_KNOWN = 1
ABORT_MAYBE = 2
INVALID_NONE = 0
INVALID_COMMAND = 1
INVALID_TAG = 2

# Positions (or lines) of one group of the iterative path
GROUP_LANES = 16


@dataclass
class Image:
    index: int
    codeword: np.ndarray
    errors: list
    junk: int = 0

    @property
    def reads(self):
        return [self.codeword ^ error for error in self.errors]


@dataclass
class Job:
    index: int
    epoch: int
    tag: int
    slot: int
    reads: int
    op: int
    image: Image
    invalid: int = INVALID_NONE
    tag_uncertain: bool = False
    candidates: dict = field(default_factory=dict)
    admitted_known: bool = False
    done_known: bool = False
    abort_state: int = ABORT_NONE
    items: list = field(default_factory=list)
    results: dict = field(default_factory=dict)
    close: tuple = None
    close_early: bool = False
    pass_beats: list = None
    framing_error: bool = None
    late_flip_at: int = None
    drained_item: int = None
    stage_flip_drained: int = None
    state_reads: list = field(default_factory=list)
    state_flips: list = field(default_factory=list)
    restart_flip: bool = False
    outcomes: dict = field(default_factory=dict)
    paths_seen: set = None
    path_cache: dict = field(default_factory=dict)
    offset_images: dict = None
    offset_results: dict = None
    offset_outcome_sets: dict = None
    event_position: int = 0

    @property
    def expects_passes(self):
        return self.invalid == INVALID_NONE


@dataclass
class ReadCheck:
    step: list
    kind: int
    slot: int
    index: int
    event_position: int
    quiescent: bool


class Scenario(Tracking):
    """A test builds a scenario step by step: register accesses, commits, commands, input passes
    and the points where the testbench waits. The model follows the interface rules for
    everything it can decide from that order alone. Outcomes that depend on exact cycles (an
    abort racing the first output beat, a tag reused around its completion handshake, a commit
    in the cycle of an admission) are left to the testbench, which sees the ports; for those the
    model supplies every result the rules allow and marks the job so that the testbench picks.
    """

    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.steps = []
        self.jobs = []
        self.images = []
        self.items = []
        self.released = 0
        self.gens = [RESET]
        self.epoch = 0
        self.events = []
        self.read_checks = []
        self.admitted_floor = -1
        self.ceiling_from = 0
        self.sent_first = {}
        self.completion_waits = []
        self.live_claims = set()
        self.input_drained = 0
        self.irq_enable = 0
        self.restart_history = []
        self.pinned = False
        self.pinned_from = 0
        self.pinned_live = set()
        self.state_settled = True
        self.offset_checks = []
        self.injection_serial = 0
        self._power_on()

    # State that reset returns to
    def _power_on(self):
        self.staging = [RESET] * k.NUM_SLOTS
        self.bank_gen = [[0, 0] for _ in range(k.NUM_SLOTS)]
        self.admission = [0] * k.NUM_SLOTS
        self.pending = [None] * k.NUM_SLOTS
        self.flip_job = [None] * k.NUM_SLOTS
        self.quiescent = True
        self.irq_enable = 0
        self.restart_value = k.RESTART_LIMIT_RESET
        self.restart_history.append((len(self.jobs), self.restart_value))
        self.contexts_value = k.CONTEXTS_RESET
        self.waiting_injections = {}
        self.events.append(("reset",))
        self._track_power_on()

    # Images and passes
    def image(self, codeword, errors=None, junk=True):
        codeword = np.asarray(codeword, dtype=np.uint8)
        padded = []
        for read in range(3):
            error = np.zeros(len(codeword), dtype=np.uint8)
            if errors is not None and read < len(errors) and errors[read] is not None:
                error = np.asarray(errors[read], dtype=np.uint8)
            padded.append(error)
        image = Image(len(self.images), codeword, padded, self._junk(len(codeword)) if junk else 0)
        self.images.append(image)
        return image

    def _junk(self, nbits):
        spare = (32 - nbits % 32) % 32
        if spare == 0:
            return 0
        return int(self.rng.integers(0, 1 << spare)) << (32 - spare)

    def item(self, job=None, read=0, beats=None, tlast_at=None, first=True, tag=None, pass_index=None,
             image=None, gate=None, offset=0):
        """Add a run of input beats in stream order; by default one well-formed pass of job.
        Its data starts at beat offset of the read, so that a pass can be sent in pieces."""
        if job is not None:
            image = job.image if image is None else image
            tag = job.tag if tag is None else tag
            pass_index = read if pass_index is None else pass_index
            if beats is None:
                beats = self._pass_beats(job)
            gate = job.index if gate is None else gate
        if beats is None or image is None or tag is None:
            raise ValueError("a stray item needs its image, tag and length")
        if tlast_at is None:
            tlast_at = beats - 1
        entry = Item(
            epoch=self.epoch,
            index=len(self.items),
            job=job.index if job is not None else -1,
            image=image.index,
            read=read,
            tag=tag,
            pass_index=0 if pass_index is None else pass_index,
            beats=beats,
            tlast_at=tlast_at,
            first=first,
            gate=-1 if gate is None else gate,
            offset=offset,
        )
        entry.floor = entry.gate
        if job is not None:
            job.items.append(entry)
            if job.tag_uncertain:
                entry.skip_owner = job.index
        self.items.append(entry)
        return entry

    def passes(self, job):
        """Every pass the job expects, well formed."""
        count = 1 if job.op == k.OP_ENCODE else job.reads
        return [self.item(job, read) for read in range(count)]

    def _pass_beats(self, job):
        return (job.image.codeword.size + 31) // 32

    def send(self, through=None):
        """Release the passes written so far, or those up to and including item through."""
        last = len(self.items) - 1 if through is None else through.index
        if last < self.released:
            return
        self.steps.append([op.SEND, self.released, last, 0, 0, 0])
        self._release(last)

    def _release(self, last):
        self.events.append(("items", self.released, last))
        for entry in self.items[self.released: last + 1]:
            entry.sent = True
            entry.floor = max(entry.floor, self.admitted_floor, entry.gate)
            if entry.first and entry.epoch == self.epoch:
                self.sent_first.setdefault(entry.tag, []).append(entry)
        self.released = last + 1
        self.quiescent = False

    def _bound_released(self):
        """Every released first beat is presented before any later command: no job created
        from here on can be admitted when one of them is."""
        for entry in self.items[self.ceiling_from: self.released]:
            if entry.ceiling is None:
                entry.ceiling = len(self.jobs) - 1
        self.ceiling_from = self.released

    def _admitted_up_to(self, job):
        self.admitted_floor = max(self.admitted_floor, job.index)

    # Commands
    def command(self, tag, slot, reads=1, opcode=k.OP_DECODE, image=None, passes=True, send=True):
        """Queue a command. A DECODE job of a tracked slot takes image as a dict of images by
        offset, -R..R, one for each offset it may be read at."""
        job = self._new_job(tag, slot, reads, opcode, image)
        self.steps.append([op.CMD, job.index, 0, 0, 0, 0])
        self.quiescent = False
        if job.expects_passes and passes:
            self.passes(job)
        if send:
            self.send()
        return job

    def _new_job(self, tag, slot, reads, opcode, image):
        job = Job(len(self.jobs), self.epoch, tag, slot, reads, opcode, None)
        if opcode not in (k.OP_DECODE, k.OP_ENCODE) or reads not in (1, 3) or (
            opcode == k.OP_ENCODE and reads != 1
        ):
            job.invalid = INVALID_COMMAND
        else:
            self._check_tag(job)
            if job.invalid == INVALID_NONE:
                self._bind(job)
        self._track_command(job, image)
        self.jobs.append(job)
        return job

    def _epoch_jobs(self):
        return [job for job in self.jobs if job.epoch == self.epoch]

    def _check_tag(self, job):
        owners = [
            other
            for other in self._epoch_jobs()
            if other.tag == job.tag and other.invalid == INVALID_NONE and not other.done_known
        ]
        if any(self._known_live(other) for other in owners):
            job.invalid = INVALID_TAG
        elif owners:
            job.tag_uncertain = True

    def _bind(self, job):
        slot = job.slot
        if self.pending[slot] is not None:
            # The command is held until the drain, then binds the new bank
            gen, bank = self.pending[slot]
            job.candidates = {gen: bank}
            self.bank_gen[slot][bank] = gen
            self.admission[slot] = bank
            self.pending[slot] = None
            self.flip_job[slot] = job
            self.events.append(("flip", slot))
        else:
            bank = self.admission[slot]
            job.candidates = {self.bank_gen[slot][bank]: bank}
        lengths = {self.gens[gen].pass_bits(job.op) for gen in job.candidates}
        if len(lengths) != 1:
            raise ScenarioError(f"job {job.index} may bind profiles with different pass lengths")

    def _own_items_released(self, job):
        return all(entry.sent for entry in job.items) and bool(job.items)

    def _known_live(self, job):
        return (
            job.invalid == INVALID_NONE
            and not job.tag_uncertain
            and job.admitted_known
            and not job.done_known
            and (
                (not self._own_items_released(job) and not self._skipped(job))
                or self._pinned_live(job)
                or job.index in self.live_claims
            )
        )

    def _skipped(self, job):
        """True when a released first beat may name a job after this one, which would close the
        passes this job still waits for as missing."""
        if job.epoch != self.epoch:
            return False
        for other in self.jobs[job.index + 1:]:
            if not other.expects_passes:
                continue
            for entry in self.sent_first.get(other.tag, ()):
                if entry.job != job.index and (entry.ceiling is None or entry.ceiling >= other.index):
                    return True
        return False

    def _known_undispatched(self, job):
        earlier = [other for other in self._epoch_jobs() if other.index < job.index]
        return sum(self._known_live(other) for other in earlier) >= k.IN_FLIGHT

    def _maybe_bound(self, slot, bank):
        return [
            job
            for job in self._epoch_jobs()
            if job.slot == slot
            and job.invalid == INVALID_NONE
            and not job.done_known
            and bank in job.candidates.values()
        ]

    # Waits
    def wait_cmd(self, job):
        self.steps.append([op.WAIT_CMD, job.index, 0, 0, 0, 0])
        self.live_claims.clear()
        self._admitted_up_to(job)
        for other in self._epoch_jobs():
            if other.index <= job.index:
                other.admitted_known = True

    def wait_cpl(self, job, still_live=()):
        """Wait for the job's completion. It completes jobs admitted before it only where the
        interface orders the two: in the hard path, or in the soft path unless the older job
        failed a HARD stage and this one started soft. Jobs in still_live are ones the test
        knows to be live when the wait ends and for the steps up to the next wait. The
        testbench checks that claim wherever a later step depends on it."""
        self.steps.append([op.WAIT_CPL, job.index, 0, 0, 0, 0])
        self.completion_waits.append((job, self.released))
        self.live_claims.clear()
        self._admitted_up_to(job)
        framing = self._framing_so_far()
        paths = self._paths(job, framing)
        for other in self._epoch_jobs():
            if other.index <= job.index:
                other.admitted_known = True
                if other is job or (not other.done_known and self._ordered(self._paths(other, framing), paths)):
                    self._mark_done(other)
        for other in still_live:
            if other.epoch != self.epoch or other.done_known or not other.admitted_known:
                raise ScenarioError(f"job {other.index} cannot be known live after the wait for job {job.index}")
            self.live_claims.add(other.index)
        self._resolve_pending()

    def _framing_so_far(self):
        """Framing errors of this epoch's jobs whose last pass closes in the beats released so
        far. Copies of the items are framed, so the final framing in finish() starts clean."""
        jobs = [other for other in self._epoch_jobs() if other.expects_passes]
        expected = []
        for other in jobs:
            profile = self.gens[next(iter(other.candidates))]
            count = 1 if other.op == k.OP_ENCODE else other.reads
            beats = (profile.pass_bits(other.op) + 31) // 32
            expected.append(ExpectedJob(other.index, other.tag, [beats] * count, self._image_index(other),
                                        self._fills(other)))
        items = [replace(entry) for entry in self.items[: self.released] if entry.epoch == self.epoch]
        try:
            outcome = simulate(expected, items)
        except ScenarioError:
            return {}
        return {index: outcome.framing_error[index] for index in outcome.close}

    def _fills(self, job):
        """Passes of the job that may feed the hard decoder or the encoder. We count pass 0 of a job
        that may fail its parity check or have no stage among them, since the interface leaves open
        where such a pass goes."""
        for gen in job.candidates:
            profile = self.gens[gen]
            soft = profile.policy & k.POLICY_SOFT1 or (profile.policy & k.POLICY_SOFT3 and job.reads == 3)
            if job.op == k.OP_ENCODE or profile.policy & k.POLICY_HARD or not soft or not profile.parity_ok:
                return frozenset({0})
        return frozenset()

    @staticmethod
    def _image_index(job):
        return job.image.index if job.image is not None and job.image.index >= 0 else None

    def _paths(self, job, framing):
        """Every path the job may complete in, as PATH_HARD, PATH_SOFT_AFTER_HARD and PATH_SOFT.
        A job whose passes have not all closed may still get a framing error."""
        if job.invalid != INVALID_NONE:
            return {k.PATH_HARD}
        errors = [framing[job.index]] if job.index in framing else [False, True]
        paths = set()
        for gen in job.candidates:
            for error in errors:
                for number, image in enumerate(self.job_images(job)):
                    if (gen, error, number) not in job.path_cache:
                        job.path_cache[gen, error, number] = completion_path(job, self.gens[gen], error, image)
                    path = job.path_cache[gen, error, number]
                    paths |= {k.PATH_HARD, k.PATH_SOFT_AFTER_HARD} if path == k.PATH_EITHER else {path}
        # A tag that may be taken leaves the job INVALID, and an abort that lands before the
        # job moves to the soft path leaves it in the hard path
        if job.tag_uncertain or job.abort_state != ABORT_NONE:
            paths.add(k.PATH_HARD)
        job.paths_seen = paths if job.paths_seen is None else job.paths_seen | paths
        return paths

    @staticmethod
    def _ordered(older, younger):
        """True when an older job in any of the paths older must complete before a younger
        job in any of the paths younger."""
        for first in older:
            for second in younger:
                if (first == k.PATH_HARD) != (second == k.PATH_HARD):
                    return False
                if first == k.PATH_SOFT_AFTER_HARD and second == k.PATH_SOFT:
                    return False
        return True

    def wait_bank(self, slot, bank):
        """Wait until no job may be bound to the bank, youngest first, so that a commit that
        writes it flips at once."""
        holders = self._maybe_bound(slot, bank)
        while holders:
            self.wait_cpl(holders[-1])
            holders = self._maybe_bound(slot, bank)

    def wait_idle(self):
        self.steps.append([op.WAIT_IDLE, 0, 0, 0, 0, 0])
        self.live_claims.clear()
        self._bound_released()
        self.admitted_floor = len(self.jobs) - 1
        for other in self._epoch_jobs():
            other.admitted_known = True
            self._mark_done(other)
        self._resolve_pending()
        self.quiescent = True

    def _mark_done(self, job):
        if not job.done_known:
            job.done_known = True
            self.events.append(("done", job.index))

    def _resolve_pending(self):
        for slot in range(k.NUM_SLOTS):
            if self.pending[slot] is None:
                continue
            gen, bank = self.pending[slot]
            if not self._maybe_bound(slot, bank):
                self.bank_gen[slot][bank] = gen
                self.admission[slot] = bank
                self.pending[slot] = None
                self.events.append(("flip", slot))

    def delay(self, cycles):
        self.steps.append([op.DELAY, cycles, 0, 0, 0, 0])
        self.live_claims.clear()

    def wait_input(self, presented=False):
        """Wait until every released beat has been accepted. A job with a data beat among them
        is then known to be dispatched. With presented, wait only until the first beat of every
        released item has been presented, which a held beat also ends: a command after the
        wait is then admitted later than each of those first beats is presented."""
        self.steps.append([op.WAIT_INPUT, int(presented), 0, 0, 0, 0])
        self.live_claims.clear()
        self._bound_released()
        if not presented:
            self.input_drained = self.released

    def knobs(self, in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0):
        """Percentages of idle input cycles, output and completion stalls, and command gaps."""
        self.steps.append([op.KNOBS, in_gap, out_stall, cpl_stall, cmd_gap, 0])

    def hold_completions(self, hold):
        self.steps.append([op.HOLD_CPL, int(hold), 0, 0, 0, 0])

    # Registers
    @staticmethod
    def decode_addr(addr):
        """Return (name, slot, index) of an address, or None when unmapped."""
        if addr & 3:
            return None
        fixed = {
            k.REG_ID: "id",
            k.REG_STATUS: "status",
            k.REG_ABORT: "abort",
            k.REG_COMMIT: "commit",
            k.REG_COMMIT_STATUS: "commit_status",
            k.REG_PARITY_INJECT: "parity_inject",
            k.REG_DROP_COUNT: "drop_count",
            k.REG_IRQ_STATUS: "irq_status",
            k.REG_IRQ_ENABLE: "irq_enable",
            k.REG_RESTART_LIMIT: "restart_limit",
            k.REG_STATE_INJECT: "state_inject",
            k.REG_CONTEXTS: "contexts",
            k.REG_STATE_ERROR_LAST: "state_error_last",
            k.REG_TRACK_BOUND: "track_bound",
        }
        if addr in fixed:
            return fixed[addr], 0, 0
        if k.REG_LIVE <= addr < k.REG_LIVE + 4 * k.NUM_SLOTS:
            return "live", (addr - k.REG_LIVE) // 4, 0
        if k.REG_TRACK_OFFSET <= addr < k.REG_TRACK_OFFSET + 4 * k.NUM_SLOTS:
            return "track_offset", (addr - k.REG_TRACK_OFFSET) // 4, 0
        if k.REG_TRACK_ACCUMULATOR <= addr < k.REG_TRACK_ACCUMULATOR + 4 * k.NUM_SLOTS:
            return "track_accumulator", (addr - k.REG_TRACK_ACCUMULATOR) // 4, 0
        if k.REG_STAGING <= addr < k.REG_STAGING + k.SLOT_STRIDE * k.NUM_SLOTS:
            offset = addr - k.REG_STAGING
            slot, within = divmod(offset, k.SLOT_STRIDE)
            store, word = divmod(within, 16)
            if store < 3:
                return ("staging", "bank0", "bank1")[store], slot, word // 4
            return None
        if k.REG_CORRECTED <= addr < k.REG_CORRECTED + k.SLOT_STRIDE * k.NUM_SLOTS:
            slot, within = divmod(addr - k.REG_CORRECTED, k.SLOT_STRIDE)
            if within == 0:
                return "corrected", slot, 0
            if within == 4:
                return "uncorrectable", slot, 0
            if within == k.REG_STATE_ERRORS - k.REG_CORRECTED:
                return "state_errors", slot, 0
            if within == k.REG_UP - k.REG_CORRECTED:
                return "up", slot, 0
            index = (within - 8) // 4
            if 0 <= index < k.HISTOGRAM_BINS:
                return "histogram", slot, index
        return None

    @staticmethod
    def wait_states(addr):
        return 1 if 0x400 <= addr <= 0x7FF else 0

    def write(self, addr, data, strb=0xF, expect=None):
        decoded = self.decode_addr(addr)
        err = self._write_effect(decoded, addr, data, strb)
        if expect is not None and expect != err:
            raise ScenarioError(f"write to {addr:#x}: test expects PSLVERR {expect}, model says {err}")
        self.steps.append([op.WRITE, addr, data, strb, err, self.wait_states(addr)])
        return err

    def _write_effect(self, decoded, addr, data, strb):
        if decoded is None:
            return op.ERR_YES
        name, slot, index = decoded
        if name in ("id", "status", "commit_status", "live", "bank0", "bank1", "state_error_last"):
            return op.ERR_YES
        if name in ("abort", "commit", "parity_inject") and strb != 0xF:
            return op.ERR_YES
        if name == "abort":
            raise ScenarioError("use abort() so that the model sees the tag")
        if name == "commit":
            raise ScenarioError("use commit() so that the model sees the slot")
        if name == "parity_inject":
            raise ScenarioError("use inject() so that the model sees the target")
        if name == "staging":
            if self._commit_pending(slot):
                return op.ERR_YES
            merged = merge(self.staging[slot].words[index], data, strb)
            if not word_is_legal(index, merged):
                return op.ERR_YES
            self.staging[slot] = self.staging[slot].written(index, merged)
            return op.ERR_NO
        if name == "drop_count":
            self._clear_event("drop_count", 0)
            return op.ERR_NO
        if name in ("corrected", "uncorrectable"):
            self._clear_event(name, slot)
            return op.ERR_NO
        if name == "histogram":
            self._clear_event(name, (slot, index))
            return op.ERR_NO
        if name == "irq_status":
            value = merge(0, data, strb) & k.IRQ_MASK
            self._clear_event("irq_status", value)
            return op.ERR_NO
        if name == "irq_enable":
            self.irq_enable = merge(self.irq_enable, data, strb) & k.IRQ_MASK
            return op.ERR_NO
        if name in ("restart_limit", "state_inject", "state_errors"):
            return self._state_write(name, slot, data, strb)
        if name == "contexts":
            err, self.contexts_value = parity.contexts_write(self.contexts_value, data, strb)
            return op.ERR_YES if err else op.ERR_NO
        if name in ("track_bound", "track_offset", "track_accumulator", "up"):
            return self._track_write(name, slot, data, strb)
        raise AssertionError(name)

    def _clear_event(self, name, detail):
        self.events.append(("clear", name, detail, self.quiescent))

    def _commit_pending(self, slot):
        """True when a commit is known to be pending; raise when it may or may not be."""
        flip_job = self.flip_job[slot]
        if flip_job is not None and not flip_job.admitted_known:
            raise ScenarioError(f"slot {slot}: the held command may not have been admitted yet")
        if self.pending[slot] is None:
            return False
        _, bank = self.pending[slot]
        holders = self._maybe_bound(slot, bank)
        if any(self._known_live(job) and set(job.candidates.values()) == {bank} for job in holders):
            return True
        raise ScenarioError(f"slot {slot}: the pending commit may already have drained")

    def read(self, addr):
        decoded = self.decode_addr(addr)
        if self.quiescent and decoded and decoded[0] in ("state_errors", "state_error_last", "irq_status"):
            self.settle_state()
        step = [op.READ, addr, 0, 0, 0, self.wait_states(addr)]
        self.steps.append(step)
        if decoded is None:
            step[4] = op.ERR_YES
            return
        name, slot, index = decoded
        if name == "id":
            self._fixed(step, k.ID_VALUE)
        elif name in ("abort", "commit", "parity_inject", "state_inject"):
            self._fixed(step, 0)
        elif name == "restart_limit":
            self._fixed(step, self.restart_value)
        elif name == "contexts":
            self._fixed(step, self.contexts_value)
        elif name in ("state_errors", "state_error_last"):
            self._state_read(step, name, slot)
        elif name in ("staging", "bank0", "bank1"):
            if name == "staging":
                profile = self.staging[slot]
            else:
                bank = 0 if name == "bank0" else 1
                flip_job = self.flip_job[slot]
                if flip_job is not None and not flip_job.admitted_known:
                    raise ScenarioError(f"slot {slot}: bank contents depend on a held command")
                if self.pending[slot] is not None:
                    self._commit_pending(slot)
                profile = self.gens[self.bank_gen[slot][bank]]
            self._fixed(step, profile.words[index])
            step[4] = op.ERR_YES if profile.corrupt[index] else op.ERR_NO
        elif name == "irq_enable":
            self._fixed(step, self.irq_enable)
            step[4] |= op.TRACK_IRQ_ENABLE << 4
        elif name in ("track_bound", "track_offset", "track_accumulator", "up"):
            kind = self._track_read(step, name, slot)
            if kind is not None:
                self.read_checks.append(ReadCheck(step, kind, slot, 0, len(self.events), self.quiescent))
        else:
            track = {
                "status": op.TRACK_STATUS,
                "commit_status": op.TRACK_COMMIT_STATUS,
                "drop_count": op.TRACK_DROP_COUNT,
                "live": op.TRACK_LIVE,
                "irq_status": op.TRACK_IRQ_STATUS,
                "corrected": op.TRACK_CORRECTED,
                "uncorrectable": op.TRACK_UNCORRECTABLE,
                "histogram": op.TRACK_HISTOGRAM,
            }[name]
            step[4] = track << 4 | slot << 8 | index << 12
            self.read_checks.append(ReadCheck(step, track, slot, index, len(self.events), self.quiescent))
            if name == "commit_status" and self.quiescent:
                self._fixed(step, self._commit_status())

    @staticmethod
    def _fixed(step, value, mask=0xFFFF_FFFF):
        step[2] = value
        step[3] = mask
        step[4] |= 1 << 2

    def _commit_status(self):
        value = 0
        for slot in range(k.NUM_SLOTS):
            if self.pending[slot] is not None:
                value |= 1 << slot
            value |= self.admission[slot] << (8 + slot)
        return value

    def commit(self, slot, strb=0xF):
        """Write COMMIT and follow the commit table for the slot."""
        if strb != 0xF:
            self.steps.append([op.COMMIT, slot, NO_GEN, op.ERR_YES, strb, 0])
            return op.ERR_YES
        gen, bank, err = self._commit_effect(slot)
        self.steps.append([op.COMMIT, slot, gen, err, strb, 0])
        return err

    def _commit_effect(self, slot):
        if self._commit_pending(slot):
            return NO_GEN, None, op.ERR_YES
        gen = len(self.gens)
        self.gens.append(self.staging[slot])
        other = 1 - self.admission[slot]
        holders = self._maybe_bound(slot, other)
        waiting = [
            job
            for job in self._epoch_jobs()
            if job.slot == slot and job.invalid == INVALID_NONE and not job.admitted_known
        ]
        if not holders:
            for job in waiting:
                job.candidates[gen] = other
            self.bank_gen[slot][other] = gen
            self.admission[slot] = other
            self.events.append(("flip", slot))
        elif any(self._known_live(job) and set(job.candidates.values()) == {other} for job in holders):
            # One job known to be live on the other bank is enough to hold the commit
            for job in waiting:
                job.candidates[gen] = other
            self.pending[slot] = (gen, other)
        else:
            raise ScenarioError(f"slot {slot}: whether the commit waits depends on timing")
        for job in waiting:
            lengths = {self.gens[g].pass_bits(job.op) for g in job.candidates}
            if len(lengths) != 1:
                raise ScenarioError(f"job {job.index} may bind profiles with different pass lengths")
        return gen, other, op.ERR_NO

    def commit_in_admission_cycle(self, slot, tag, image, reads=1, opcode=k.OP_DECODE, delta=0):
        """Time a commit against the handshake of a new command naming the slot.

        delta is the command handshake cycle minus the commit's access cycle, aimed at by the
        testbench; the binding is then decided from what it observes.
        """
        job = Job(len(self.jobs), self.epoch, tag, slot, reads, opcode, image)
        self._check_tag(job)
        if job.invalid != INVALID_NONE or job.tag_uncertain:
            raise ScenarioError("the command of a timed commit must own its tag")
        old_bank = self.admission[slot]
        job.candidates = {self.bank_gen[slot][old_bank]: old_bank}
        self.jobs.append(job)
        gen, bank, err = self._commit_effect(slot)
        if err != op.ERR_NO or self.pending[slot] is not None:
            raise ScenarioError("a timed commit must flip at once")
        job.candidates[gen] = bank
        lengths = {self.gens[g].pass_bits(job.op) for g in job.candidates}
        if len(lengths) != 1:
            raise ScenarioError("the two banks of a timed commit must agree on the pass length")
        self._track_command(job, image)
        self.steps.append([op.COMMIT_SYNC, slot, gen, job.index, delta + 8, 0])
        self.quiescent = False
        self.passes(job)
        self.send()
        return job

    # Accesses timed against the flip of a pending commit
    def _held_alone(self, job, what):
        if not self.pinned or not self._known_live(job):
            raise ScenarioError(f"{what}: job {job.index} must be live with its completion held")
        others = [other for other in self._epoch_jobs() if not other.done_known and other is not job]
        if others:
            raise ScenarioError(f"{what}: job {job.index} must be the only job in the block")

    def irq_lag(self, job):
        """Release the held completion of job, the only job in the block, and measure the cycles
        from its handshake to irq high. IRQ_ENABLE must hold DONE alone and IRQ_STATUS be clear."""
        self._held_alone(job, "irq lag")
        if self.irq_enable != k.IRQ_DONE:
            raise ScenarioError("the irq lag is measured with DONE enabled alone")
        self.steps.append([op.IRQ_LAG, job.index, 0, 0, 0, 0])
        self.wait_cpl(job)

    def _flip_holder(self, job, what):
        self._held_alone(job, what)
        if self.irq_enable != k.IRQ_COMMIT:
            raise ScenarioError(f"{what}: the flip is found with COMMIT enabled alone")
        slot = job.slot
        if self.pending[slot] is None or self._maybe_bound(slot, self.pending[slot][1]) != [job]:
            raise ScenarioError(f"{what}: job {job.index} must hold the pending commit of slot {slot} alone")

    def flip_lag(self, job):
        """Release the held completion of job, whose bank a pending commit waits for, and measure
        the cycles from that handshake to the flip, found from irq with COMMIT enabled alone."""
        self._flip_holder(job, "flip lag")
        self.steps.append([op.FLIP_LAG, job.index, 0, 0, 0, 0])
        self.wait_cpl(job)

    def access_at_flip(self, job, addr, offset=0, data=None, strb=0xF):
        """An access to a profile word of job's slot whose setup phase is offset cycles after the
        flip of the slot's pending commit, which job holds. The access phase acts on the state of
        its own cycle, so from offset 0 on a read returns the copied word and a staging write is
        accepted, and before it the commit is still pending. A flip_lag step must come first."""
        self._flip_holder(job, "access at a flip")
        decoded = self.decode_addr(addr)
        if decoded is None or decoded[0] not in ("staging", "bank0", "bank1") or decoded[1] != job.slot:
            raise ScenarioError("an access at a flip names a profile word of the committed slot")
        if not -1 <= offset <= 1:
            raise ScenarioError("an access at a flip lies one cycle around it at most")
        step = [op.FLIP_ACCESS, addr | int(data is not None) << 12 | strb << 16, data or 0, job.index, 0, 0]
        if offset < 0:
            value, err = self._flip_access_effect(decoded, addr, data, strb)
            self.steps.append(step)
            self.wait_cpl(job)
        else:
            self.steps.append(step)
            self.wait_cpl(job)
            value, err = self._flip_access_effect(decoded, addr, data, strb)
        step[4] = value
        step[5] = offset + 8 | err << 8
        return err

    def _flip_access_effect(self, decoded, addr, data, strb):
        name, slot, word = decoded
        if data is not None:
            return 0, self._write_effect(decoded, addr, data, strb)
        if name == "staging":
            profile = self.staging[slot]
        else:
            profile = self.gens[self.bank_gen[slot][0 if name == "bank0" else 1]]
        return profile.words[word], op.ERR_YES if profile.corrupt[word] else op.ERR_NO

    def inject(self, slot, store, word, strb=0xF, after_last_stage=()):
        """Flip the parity of one word. A job that has read its bank at dispatch sees the flip
        at its next stage start. Jobs in after_last_stage are ones the test knows to have
        started their last stage when the flip lands, so the flip has no effect on them."""
        value = k.inject_value(slot, store, word)
        settled = {job.index for job in after_last_stage}
        if settled and (strb != 0xF or store not in (k.STORE_BANK0, k.STORE_BANK1)):
            raise ScenarioError("only a flip that lands on a bank can follow a last stage start")
        if strb != 0xF or store == 3:
            self.steps.append([op.INJECT, value, NO_GEN, 0, op.ERR_YES, strb])
            return
        if store == k.STORE_STAGING:
            self.staging[slot] = self.staging[slot].flipped(word)
            self.steps.append([op.INJECT, value, NO_GEN, 0, op.ERR_NO, strb])
            return
        if self.pending[slot] is not None or (
            self.flip_job[slot] is not None and not self.flip_job[slot].admitted_known
        ):
            raise ScenarioError("injection into a slot whose banks are changing")
        old = self.bank_gen[slot][store]
        gen = len(self.gens)
        self.gens.append(self.gens[old].flipped(word))
        self.bank_gen[slot][store] = gen
        rebind = 0
        late = []
        for job in self._maybe_bound(slot, store):
            if set(job.candidates.values()) != {store}:
                raise ScenarioError(f"job {job.index} may or may not be bound to bank {store}")
            if self._known_undispatched(job):
                del job.candidates[old]
                job.candidates[gen] = store
                rebind = 1
            elif self._known_dispatched(job):
                late.append(job)
            else:
                raise ScenarioError(f"job {job.index} may or may not have read its bank already")
        if rebind and late:
            raise ScenarioError("a flip that some jobs see at dispatch and others only later")
        if not settled <= {job.index for job in late}:
            raise ScenarioError("a flip after the last stage start names a job that is not known "
                                "to be dispatched on that bank")
        # Jobs past dispatch keep their version and see the flip at a later stage start
        for job in late:
            if job.index in settled:
                job.stage_flip_drained = self.input_drained
            else:
                job.late_flip_at = self.released
        self.steps.append([op.INJECT, value, gen, rebind, op.ERR_NO, strb])

    def _known_dispatched(self, job):
        """True when a beat of the job was released and drained by wait_input."""
        own = [entry.index for entry in job.items if entry.sent and entry.index < self.input_drained]
        if not own:
            return False
        job.drained_item = own[0]
        return True

    def abort(self, tag, strb=0xF):
        self.steps.append([op.ABORT, tag, strb, 0, 0, 0])
        if strb != 0xF:
            self.steps[-1][3] = op.ERR_YES
            return
        for job in self._epoch_jobs():
            if job.tag != tag or job.invalid != INVALID_NONE or job.done_known:
                continue
            if self._known_live(job) and job.abort_state == ABORT_NONE:
                job.abort_state = ABORT_KNOWN
            else:
                job.abort_state = ABORT_MAYBE

    def abort_in_admission_cycle(self, slot, tag, image, delta=0):
        """Time an abort of a new command's tag against that command's handshake.

        delta is the command handshake cycle minus the abort's access cycle; the testbench
        decides from what it observes whether the job owned the tag in the cycle after.
        """
        job = Job(len(self.jobs), self.epoch, tag, slot, 1, k.OP_DECODE, image)
        self._check_tag(job)
        if job.invalid != INVALID_NONE or job.tag_uncertain:
            raise ScenarioError("the command of a timed abort must own its tag")
        self._bind(job)
        job.abort_state = ABORT_MAYBE
        self._track_command(job, image)
        self.jobs.append(job)
        self.steps.append([op.ABORT_SYNC, tag, job.index, delta + 8, 0, 0])
        self.quiescent = False
        self.passes(job)
        self.send()
        return job

    # Timed steps that race a completion handshake
    def command_at_completion(self, tag, slot, reads=1, opcode=k.OP_DECODE, image=None, owner_tag=None,
                              delta=0):
        """Present a command so that its handshake lands delta cycles after the completion
        handshake of owner_tag, which the testbench holds until then."""
        job = Job(len(self.jobs), self.epoch, tag, slot, reads, opcode, image)
        job.tag_uncertain = True
        bank = self.admission[slot]
        if self.pending[slot] is not None:
            raise ScenarioError("timed command on a slot with a pending commit")
        job.candidates = {self.bank_gen[slot][bank]: bank}
        self._track_command(job, image)
        self.jobs.append(job)
        self.steps.append([op.SYNC_CMD, job.index, tag if owner_tag is None else owner_tag, delta + 8, 0, 0])
        self.quiescent = False
        self.passes(job)
        self.send()
        return job

    def clear_at_completion(self, addr, data=0, lag=None):
        """Clear a counter or IRQ_STATUS bits lag cycles after the next completion handshake,
        which the testbench holds until then. By default the clear meets the update."""
        decoded = self.decode_addr(addr)
        if decoded is None or decoded[0] not in ("corrected", "uncorrectable", "irq_status"):
            raise ScenarioError("timed clears are for the per-slot counters and IRQ_STATUS")
        name, slot, _ = decoded
        # Both are cleared in the first cycle of the access phase, one before the access
        # completes. A counter takes a completion in the cycle after its handshake, and
        # IRQ_STATUS takes DONE in the handshake cycle.
        if lag is None:
            lag = 1 if name == "irq_status" else 2
        if not 0 <= lag <= 4:
            raise ScenarioError("a timed clear lags its completion by 0 to 4 cycles")
        self.steps.append([op.CLEAR_SYNC, addr, data, lag, 0, 0])
        detail = data & k.IRQ_MASK if name == "irq_status" else slot
        self.events.append(("clear", name, detail, False))

    def check_irq(self):
        self.steps.append([op.CHECK_IRQ, 0, 0, 0, 0, 0])

    def check_pending(self, slot, expected):
        self.steps.append([op.CHECK_PENDING, slot, int(expected), 0, 0, 0])

    def check_admitted(self, job, expected):
        self.steps.append([op.CHECK_ADMITTED, job.index, int(expected), 0, 0, 0])

    def read_status_settled(self, settle=64, refused=()):
        """Read STATUS where it is exact: every job in the block is waiting for a pass that has
        not been released, so none can have completed. After the settle delay the first four
        hold the job indices and the rest are pending. Commands in refused are held at the
        command port, which the test checks with check_admitted."""
        outside = {job.index for job in refused}
        live = [job for job in self._epoch_jobs() if not job.done_known and job.index not in outside]
        if any(job.admitted_known for job in refused):
            raise ScenarioError("a command known to be admitted cannot be held at the port")
        for job in live:
            if not self._known_live(job):
                raise ScenarioError(f"job {job.index} may have moved on, so STATUS is not exact")
        holding = min(len(live), k.IN_FLIGHT)
        pending = len(live) - holding
        if pending > k.PENDING_DEPTH:
            raise ScenarioError("more jobs than the pending queue and the job indices can hold")
        self.delay(settle)
        step = [op.READ, k.REG_STATUS, 0, 0, 0, self.wait_states(k.REG_STATUS)]
        self._fixed(step, pending | holding << 8, k.STATUS_FIELDS)
        step[4] |= op.TRACK_STATUS << 4
        self.steps.append(step)
        return pending, holding

    def lost_window(self, kind, first, last):
        """Measure the input cycles lost from the close of the job before first to the close of
        last, against one beat per cycle."""
        if first.index < 1 or last.index < first.index:
            raise ScenarioError("a window needs a job before it and at least one job")
        self.steps.append([op.LOST_WINDOW, kind, first.index, last.index, 0, 0])

    def lost_check(self):
        self.steps.append([op.LOST_CHECK, 0, 0, 0, 0, 0])

    def stray_at_write(self, addr, data, item, offset):
        """Write addr so that the single stray beat of item is accepted offset cycles after the
        first cycle of the write's access phase. The testbench judges the outcome from what it
        sees, since the beat may be taken later than aimed."""
        if item.beats != 1 or item.first or item.job != -1:
            raise ScenarioError("a timed stray is one beat of no job, without a first-beat flag")
        if item.index != self.released:
            raise ScenarioError("the timed stray must be the next item to release")
        decoded = self.decode_addr(addr)
        if decoded is None or decoded[0] not in ("drop_count", "irq_status"):
            raise ScenarioError("timed strays meet writes to DROP_COUNT or IRQ_STATUS")
        self.steps.append([op.STRAY_SYNC, addr, data, item.index, offset + 8, self.wait_states(addr)])
        self._bound_released()
        self._release(item.index)
        self._bound_released()
        detail = 0 if decoded[0] == "drop_count" else data & k.IRQ_MASK
        self.events.append(("clear", decoded[0], detail, False))

    def mark_start(self):
        self.steps.append([op.MARK, 0, 0, 0, 0, 0])

    def mark_stop(self, code_bits, minimum_bits_per_cycle):
        self.steps.append([op.MARK, 1, code_bits, int(round(minimum_bits_per_cycle * 100)), 0, 0])

    def latency(self, job, policy, kmax, limit=0):
        """Print the cycles from the last input beat of a lone job to its completion handshake,
        check that it ran kmax iterations, and fail above limit (0 reports only)."""
        if not 1 <= kmax <= 8:
            raise ScenarioError("kmax is 1 to 8")
        self.steps.append([op.LATENCY, job.index, policy, kmax, limit, 0])

    def restart_cost(self, clean, upset, phase, first=None):
        """Print the cycles that a restart added to the lone job upset, against the lone job clean
        with the same word and no error, and fail above the clean job's latency. phase is the phase
        of the attempt that found the error, 2i - 1 for the line phase of iteration i and 2i for
        its bit phase. first is a job whose error the first line phase found. Against it the
        testbench also checks that the cost fits phase rather than a phase of the same kind an
        iteration earlier or later."""
        if (first is None) != (phase == 1):
            raise ScenarioError("a cost after the first line phase is placed against one found there")
        jobs = (clean, upset) if first is None else (clean, upset, first)
        gens = {gen for job in jobs for gen in job.candidates}
        if len(gens) != 1:
            raise ScenarioError("the jobs of a restart cost must decode under one profile version")
        profile = self.gens[gens.pop()]
        if not 1 <= phase <= 2 * profile.kmax:
            raise ScenarioError(f"phase {phase} is not a phase of an attempt at Kmax {profile.kmax}")
        groups = (codes.CODES[profile.code].n + 1) // GROUP_LANES
        self.steps.append([op.RESTART_COST, clean.index, upset.index, op.NO_JOB if first is None else first.index,
                           phase, groups])

    def iterative_throughput(self, first, last, iterations, limit):
        """Print the average completion spacing of jobs first to last with the CONTEXTS value,
        check that each ran the given iterations, and fail above limit cycles per codeword."""
        if last.index <= first.index:
            raise ScenarioError("the window needs at least two jobs")
        self.steps.append([op.ITERATIVE_THROUGHPUT, first.index, last.index, iterations, limit,
                           self.contexts_value])

    def reset(self, cycles=3, first_job_args=None, first_read=None, first_beat=False, first_access=None,
              first_stray=None):
        """Reset in mid-traffic; optionally a command (the arguments of command()) and an APB
        read in the first cycle after. With first_beat a first beat naming that command's pass 0
        is presented in the same cycle, ahead of the command's passes. It is stray, because the
        job counts only from the cycle after its handshake, and must be accepted at once.
        first_stray, in place of first_beat, is a run of beats given as the arguments of item()
        for no job, whose first beat is presented in that cycle.

        first_access, in place of first_read, is an access to a profile word given as
        dict(addr, data=None, strb=0xF, late=False): a read, or a write of data. Its setup phase
        is in the last reset cycle, or with late in the first cycle after reset."""
        if first_beat and first_job_args is None:
            raise ScenarioError("a first beat after reset needs the command it belongs to")
        if first_beat and first_stray is not None:
            raise ScenarioError("one run of beats in the first cycle after reset")
        if (first_beat or first_stray is not None) and len(self.items) != self.released:
            raise ScenarioError("the first beat after reset must be the next item to release")
        if first_access is not None and first_read is not None:
            raise ScenarioError("one APB access after reset, a read or a profile access")
        self.epoch += 1
        self._power_on()
        self.live_claims.clear()
        self.admitted_floor = len(self.jobs) - 1
        self.ceiling_from = len(self.items)
        self.sent_first = {}
        if first_access is not None:
            self._first_access(**first_access)
        step = [op.RESET, cycles, op.NO_JOB, 0xFFF, 0, op.NO_ITEM]
        self.steps.append(step)
        job = None
        if first_read is not None:
            step[3] = first_read
            step[4] = self._reset_value(first_read)
        if first_stray is not None:
            run = self.item(None, gate=-1, **first_stray)
            run.ceiling = len(self.jobs) - 1
            step[5] = run.index
        if first_job_args is not None:
            args = dict(first_job_args)
            wants_passes = args.pop("passes", True)
            job = self.command(send=False, passes=False, **args)
            self.steps.pop()
            step[2] = job.index
            if first_beat:
                if not job.expects_passes:
                    raise ScenarioError("the command after reset must be valid")
                beat = self.item(None, tag=job.tag, pass_index=0, beats=1, tlast_at=0xFFFF, image=job.image)
                beat.ceiling = job.index - 1
                step[5] = beat.index
            if wants_passes:
                self.passes(job)
        if first_job_args is not None or first_stray is not None:
            self.send()
        return job

    def _first_access(self, addr, data=None, strb=0xF, late=False):
        decoded = self.decode_addr(addr)
        if decoded is None or decoded[0] not in ("staging", "bank0", "bank1"):
            raise ScenarioError("the profile access after reset must name a profile word")
        if data is None:
            value, err = self._reset_value(addr), op.ERR_NO
        else:
            value, err = 0, self._write_effect(decoded, addr, data, strb)
        kind = addr | int(data is not None) << 12 | strb << 16 | int(late) << 20
        self.steps.append([op.FIRST_ACCESS, kind, 0 if data is None else data, value, err, 0])

    def _reset_value(self, addr):
        decoded = self.decode_addr(addr)
        if decoded is None:
            raise ScenarioError("the read after reset must name a register")
        name, _, word = decoded
        if name == "id":
            return k.ID_VALUE
        if name == "restart_limit":
            return k.RESTART_LIMIT_RESET
        if name == "contexts":
            return k.CONTEXTS_RESET
        if name in ("staging", "bank0", "bank1"):
            return k.RESET_PROFILE[word]
        if name == "track_bound":
            return k.BOUND_RESET
        return 0

    # Results
    def finish(self, cover=0):
        """Close the script; cover is the mask of timed collisions the run must reach."""
        self.steps.append([op.END, cover, 0, 0, 0, 0])
        for epoch in range(self.epoch + 1):
            self._frame_epoch(epoch, epoch == self.epoch)
        for job in self.jobs:
            self._check_late_flip(job)
            self._track_results(job, self._results)
            self._check_paths(job)
        for check in self.read_checks:
            self._resolve_read(check)
        self._track_finish()

    def _frame_epoch(self, epoch, last):
        jobs = [job for job in self.jobs if job.epoch == epoch and job.expects_passes]
        items = [entry for entry in self.items if entry.epoch == epoch]
        expected = []
        for job in jobs:
            profile = self.gens[next(iter(job.candidates))]
            count = 1 if job.op == k.OP_ENCODE else job.reads
            beats = (profile.pass_bits(job.op) + 31) // 32
            if job.image is not None and job.image.codeword.size != profile.pass_bits(job.op):
                raise ScenarioError(f"job {job.index}: image length does not match its profile")
            job.pass_beats = [beats] * count
            expected.append(ExpectedJob(job.index, job.tag, job.pass_beats, self._image_index(job), self._fills(job)))
        for job in jobs:
            if job.tag_uncertain:
                own = [(item.tag, item.pass_index, item.beats, item.tlast_at, item.first) for item in job.items]
                wanted = [(job.tag, index, beats, beats - 1, True) for index, beats in enumerate(job.pass_beats)]
                if own != wanted:
                    raise ScenarioError(f"job {job.index} may be INVALID, so its passes must be well formed")
        try:
            outcome = simulate(expected, items)
        except ScenarioError:
            if last:
                raise
            outcome = None
        for job, released in self.completion_waits:
            if job.epoch == epoch and outcome is not None and job.index in outcome.close:
                if outcome.close[job.index][0] >= released:
                    raise ScenarioError(f"the wait for job {job.index} needs passes sent only after it")
        for job in jobs:
            if outcome is not None and job.index not in outcome.close and last:
                raise ScenarioError(f"job {job.index} never sees its last pass close")
            if outcome is None or job.index not in outcome.close:
                job.framing_error = None
                job.close = None
            else:
                job.framing_error = outcome.framing_error[job.index]
                job.close = outcome.close[job.index]
                job.close_early = job.index in outcome.early

    def _check_late_flip(self, job):
        if job.stage_flip_drained is not None and (job.close is None or job.close[0] >= job.stage_flip_drained):
            raise ScenarioError(f"job {job.index}: a flip after the last stage start needs its last pass "
                                "taken before it")
        if job.late_flip_at is None or job.close is None:
            return
        if self.items[job.drained_item].stray_from == 0:
            raise ScenarioError(f"job {job.index}: the beats drained before the flip were stray")
        if job.close[0] < job.late_flip_at:
            raise ScenarioError(f"job {job.index}: the flip may land after its last pass closed")

    def _check_paths(self, job):
        if job.paths_seen is None or job.abort_state != ABORT_NONE or job.tag_uncertain:
            return
        every = [result for results in self.offset_results(job).values() for result in results.values()]
        for result in every:
            path = result.path
            final = {k.PATH_HARD, k.PATH_SOFT_AFTER_HARD} if path == k.PATH_EITHER else {path}
            if not final <= job.paths_seen:
                raise AssertionError(f"job {job.index}: completion path {path} was not foreseen at a wait")

    def _results(self, job):
        if job.invalid != INVALID_NONE:
            job.results = {NO_GEN: no_data(k.INVALID)}
            return
        if job.framing_error is None:
            # Cut off by a reset: the job will never complete
            job.results = {}
            return
        for gen in job.candidates:
            job.results[gen] = job_result(
                job, self.gens[gen], job.framing_error, job.image, late_flip=job.late_flip_at is not None
            )
        self._state_outcomes(job)

    def _job_certain(self, job):
        if job.abort_state != ABORT_NONE and (job.state_reads or job.state_flips):
            return False
        if job.abort_state != ABORT_NONE or job.tag_uncertain:
            return job.abort_state == ABORT_KNOWN and not job.tag_uncertain
        if job.invalid != INVALID_NONE:
            return True
        if not job.results:
            return False
        if any(len(outcomes) > 1 for sets in self.offset_outcomes(job).values() for outcomes in sets.values()):
            return False
        keys = {(r.status, r.stage, r.iterations, r.corrected, r.up, r.restarts, r.state_errors)
                for results in self.offset_results(job).values() for r in results.values()}
        return len(keys) == 1

    def _job_final(self, job):
        if job.abort_state == ABORT_KNOWN:
            return no_data(k.ABORTED)
        return next(iter(job.results.values()))

    def _resolve_read(self, check):
        """Give a tracked register read a fixed expectation where the scenario pins it down."""
        if self._track_resolve(check):
            return
        if not check.quiescent:
            return
        history = self.events[: check.event_position]
        start = max(i for i, event in enumerate(history) if event[0] == "reset")
        window = history[start + 1:]
        kind = check.kind
        if kind in (op.TRACK_STATE_ERRORS, op.TRACK_STATE_LAST):
            value = self._state_view(check)
            if value is not None:
                self._fixed(check.step, value)
            return
        if kind in (op.TRACK_STATUS, op.TRACK_LIVE):
            self._fixed(check.step, 0)
            return
        if kind == op.TRACK_HISTOGRAM:
            total = 0
            for event in window:
                if event[0] == "clear" and event[1] == "histogram" and event[2] == (check.slot, check.index):
                    if not event[3]:
                        return
                    total = 0
                elif event[0] == "done":
                    job = self.jobs[event[1]]
                    if job.slot != check.slot:
                        continue
                    if not self._job_certain(job):
                        return
                    result = self._job_final(job)
                    if result.soft and result.has_data and result.iterations == check.index:
                        total += 1
            self._fixed(check.step, min(total, k.COUNTER_MAX))
            return
        if kind == op.TRACK_DROP_COUNT:
            # A clear timed against traffic leaves the count to the testbench until a clear
            # at a quiet point
            count = 0
            known = True
            for event in window:
                if event[0] == "clear" and event[1] == "drop_count":
                    known = event[3]
                    count = 0
                elif event[0] == "items":
                    for entry in self.items[event[1]: event[2] + 1]:
                        count += entry.beats - entry.stray_from
            if known:
                self._fixed(check.step, min(count, k.DROP_COUNT_MAX))
            return
        if kind in (op.TRACK_CORRECTED, op.TRACK_UNCORRECTABLE, op.TRACK_UP):
            name = {op.TRACK_CORRECTED: "corrected", op.TRACK_UNCORRECTABLE: "uncorrectable", op.TRACK_UP: "up"}[kind]
            total = 0
            for event in window:
                if event[0] == "clear" and event[1] == name and event[2] == check.slot:
                    if not event[3]:
                        return
                    total = 0
                elif event[0] == "done":
                    job = self.jobs[event[1]]
                    if job.slot != check.slot:
                        continue
                    if not self._job_certain(job):
                        return
                    result = self._job_final(job)
                    if kind == op.TRACK_CORRECTED and result.status == k.OK:
                        total += result.corrected
                    if kind == op.TRACK_UP and result.status == k.OK:
                        total += result.up
                    if kind == op.TRACK_UNCORRECTABLE and result.status == k.UNCORRECTABLE:
                        total += 1
            self._fixed(check.step, min(total, k.COUNTER_MAX))
            return
        if kind == op.TRACK_IRQ_STATUS:
            value = 0
            unknown = 0
            for event in window:
                if event[0] == "clear" and event[1] == "irq_status":
                    value &= ~event[2]
                    if event[3]:
                        unknown &= ~event[2]
                    else:
                        unknown |= event[2]
                elif event[0] == "flip":
                    value |= k.IRQ_COMMIT
                elif event[0] == "items":
                    for entry in self.items[event[1]: event[2] + 1]:
                        if entry.stray_from < entry.beats:
                            value |= k.IRQ_DROP
                elif event[0] == "done":
                    job = self.jobs[event[1]]
                    if not self._job_certain(job):
                        return
                    status = self._job_final(job).status
                    value |= k.IRQ_DONE
                    if status == k.UNCORRECTABLE:
                        value |= k.IRQ_UNCORRECTABLE
                    if status in (k.PROFILE_ERROR, k.FRAMING_ERROR, k.INVALID, k.STATE_ERROR):
                        value |= k.IRQ_ERROR
                    if self._job_final(job).state_errors:
                        value |= k.IRQ_STATE
                    if self.feeds(job):
                        unknown |= k.IRQ_TRACK
            if unknown != k.IRQ_MASK:
                self._fixed(check.step, value, ~unknown & 0xFFFF_FFFF)

    # State parity
    STATE_SETTLE = 256

    def _pinned_live(self, job):
        return self.pinned and (job.index >= self.pinned_from or job.index in self.pinned_live)

    def pin_completions(self, hold):
        """Hold cpl_ready low like hold_completions. While held, every job known to be live at
        this point, and every job admitted later, stays live."""
        if hold:
            self.pinned_live = {job.index for job in self._epoch_jobs() if self._known_live(job)}
            self.pinned_from = len(self.jobs)
        self.pinned = bool(hold)
        self.hold_completions(hold)

    def restart_limit_of(self, job):
        value = k.RESTART_LIMIT_RESET
        for first, written in self.restart_history:
            if first <= job.index:
                value = written
        return value

    def restart_limit(self, value, strb=0xF, expect=None):
        return self.write(k.REG_RESTART_LIMIT, value, strb, expect=expect)

    def _state_write(self, name, slot, data, strb):
        if name == "state_errors":
            self._clear_event("state_errors", slot)
            return op.ERR_NO
        if name == "state_inject":
            return op.ERR_YES if parity.inject_refused(data, strb) else op.ERR_NO
        err, value = parity.restart_write(self.restart_value, data, strb)
        if value != self.restart_value:
            for job in self._epoch_jobs():
                if job.invalid != INVALID_NONE or job.done_known:
                    continue
                if not self._known_dispatched(job):
                    raise ScenarioError(f"job {job.index} may or may not latch the new RESTART_LIMIT")
            self.restart_value = value
            self.restart_history.append((len(self.jobs), value))
        return op.ERR_YES if err else op.ERR_NO

    def state_inject(self, store, context, index, mode, strb=0xF, reserved=0):
        """Write STATE_INJECT. Returns the injection, or None when the write is refused."""
        value = parity.inject_word(store, context, index, mode) | reserved
        err = self.write(k.REG_STATE_INJECT, value, strb)
        self.state_settled = False
        if err:
            return None
        return self._armed(parity.Injection(store, context, index, mode, value))

    def _armed(self, injection):
        """A next-write injection replaces the one waiting for its store and context."""
        if injection.mode == parity.NEXT_WRITE:
            self.injection_serial += 1
            injection.serial = self.injection_serial
            self.waiting_injections[parity.waiting_key(injection.store, injection.context)] = injection.serial
        return injection

    def state_inject_at(self, job, event, offset, store, context, index, mode=parity.AT_ONCE):
        """Have the testbench start a STATE_INJECT write offset cycles after an event of job
        (AFTER_CLOSE, AFTER_OUTPUT or AFTER_COMPLETION), so that it acts one cycle later; the outcome
        is left open with state_maybe, or named with state_hit where the test knows which write of
        the job takes a next-write injection."""
        value = parity.inject_word(store, context, index, mode)
        if parity.inject_refused(value, 0xF):
            raise ScenarioError("a timed injection must be accepted")
        if not 1 <= offset <= 0xFFFF:
            raise ScenarioError("the offset of a timed injection is 1 to 65535 cycles")
        self.steps.append([op.STATE_INJECT_AT, value, job.index, event, offset, 0])
        self.state_settled = False
        self.quiescent = False
        return self._armed(parity.Injection(store, context, index, mode, value))

    def state_hit(self, job, injection, context=None):
        """The job's next attempt takes a next-write injection armed while its context was idle, or
        timed so that a later write of that attempt takes it, where the store's next read is of the
        same phase kind. context is the context that the attempt's first line phase binds. An error
        in the channel ring is reported with it, and for the other stores it must be the
        injection's.

        The job spends the injection, so no later job can take it. A ring position past the job's
        code is not written by it and keeps waiting, so the model refuses that hit. A bundle past the
        job's q is spent without a flip, and the job then runs clean."""
        if injection is None or injection.mode != parity.NEXT_WRITE:
            raise ScenarioError("state_hit takes an accepted next-write injection")
        if job.state_flips:
            raise ScenarioError("a job takes either known hits or open flips")
        for gen in job.candidates:
            if not parity.ring_has(injection.store, injection.index, self.gens[gen].code):
                raise ScenarioError(f"job {job.index} does not write position {injection.index} of the "
                                    f"{parity.STORE_NAMES[injection.store]}, so the injection waits")
        if context is not None and injection.store != parity.CHAN and context != injection.context:
            raise ScenarioError(f"job {job.index} binds context {context}, but the injection is "
                                f"into context {injection.context}")

        # Injections that the testbench forces in place of a register write carry no serial
        if injection.serial is not None:
            key = parity.waiting_key(injection.store, injection.context)
            if self.waiting_injections.get(key) != injection.serial:
                raise ScenarioError(f"job {job.index} cannot take an injection that an earlier job took, a later "
                                    f"write replaced or a reset discarded")
            del self.waiting_injections[key]
        if context is not None:
            injection = dataclasses.replace(injection, context=context)
        job.state_reads.append(injection)
        self.state_settled = False

    def state_maybe(self, jobs, injection, contexts=None):
        """The flip may be found by any of these jobs, by any read the spec allows, or by none.
        A flip into the channel ring is reported with the context the finding job binds, any of
        contexts (every context unless given)."""
        if injection is None:
            raise ScenarioError("state_maybe takes an accepted injection")
        if injection.store == parity.CHAN:
            contexts = tuple(range(k.CONTEXT_COUNT)) if contexts is None else tuple(contexts)
            injection = dataclasses.replace(injection, context=contexts)
        for job in jobs:
            if job.state_reads:
                raise ScenarioError("a job takes either known hits or open flips")
            job.state_flips.append(injection)
        self.state_settled = False

    def contexts(self, value, strb=0xF, expect=None):
        """Write CONTEXTS."""
        return self.write(k.REG_CONTEXTS, value, strb, expect=expect)

    def contexts_at(self, job, event, offset, value):
        """Have the testbench start a CONTEXTS write offset cycles after an event of job (AFTER_CLOSE,
        AFTER_OUTPUT or AFTER_COMPLETION). No job may depend on whether a binding comes before
        or after it."""
        err, written = parity.contexts_write(self.contexts_value, value, 0xF)
        if err:
            raise ScenarioError("a timed CONTEXTS write must be accepted")
        if not 1 <= offset <= 0xFFFF:
            raise ScenarioError("the offset of a timed write is 1 to 65535 cycles")
        self.contexts_value = written
        self.steps.append([op.WRITE_AT, k.REG_CONTEXTS, value, job.index, event, offset])
        self.quiescent = False

    def restart_flip(self, job, store, word):
        """Flip a word of the bank that job is bound to while it waits to restart, so that the
        restart's stage start fails its parity check. No other live job may use that bank."""
        slot = job.slot
        if set(job.candidates.values()) != {store} or len(job.candidates) != 1:
            raise ScenarioError(f"job {job.index} is not known to be bound to bank {store}")
        for other in self._maybe_bound(slot, store):
            if other is not job:
                raise ScenarioError(f"job {other.index} also uses bank {store} of slot {slot}")
        old = self.bank_gen[slot][store]
        gen = len(self.gens)
        self.gens.append(self.gens[old].flipped(word))
        self.bank_gen[slot][store] = gen
        job.restart_flip = True
        self.steps.append([op.INJECT, k.inject_value(slot, store, word), gen, 0, op.ERR_NO, 0xF])

    def poll(self, addr, value, mask=0xFFFF_FFFF, timeout=20000):
        """Read addr until (data & mask) == value; fail after timeout cycles."""
        if self.decode_addr(addr) is None:
            raise ScenarioError("poll an existing register")
        self.steps.append([op.POLL, addr, value, mask, timeout, self.wait_states(addr)])

    def settle_state(self):
        """Wait out a speculative line phase whose error may be counted after its completion."""
        if not self.state_settled:
            self.delay(self.STATE_SETTLE)
            self.state_settled = True

    def read_state(self, slot):
        self.settle_state()
        self.read(k.state_errors_addr(slot))
        self.read(k.REG_STATE_ERROR_LAST)
        self.read(k.REG_IRQ_STATUS)

    def _state_read(self, step, name, slot):
        track = op.TRACK_STATE_ERRORS if name == "state_errors" else op.TRACK_STATE_LAST
        step[4] = track << 4 | slot << 8
        if self.quiescent:
            self.read_checks.append(ReadCheck(step, track, slot, 0, len(self.events), True))

    def _state_outcomes(self, job):
        if not (job.state_reads or job.state_flips) or job.invalid != INVALID_NONE:
            return
        limit = self.restart_limit_of(job)
        for gen, result in list(job.results.items()):
            # Without a soft stage no attempt can find anything
            if not result.soft:
                continue
            kmax = self.gens[gen].kmax
            code = self.gens[gen].code
            ok = result.status == k.OK
            if job.state_reads:
                reads = []
                for injection in job.state_reads:
                    read = parity.next_write_read(injection.store, result.iterations, ok, kmax)
                    if not parity.flips_on_write(injection.store, injection.index, code):
                        read = None
                    reads.append(None if read is None else (injection.store, injection.context, read))
                outcomes = [parity.run_attempts(result, job.tag, limit, reads, job.restart_flip)]
            else:
                # A next-write injection that this job's code cannot flip is no flip for it
                flips = [(injection.store, injection.context) for injection in job.state_flips
                         if injection.mode != parity.NEXT_WRITE
                         or parity.flips_on_write(injection.store, injection.index, code)]
                outcomes = parity.maybe_outcomes(result, job.tag, limit, flips, kmax)
            job.outcomes[gen] = outcomes
            job.results[gen] = outcomes[0]

    def _state_view(self, check):
        """Fixed value of STATE_ERRORS or STATE_ERROR_LAST where every counted error is certain."""
        history = self.events[: check.event_position]
        start = max(i for i, event in enumerate(history) if event[0] == "reset")
        total = 0
        last = 0
        for event in history[start + 1:]:
            if event[0] == "clear" and event[1] == "state_errors" and event[2] == check.slot:
                if not event[3]:
                    return None
                total = 0
            elif event[0] == "done":
                job = self.jobs[event[1]]
                if job.state_reads or job.state_flips:
                    if not self._job_certain(job):
                        return None
                    result = self._job_final(job)
                    if result.state_errors:
                        last = result.state_last | parity.LAST_VALID
                        if job.slot == check.slot:
                            total += result.state_errors
        if check.kind == op.TRACK_STATE_ERRORS:
            return min(total, k.COUNTER_MAX)
        return last
