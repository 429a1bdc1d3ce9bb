"""Ingress framing: which beats are data, which are stray, and which jobs see a framing error."""

from dataclasses import dataclass, field


class ScenarioError(Exception):
    """The scenario has an outcome that depends on timing the model cannot see."""


@dataclass
class ExpectedJob:
    job: int
    tag: int
    pass_beats: list
    # Image whose reads the job's passes must carry, or None to leave them unchecked
    image: int = None
    # Passes that may feed the hard decoder or the encoder, which are filled with zeros when
    # they close short
    fills: frozenset = frozenset()


@dataclass
class Item:
    """A run of input beats that starts at one first beat (or at none, when first is False)."""

    index: int
    job: int
    image: int
    read: int
    tag: int
    pass_index: int
    beats: int
    tlast_at: int
    first: bool = True
    gate: int = -1
    skip_owner: int = -1
    stray_from: int = 0
    sent: bool = False
    epoch: int = 0
    offset: int = 0
    # Highest job index whose command is certainly admitted, and highest that may be, when the
    # first beat is presented. None leaves the ceiling open.
    floor: int = -1
    ceiling: int = None
    # Stray beats, from the first one on, that may be held while a pass is closed ahead of them
    # or filled with zeros
    stray_wait: int = 0


@dataclass
class FramingResult:
    framing_error: dict = field(default_factory=dict)
    close: dict = field(default_factory=dict)
    # Jobs closed by a first beat of another pass before that beat is judged, so while it is held
    early: set = field(default_factory=set)


def simulate(expected_jobs, items):
    """Apply the ingress rules to every beat, in stream order.

    expected_jobs lists the valid jobs in admission order. Each item gets its stray_from index
    and its stray_wait count, and the result tells per job whether a pass failed framing and at
    which (item, beat) its last pass closed. A first beat is matched against the jobs that still
    expect passes, which are those admitted when it is presented: every job up to the item's
    floor is, none past its ceiling is, and a beat whose fate depends on a job in between
    raises ScenarioError.
    """
    result = FramingResult()
    for job in expected_jobs:
        result.framing_error[job.job] = False
    position = 0
    pass_index = 0
    is_open = False
    count = 0
    floor = -1
    # A pass closed short by TLAST may still be filled with zeros after its last beat, and the
    # ingress then holds every beat until the fill ends
    filling = False

    def current():
        return expected_jobs[position] if position < len(expected_jobs) else None

    def close_pass(item, beat, error, early=False):
        nonlocal position, pass_index, is_open, count
        job = current()
        if error:
            result.framing_error[job.job] = True
        is_open = False
        count = 0
        pass_index += 1
        if pass_index == len(job.pass_beats):
            result.close[job.job] = (item.index, beat)
            if early:
                result.early.add(job.job)
            position += 1
            pass_index = 0

    def named(item, ceiling):
        """Place (job position, pass) that a first beat names, or None when it is stray."""
        for place in range(position, len(expected_jobs)):
            job = expected_jobs[place]
            if job.tag != item.tag or job.job > ceiling:
                continue
            lowest = pass_index if place == position else 0
            if not lowest <= item.pass_index < len(job.pass_beats):
                continue
            if job.job > floor:
                raise ScenarioError(
                    f"first beat of item {item.index} names job {job.job}, whose command may or may not have "
                    "been admitted when the beat is presented"
                )
            return place, item.pass_index
        return None

    for item in items:
        disposition = []
        # Whether the first stray beat of the item, or every one, may wait
        waits = None
        floor = max(floor, item.floor)
        ceiling = (1 << 62) if item.ceiling is None else item.ceiling
        if ceiling < floor:
            raise ScenarioError(f"item {item.index} is presented both after and before a command")
        for beat in range(item.beats):
            first = beat == 0 and item.first
            tlast = beat == item.tlast_at
            if first:
                cut = is_open
                if is_open:
                    close_pass(item, beat, True, early=True)
                target = named(item, ceiling)
                if target is None:
                    if waits is None:
                        waits = "all" if filling else "first" if cut else "none"
                    disposition.append(False)
                    continue
                place, named_pass = target
                while position < place:
                    result.framing_error[current().job] = True
                    pass_index = len(current().pass_beats) - 1
                    close_pass(item, beat, True, early=True)
                if named_pass != pass_index:
                    result.framing_error[current().job] = True
                    pass_index = named_pass
                is_open = True
                count = 0
            elif not is_open:
                if waits is None:
                    waits = "all" if filling else "none"
                disposition.append(False)
                continue
            job = current()
            if job.image is not None and (item.image != job.image or item.read != pass_index):
                raise ScenarioError(
                    f"beat {beat} of item {item.index} is taken as pass {pass_index} of job {job.job}, but it "
                    f"carries read {item.read} of image {item.image}"
                )
            count += 1
            disposition.append(True)
            filling = False
            length = job.pass_beats[pass_index]
            if count == length:
                close_pass(item, beat, not tlast)
            elif tlast:
                filling = pass_index in job.fills
                close_pass(item, beat, True)
        stray_from = len(disposition)
        for beat, is_data in enumerate(disposition):
            if not is_data:
                stray_from = beat
                break
        if any(disposition[stray_from:]):
            raise ScenarioError(f"item {item.index} has data beats after a stray beat")
        item.stray_from = stray_from
        item.stray_wait = {"all": item.beats - stray_from, "first": 1}.get(waits, 0)
    return result
