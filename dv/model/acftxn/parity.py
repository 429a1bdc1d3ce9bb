"""State parity of the iterative path: injection words, contexts and the outcome of each attempt."""

import dataclasses
import itertools
from dataclasses import dataclass

from acfmodel import codes

from . import constants as k
from .framing import ScenarioError

# Stores, in the order that errors found together are reported
CHAN = 0
LLR = 1
MSG = 2
BUNDLE = 3
STORES = (CHAN, LLR, MSG, BUNDLE)
STORE_NAMES = {CHAN: "channel ring", LLR: "working LLR ring", MSG: "line message ring", BUNDLE: "bundle totals"}

AT_ONCE = 0
NEXT_WRITE = 1

# Phase kind in STATE_ERROR_LAST
LINE = 0
BIT = 1

# Events of a job that a timed injection counts from
AFTER_CLOSE = 0
AFTER_OUTPUT = 1
AFTER_COMPLETION = 2

RING_SLOTS = 1023
BUNDLE_SLOTS = 33
INJECT_FIELDS = 0x3FF | 3 << 12 | 3 << 16 | 1 << 20
CONTEXT_REFUSED = 3
RESTART_FIELDS = 0x3
CONTEXTS_FIELDS = 0x3
LAST_VALID = 1 << 31

# Cover bits of the timed collisions, beside those of the scenario's own
COVER_STATE_RESTART = 1 << 8
COVER_STATE_HEALED = 1 << 9


def inject_word(store, context, index, mode):
    return (index & 0x3FF) | (store & 3) << 12 | (context & 3) << 16 | (mode & 1) << 20


def inject_refused(value, strb):
    """PSLVERR of a STATE_INJECT write."""
    if strb != 0xF or value & ~INJECT_FIELDS & 0xFFFF_FFFF:
        return True
    if value >> 16 & 3 == CONTEXT_REFUSED:
        return True
    store = value >> 12 & 3
    index = value & 0x3FF
    return index >= (BUNDLE_SLOTS if store == BUNDLE else RING_SLOTS)


def _byte0_write(old, data, strb, fields):
    """(reserved bit seen, new field value) of a write to a register that holds its fields in
    byte 0. Bits of bytes without strobe are ignored."""
    if not strb & 1:
        return False, old
    seen = 0
    for byte in range(4):
        if strb >> byte & 1:
            seen |= 0xFF << (8 * byte)
    return bool(data & ~fields & seen & 0xFFFF_FFFF), data & fields


def restart_write(old, data, strb):
    """(PSLVERR, new value) of a RESTART_LIMIT write."""
    if not strb & 1:
        return False, old
    reserved, value = _byte0_write(old, data, strb, RESTART_FIELDS)
    if reserved:
        return True, old
    return False, value


def contexts_write(old, data, strb):
    """(PSLVERR, new value) of a CONTEXTS write."""
    if not strb & 1:
        return False, old
    reserved, value = _byte0_write(old, data, strb, CONTEXTS_FIELDS)
    if reserved or value < k.CONTEXTS_MIN:
        return True, old
    return False, value


def last_word(tag, store, context, phase):
    """STATE_ERROR_LAST of one counted error, without the recorded flag."""
    return (tag & 0xFF) | (store & 3) << 12 | (context & 3) << 16 | (phase & 1) << 20


@dataclass
class Injection:
    store: int
    context: int
    index: int
    mode: int
    value: int
    serial: int = None


def waiting_key(store, context):
    """The store and context that one next-write injection waits for. There is one channel ring,
    whatever the context field says."""
    return (CHAN, None) if store == CHAN else (store, context)


def ring_has(store, index, code):
    """Whether a job of code writes the ring position or line that a next-write injection names.
    A bundle injection is taken by every job of its context."""
    return store == BUNDLE or index < codes.CODES[code].n


def flips_on_write(store, index, code):
    """Whether the write that takes a next-write injection stores an inverted parity bit. A
    bundle past the q of the taking job's code is spent without a flip."""
    c = codes.CODES[code]
    if store == BUNDLE:
        return index <= c.q
    return index < c.n


@dataclass(frozen=True)
class Read:
    """Where a corrupted word is read: the phase kind, and whether only a speculative line phase
    after the final bit phase reads it."""

    phase: int
    speculative: bool = False


class SoftContexts:
    """Where soft jobs decode, given the order of the events that decide it.

    The loader puts one job at a time into the channel ring. A loaded job binds a context at its
    first line phase, the lowest-numbered free one, and only while fewer than limit contexts are
    bound. The channel ring is free again once that first line phase is done, or when the job
    leaves it without binding. A job that leaves a context releases it.
    """

    def __init__(self, limit=k.CONTEXTS_RESET):
        self.bound = [None] * k.CONTEXT_COUNT
        self.ring = None
        self.waiting = None
        self.limit = limit

    def load(self, job):
        """Load job into the channel ring. Returns the context it binds at once, or None while it
        waits for one."""
        if self.ring is not None:
            raise ScenarioError(f"job {job} is loaded while job {self.ring} holds the channel ring")
        if job in self.bound:
            raise ScenarioError(f"job {job} is loaded while it is bound")
        self.ring = job
        self.waiting = job
        return self._bind()

    def _bind(self):
        if self.waiting is None or self.bound_count() >= self.limit:
            return None
        context = self.bound.index(None)
        self.bound[context] = self.waiting
        self.waiting = None
        return context

    def bound_count(self):
        return sum(job is not None for job in self.bound)

    def first_line_phase_done(self, job):
        if self.ring != job or self.waiting == job:
            raise ScenarioError(f"job {job} has no first line phase running")
        self.ring = None

    def end(self, job):
        """The job leaves: a waiting job frees the channel ring, a bound one its context. Returns
        the context that a waiting job binds then, or None."""
        if self.waiting == job:
            self.waiting = None
            self.ring = None
            return None
        context = self.context_of(job)
        self.bound[context] = None
        if self.ring == job:
            self.ring = None
        return self._bind()

    def set_limit(self, limit):
        """A CONTEXTS write. Returns the context that a waiting job binds then, or None."""
        self.limit = limit
        return self._bind()

    def context_of(self, job):
        if job in self.bound:
            return self.bound.index(job)
        raise ScenarioError(f"job {job} holds no context")


