"""Write a finished scenario as the plain-text files that the testbench reads."""

import os

from acfmodel import bits

from . import constants as k
from . import script as op
from .scenario import ABORT_KNOWN, NO_GEN

LIMITS = {"jobs": 4096, "alts": 8192, "data": 1 << 17, "items": 16384, "image_words": 1 << 18, "steps": 16384,
          "track": 16384}

# A case too long for the testbench's tables is written in parts, each split after a WAIT_IDLE
# step. The testbench loads part n from the folder partn of the case (part 0 is the case folder
# itself) when the step NEXT_PART n ends the part before it, and reuses every table entry.
NEXT_PART = op.NEXT_PART
NONE = 0xFFFF

# Step arguments that name a job or an item, by position in the step line
JOB_ARGS = {
    op.CMD: (1,),
    op.WAIT_CMD: (1,),
    op.WAIT_CPL: (1,),
    op.RESET: (2,),
    op.SYNC_CMD: (1,),
    op.COMMIT_SYNC: (3,),
    op.ABORT_SYNC: (2,),
    op.CHECK_ADMITTED: (1,),
    op.LATENCY: (1,),
    op.ITERATIVE_THROUGHPUT: (1, 2),
    op.STATE_INJECT_AT: (2,),
    op.WRITE_AT: (3,),
    op.FORCE_OFFSET: (4,),
    op.TIMED_WRITE: (3,),
    op.RESTART_COST: (1, 2, 3),
}
ITEM_ARGS = {op.SEND: (1, 2), op.RESET: (5,), op.STRAY_SYNC: (3,)}
PLAIN_STEPS = {
    op.WAIT_IDLE,
    op.WRITE,
    op.READ,
    op.DELAY,
    op.KNOBS,
    op.COMMIT,
    op.INJECT,
    op.ABORT,
    op.HOLD_CPL,
    op.CLEAR_SYNC,
    op.CHECK_IRQ,
    op.MARK,
    op.CHECK_PENDING,
    op.WAIT_INPUT,
    op.POLL,
    op.CHECK_OFFSET,
    op.CHECK_STEPS,
    op.FORCE_LLR,
    op.END,
}


def _line(values):
    return " ".join(f"{int(v) & 0xFFFF_FFFF:x}" for v in values) + "\n"


def _job_rows(scenario, job):
    """The job's result rows, with each first word counted from the job's own data, and its
    records per offset as (offset, image, first row, rows), rows counted from the job's first.
    An untracked job has no records."""
    alts = []
    data = []
    records = []
    for offset, results in scenario.offset_results(job).items():
        first = len(alts)
        outcome_sets = scenario.offset_outcomes(job)[offset]
        for gen, result in results.items():
            outcomes = outcome_sets.get(gen, [result])
            data_base = len(data)
            words = next((outcome.words for outcome in outcomes if outcome.has_data), [])
            for outcome in outcomes:
                if outcome.has_data and outcome.words != words:
                    raise ValueError(f"job {job.index}: outcomes of one profile differ in their data")
                alts.append(
                    [
                        gen,
                        outcome.status,
                        outcome.stage,
                        outcome.retry,
                        outcome.iterations,
                        outcome.corrected,
                        len(outcome.words),
                        data_base,
                        outcome.path,
                        outcome.restarts,
                        outcome.state_errors,
                        outcome.state_last,
                        outcome.cover,
                        outcome.up,
                        scenario.gens[gen].limit if gen != NO_GEN else 0,
                    ]
                )
            data.extend(words)
        if offset is not None:
            records.append((offset, job.offset_images[offset].index, first, len(alts) - first))
    return alts, data, records


def _own_rows(records, rows):
    """(first row, rows) of a job in jobs.txt: those of offset 0 for a tracked job."""
    for offset, _, first, count in records:
        if offset == 0:
            return first, count
    return 0, rows


def _image_words(image):
    words = bits.pack(image.codeword)
    words[-1] |= image.junk
    for error in image.errors:
        words.extend(bits.pack(error))
    return words


