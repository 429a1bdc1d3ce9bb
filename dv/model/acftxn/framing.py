"""Ingress framing: which beats are data, which are stray, and which jobs see a framing error."""

from dataclasses import dataclass, field


class ScenarioError(Exception):
    """The scenario has an outcome that depends on timing the model cannot see."""


@dataclass
class ExpectedJob:
    job: int
    tag: int
    pass_beats: list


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


@dataclass
class FramingResult:
    framing_error: dict = field(default_factory=dict)
    close: dict = field(default_factory=dict)


def simulate(expected_jobs, items, barriers=()):
    """Apply the ingress rules to every beat, in stream order.

    expected_jobs lists the jobs that expect passes, in admission order. Each item gets its
    stray_from index, and the result tells per job whether a pass failed framing and at which
    (item, beat) its last pass closed. A barrier (items, jobs) is a point where the testbench
    waits for the stream to drain: every beat of the first items must be taken while one of
    the first jobs is expected, or it would wait forever.
    """
    result = FramingResult()
    for job in expected_jobs:
        result.framing_error[job.job] = False
    position = 0
    pass_index = 0
    is_open = False
    count = 0

    def current():
        return expected_jobs[position] if position < len(expected_jobs) else None

    def close_pass(item, beat, error):
        nonlocal position, pass_index, is_open, count
        job = current()
        if error:
            result.framing_error[job.job] = True
        is_open = False
        count = 0
        pass_index += 1
        if pass_index == len(job.pass_beats):
            result.close[job.job] = (item.index, beat)
            position += 1
            pass_index = 0

    for item in items:
        disposition = []
        for beat in range(item.beats):
            first = beat == 0 and item.first
            tlast = beat == item.tlast_at
            if current() is None:
                raise ScenarioError(
                    f"beat {beat} of item {item.index} comes after every expected pass and would wait forever"
                )
            for item_limit, job_limit in barriers:
                if item.index < item_limit and current().job >= job_limit:
                    raise ScenarioError(
                        f"beat {beat} of item {item.index} needs job {current().job}, which comes only "
                        "after the testbench waits for the stream to drain"
                    )
            if first:
                if is_open:
                    close_pass(item, beat, True)
                job = current()
                if job is None:
                    raise ScenarioError(f"first beat of item {item.index} has no job to go to")
                following = expected_jobs[position + 1] if position + 1 < len(expected_jobs) else None
                if item.tag == job.tag and item.pass_index == pass_index:
                    is_open = True
                elif item.tag == job.tag and pass_index < item.pass_index < len(job.pass_beats):
                    result.framing_error[job.job] = True
                    pass_index = item.pass_index
                    is_open = True
                elif following is not None and item.tag == following.tag and item.pass_index == 0:
                    result.framing_error[job.job] = True
                    result.close[job.job] = (item.index, beat)
                    position += 1
                    pass_index = 0
                    is_open = True
                if not is_open:
                    disposition.append(False)
                    continue
                count = 0
            elif not is_open:
                disposition.append(False)
                continue
            count += 1
            disposition.append(True)
            length = current().pass_beats[pass_index]
            if count == length:
                close_pass(item, beat, not tlast)
            elif tlast:
                close_pass(item, beat, True)
        stray_from = len(disposition)
        for beat, is_data in enumerate(disposition):
            if not is_data:
                stray_from = beat
                break
        if any(disposition[stray_from:]):
            raise ScenarioError(f"item {item.index} has data beats after a stray beat")
        item.stray_from = stray_from
    return result