def next_write_read(store, iterations, ok, kmax):
    """The read of a word that a next-write injection corrupted when the attempt that takes it
    starts with the context idle, or None when that attempt writes it again before any read.

    The loader writes the channel ring and the first line phase reads it. The first line phase
    writes the messages, which its bit phase reads, and starts every bundle total with its first
    group, which the second group reads. The first bit phase writes every working LLR, and the
    line phase after it reads them, speculatively when that bit phase has a zero syndrome.
    """
    if iterations == 0:
        raise ScenarioError("the spec does not say whether a line phase follows a load that is a codeword")
    if store == CHAN:
        return Read(LINE)
    if store == MSG:
        return Read(BIT)
    if store == BUNDLE:
        return Read(LINE)
    if store == LLR:
        if kmax < 2:
            return None
        return Read(LINE, speculative=ok and iterations == 1)
    raise ValueError(store)


def possible_reads(store, iterations, ok, kmax):
    """Every read that can find a word flipped at an unknown time of an attempt. A speculative
    read is one that only the line phase after the final bit phase can make."""
    # A line phase after a load that is a codeword is not ruled out, so it may read the
    # channel ring and the bundle totals
    speculative_tail = ok and iterations < kmax
    reads = set()
    if store == CHAN:
        reads.add(Read(LINE, speculative=iterations == 0))
    elif store == MSG:
        if iterations:
            reads.add(Read(BIT))
    elif store == BUNDLE:
        if iterations:
            reads.update((Read(LINE), Read(BIT)))
        if speculative_tail:
            reads.add(Read(LINE, speculative=True))
    elif store == LLR:
        if iterations >= 2 or (not ok and kmax >= 2):
            reads.add(Read(LINE))
        if speculative_tail and iterations >= 1:
            reads.add(Read(LINE, speculative=True))
    return reads


def run_attempts(result, tag, limit, reads, restart_fails=False):
    """Final completion of a job whose error-free soft stage gives result, when attempt a finds
    the error reads[a] = (store, context, Read) or none (None, or past the end of the list).
    With restart_fails the bound bank fails its parity check at the first restart."""
    restarts = 0
    count = 0
    last = 0
    for attempt in itertools.count():
        found = reads[attempt] if attempt < len(reads) else None
        if found is None:
            break
        store, context, read = found
        count += 1
        last = last_word(tag, store, context, read.phase)
        if read.speculative:
            if result.status != k.OK:
                raise ScenarioError("a speculative line phase follows only a zero syndrome")
            break
        if restarts >= limit:
            return dataclasses.replace(
                _no_data(result, k.STATE_ERROR), restarts=restarts, state_errors=count, state_last=last
            )
        restarts += 1
        if restart_fails:
            return dataclasses.replace(
                _no_data(result, k.PROFILE_ERROR), restarts=restarts, state_errors=count, state_last=last
            )
    return dataclasses.replace(result, restarts=restarts, state_errors=count, state_last=last)


def _no_data(result, status):
    return dataclasses.replace(result, status=status, stage=k.STAGE_NONE, retry=0, iterations=0, corrected=0,
                               words=[], up=0)


def maybe_outcomes(result, tag, limit, flips, kmax):
    """Every completion allowed when each flip in flips (store, context) may or may not be found,
    by any read the spec allows, and the whole job is decoded again after each corrupt attempt.
    The context may be a tuple of the contexts that the error can be reported with."""
    iterations = result.iterations
    ok = result.status == k.OK
    options = []
    for store, context in flips:
        contexts = context if isinstance(context, tuple) else (context,)
        options.append([(store, each, read) for each in contexts
                        for read in possible_reads(store, iterations, ok, kmax)])
    outcomes = {}
    for order in itertools.permutations(range(len(flips))):
        for choice in itertools.product(*[[None] + options[i] for i in order]):
            found = [entry for entry in choice if entry is not None]
            # A speculative read can only be the last one an attempt sequence makes
            if any(entry[2].speculative for entry in found[:-1]):
                continue
            final = run_attempts(result, tag, limit, found)
            if final.state_errors == 0:
                final = dataclasses.replace(final, cover=COVER_STATE_HEALED)
            elif final.restarts:
                final = dataclasses.replace(final, cover=COVER_STATE_RESTART)
            key = (final.status, final.restarts, final.state_errors, final.state_last)
            outcomes.setdefault(key, final)
    return sorted(outcomes.values(), key=lambda r: (r.state_errors, r.restarts, r.status, r.state_last))