def _image_size(image):
    return 4 * ((image.codeword.size + 31) // 32)


def _job_refs(step):
    refs = [step[arg] for arg in JOB_ARGS.get(step[0], ()) if step[arg] != NONE]
    if step[0] == op.LOST_WINDOW:
        # The window counts from the close of the job before its first
        refs = [step[2] - 1, step[3]]
    return refs


def _item_refs(step):
    return [step[arg] for arg in ITEM_ARGS.get(step[0], ()) if step[arg] != NONE]


def _record_images(scenario, first_job, last_job):
    return {record[1] for job in scenario.jobs[first_job:last_job] for record in _job_rows_cached(scenario, job)[2]}


def _job_rows_cached(scenario, job):
    cache = scenario.__dict__.setdefault("_case_rows", {})
    if job.index not in cache:
        cache[job.index] = _job_rows(scenario, job)
    return cache[job.index]


def _item_jobs(item):
    return [job for job in (item.job, item.gate, item.skip_owner) if job >= 0]


def _boundaries(scenario):
    """Splits after a WAIT_IDLE step that no job, item or open measurement window spans, as
    (step, job, item) of the first of the next part."""
    steps = scenario.steps
    known = PLAIN_STEPS | set(JOB_ARGS) | set(ITEM_ARGS) | {op.LOST_WINDOW, op.LOST_CHECK}
    unknown = {step[0] for step in steps} - known
    if unknown:
        names = ", ".join(f"{code:02x}" for code in sorted(unknown))
        raise ValueError(f"steps {names} have no known arguments, so the case cannot be split")
    count = len(steps)
    big = 1 << 62

    # Latest job named up to each step, earliest job and item from each step on
    last_job = []
    highest = -1
    for step in steps:
        highest = max([highest] + _job_refs(step))
        last_job.append(highest)
    next_job = [big] * (count + 1)
    next_item = [big] * (count + 1)
    for index in range(count - 1, -1, -1):
        next_job[index] = min([next_job[index + 1]] + _job_refs(steps[index]))
        next_item[index] = min([next_item[index + 1]] + _item_refs(steps[index]))

    # Jobs that items name, and the items that jobs close at, on either side of a split
    items = scenario.items
    item_job_upto = []
    highest = -1
    for item in items:
        highest = max([highest] + _item_jobs(item))
        item_job_upto.append(highest)
    item_job_from = [big] * (len(items) + 1)
    for index in range(len(items) - 1, -1, -1):
        item_job_from[index] = min([item_job_from[index + 1]] + _item_jobs(items[index]))
    jobs = scenario.jobs
    close_upto = []
    highest = -1
    for job in jobs:
        if job.close is not None:
            highest = max(highest, job.close[0])
        close_upto.append(highest)
    close_from = [big] * (len(jobs) + 1)
    for index in range(len(jobs) - 1, -1, -1):
        close = jobs[index].close[0] if jobs[index].close is not None else big
        close_from[index] = min(close_from[index + 1], close)

    splits = []
    released = 0
    window_open = False
    for index, step in enumerate(steps):
        if step[0] == op.SEND:
            released = max(released, step[2] + 1)
        elif step[0] == op.RESET and step[5] != NONE:
            released = max(released, step[5] + 1)
        elif step[0] == op.STRAY_SYNC:
            released = max(released, step[3] + 1)
        elif step[0] == op.LOST_WINDOW:
            window_open = True
        elif step[0] == op.LOST_CHECK:
            window_open = False
        if step[0] != op.WAIT_IDLE or index + 1 >= count or window_open:
            continue
        first_job = last_job[index] + 1
        first_item = released
        if next_job[index + 1] < first_job or next_item[index + 1] < first_item:
            continue
        if first_item and item_job_upto[first_item - 1] >= first_job:
            continue
        if item_job_from[first_item] < first_job:
            continue
        if first_job and close_upto[first_job - 1] >= first_item:
            continue
        if close_from[first_job] < first_item:
            continue
        splits.append((index + 1, first_job, first_item))
    return splits


def _plan(scenario, job_sizes, part_jobs):
    """First (step, job, item) of each part. A part ends at the last split that keeps it within
    part_jobs jobs, or at the first split after that when there is none, and never goes over
    the testbench limits."""
    target = dict(LIMITS)
    if part_jobs:
        target["jobs"] = min(target["jobs"], part_jobs)
    whole = (len(scenario.steps), len(scenario.jobs), len(scenario.items))

    def fits(start, end, limits):
        job_range = range(start[1], end[1])
        item_range = range(start[2], end[2])
        images = {scenario.items[item].image for item in item_range} | _record_images(scenario, start[1], end[1])
        sizes = {
            "jobs": len(job_range),
            "alts": sum(job_sizes[job][0] for job in job_range),
            "data": sum(job_sizes[job][1] for job in job_range),
            "items": len(item_range),
            "image_words": sum(_image_size(scenario.images[image]) for image in images),
            "steps": end[0] - start[0] + (end[0] < whole[0]),
            "track": sum(len(_job_rows_cached(scenario, scenario.jobs[job])[2]) for job in job_range),
        }
        return all(size <= limits[name] for name, size in sizes.items())

    starts = [(0, 0, 0)]
    if fits(starts[0], whole, target):
        return starts
    previous = None
    for candidate in _boundaries(scenario) + [whole]:
        if previous is not None and not fits(starts[-1], candidate, target):
            starts.append(previous)
        if not fits(starts[-1], candidate, LIMITS):
            raise ValueError(f"steps {starts[-1][0]} to {candidate[0]} are over the testbench limits, and no WAIT_IDLE "
                             "step between them can split the case")
        previous = candidate
    return starts


def write(scenario, folder, part_jobs=0):
    """Write the case, in parts of at most part_jobs jobs when it is given. Returns the sizes of
    the whole case and the number of parts."""
    rows = [_job_rows_cached(scenario, job) for job in scenario.jobs]
    job_sizes = [(len(alts), len(data)) for alts, data, _ in rows]
    starts = _plan(scenario, job_sizes, part_jobs)
    ends = starts[1:] + [(len(scenario.steps), len(scenario.jobs), len(scenario.items))]
    totals = dict.fromkeys(LIMITS, 0)
    for number, (start, end) in enumerate(zip(starts, ends)):
        part_folder = folder if number == 0 else os.path.join(folder, f"part{number}")
        last = number == len(starts) - 1
        sizes = _write_part(scenario, rows, part_folder, start, end, None if last else number + 1, len(starts) == 1)
        for name in totals:
            totals[name] += sizes[name]
    with open(os.path.join(folder, "summary.txt"), "w") as handle:
        handle.write(summary(scenario, [start[1] for start in starts]))
    totals["parts"] = len(starts)
    return totals


def _write_part(scenario, rows, folder, start, end, next_part, whole):
    first_step, first_job, first_item = start
    os.makedirs(folder, exist_ok=True)

    def job_index(value):
        return value if value in (-1, NONE) else value - first_job

    def item_index(value):
        return value if value == NONE else value - first_item

    # Images of the part's items and tracked jobs, or every image when the case is one part
    if whole:
        images = list(range(len(scenario.images)))
    else:
        images = sorted({scenario.items[item].image for item in range(first_item, end[2])}
                        | _record_images(scenario, first_job, end[1]))
    image_map = {image: position for position, image in enumerate(images)}

    alts = []
    data = []
    job_lines = []
    track_lines = []
    for job in scenario.jobs[first_job : end[1]]:
        base = len(alts)
        job_alts, job_data, records = rows[job.index]
        for row in job_alts:
            alts.append(row[:7] + [row[7] + len(data)] + row[8:])
        data.extend(job_data)
        own_first, own_rows = _own_rows(records, len(job_alts))
        track_first = len(track_lines) if records else NONE
        for offset, image, first, count in records:
            track_lines.append([job.index - first_job, offset & 0xFF, image_map[image], base + first, count])
        if job.close is not None:
            close_item, close_beat = item_index(job.close[0]), job.close[1]
        else:
            close_item, close_beat = NONE, NONE
        job_lines.append(
            [
                job.tag,
                job.slot,
                job.reads,
                job.op,
                job.invalid,
                int(job.tag_uncertain),
                job.abort_state,
                own_rows,
                base + own_first,
                close_item,
                close_beat,
                job.epoch,
                track_first,
                len(records),
                int(job.close_early),
            ]
        )
    image_words = []
    image_lines = []
    for image in images:
        base = len(image_words)
        words = _image_words(scenario.images[image])
        image_words.extend(words)
        image_lines.append([base, len(words) // 4])
    item_lines = []
    for entry in scenario.items[first_item : end[2]]:
        tuser = 1 << 10 | (entry.pass_index & 3) << 8 | (entry.tag & 0xFF)
        item_lines.append(
            [
                job_index(entry.job) & 0xFFFF,
                image_map[entry.image],
                entry.read,
                tuser,
                entry.beats,
                entry.tlast_at & 0xFFFF,
                int(entry.first),
                job_index(entry.gate) & 0xFFFF,
                job_index(entry.skip_owner) & 0xFFFF,
                entry.stray_from,
                entry.offset,
                int(entry.stray_wait),
            ]
        )
    steps = []
    for step in scenario.steps[first_step : end[0]]:
        step = list(step)
        for arg in JOB_ARGS.get(step[0], ()):
            step[arg] = job_index(step[arg])
        if step[0] == op.LOST_WINDOW:
            step[2], step[3] = job_index(step[2]), job_index(step[3])
        for arg in ITEM_ARGS.get(step[0], ()):
            step[arg] = item_index(step[arg])
        steps.append(step)
    if next_part is not None:
        steps.append([NEXT_PART, next_part, 0, 0, 0, 0])
    sizes = {
        "jobs": len(job_lines),
        "alts": len(alts),
        "data": len(data),
        "items": len(item_lines),
        "image_words": len(image_words),
        "steps": len(steps),
        "track": len(track_lines),
    }
    for name, size in sizes.items():
        if size > LIMITS[name]:
            raise ValueError(f"{name}: {size} is over the testbench limit {LIMITS[name]}")

    def dump(name, lines):
        with open(os.path.join(folder, name), "w") as handle:
            for line in lines:
                handle.write(_line(line))

    dump("script.txt", steps)
    dump("jobs.txt", job_lines)
    dump("alts.txt", alts)
    dump("items.txt", item_lines)
    dump("images.txt", image_lines)
    dump("track.txt", track_lines)
    dump("counts.txt", [[sizes[name] for name in LIMITS]])
    with open(os.path.join(folder, "data.hex"), "w") as handle:
        handle.writelines(f"{word & 0xFFFF_FFFF:08x}\n" for word in data or [0])
    with open(os.path.join(folder, "image.hex"), "w") as handle:
        handle.writelines(f"{word & 0xFFFF_FFFF:08x}\n" for word in image_words or [0])
    with open(os.path.join(folder, "test.txt"), "w") as handle:
        handle.write(scenario.name + "\n")
    return sizes
STAGE_NAMES = {k.STAGE_HARD: "HARD", k.STAGE_SOFT1: "SOFT1", k.STAGE_SOFT3: "SOFT3"}
PATH_NAMES = {k.PATH_HARD: "hard", k.PATH_SOFT_AFTER_HARD: "soft", k.PATH_SOFT: "soft", k.PATH_EITHER: "either"}


def _stage_text(result):
    if result.stage == k.STAGE_NONE:
        return f" ({PATH_NAMES[result.path]} path)"
    text = f" at {STAGE_NAMES[result.stage]}"
    if result.soft:
        text += f" after {result.iterations} iterations"
    return text + f" ({PATH_NAMES[result.path]} path)"


def summary(scenario, part_starts=(0,)):
    """One line a job. In a case of several parts each job also has its part and its entry
    there, the number the testbench gives it."""
    lines = [f"test {scenario.name} seed {scenario.seed}"]
    for job in scenario.jobs:
        part = sum(first <= job.index for first in part_starts) - 1
        place = f" (part {part} job {job.index - part_starts[part]})" if len(part_starts) > 1 else ""
        outcomes = "; ".join(
            (f"offset {offset:+d} " if offset is not None else "")
            + ", ".join(
                f"gen {gen if gen != NO_GEN else '-'}: {k.STATUS_NAMES[r.status]}{_stage_text(r)} corrected "
                f"{r.corrected} up {r.up}"
                + (f" restarts {r.restarts} state errors {r.state_errors}" if r.restarts or r.state_errors else "")
                for gen, result in results.items()
                for r in scenario.offset_outcomes(job)[offset].get(gen, [result])
            )
            for offset, results in scenario.offset_results(job).items()
        )
        extra = []
        if job.abort_state:
            extra.append("aborted" if job.abort_state == ABORT_KNOWN else "abort race")
        if job.tag_uncertain:
            extra.append("tag race")
        lines.append(
            f"job {job.index}{place} tag {job.tag} slot {job.slot} op {job.op} reads {job.reads}: {outcomes}"
            + (f" ({', '.join(extra)})" if extra else "")
        )
    return "\n".join(lines) + "\n"
