"""Write a finished scenario as the plain-text files that the testbench reads."""

import os

from acfmodel import bits

from . import constants as k
from .scenario import ABORT_KNOWN, NO_GEN

LIMITS = {"jobs": 4096, "alts": 8192, "data": 1 << 17, "items": 16384, "image_words": 1 << 18, "steps": 16384}


def _line(values):
    return " ".join(f"{int(v) & 0xFFFF_FFFF:x}" for v in values) + "\n"


def write(scenario, folder):
    os.makedirs(folder, exist_ok=True)
    alts = []
    data = []
    job_lines = []
    for job in scenario.jobs:
        base = len(alts)
        for gen, result in job.results.items():
            outcomes = job.outcomes.get(gen, [result])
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
                    ]
                )
            data.extend(words)
        close_item, close_beat = job.close if job.close is not None else (0xFFFF, 0xFFFF)
        job_lines.append(
            [
                job.tag,
                job.slot,
                job.reads,
                job.op,
                job.invalid,
                int(job.tag_uncertain),
                job.abort_state,
                len(alts) - base,
                base,
                close_item,
                close_beat,
                job.epoch,
            ]
        )
    image_words = []
    image_lines = []
    for image in scenario.images:
        base = len(image_words)
        words = bits.pack(image.codeword)
        words[-1] |= image.junk
        image_words.extend(words)
        for error in image.errors:
            image_words.extend(bits.pack(error))
        image_lines.append([base, len(words)])
    item_lines = []
    for entry in scenario.items:
        tuser = 1 << 10 | (entry.pass_index & 3) << 8 | (entry.tag & 0xFF)
        item_lines.append(
            [
                entry.job & 0xFFFF,
                entry.image,
                entry.read,
                tuser,
                entry.beats,
                entry.tlast_at & 0xFFFF,
                int(entry.first),
                entry.gate & 0xFFFF,
                entry.skip_owner & 0xFFFF,
                entry.stray_from,
                entry.offset,
            ]
        )
    sizes = {
        "jobs": len(job_lines),
        "alts": len(alts),
        "data": len(data),
        "items": len(item_lines),
        "image_words": len(image_words),
        "steps": len(scenario.steps),
    }
    for name, size in sizes.items():
        if size > LIMITS[name]:
            raise ValueError(f"{name}: {size} is over the testbench limit {LIMITS[name]}")

    def dump(name, rows):
        with open(os.path.join(folder, name), "w") as handle:
            for row in rows:
                handle.write(_line(row))

    dump("script.txt", scenario.steps)
    dump("jobs.txt", job_lines)
    dump("alts.txt", alts)
    dump("items.txt", item_lines)
    dump("images.txt", image_lines)
    dump("counts.txt", [[sizes[name] for name in LIMITS]])
    with open(os.path.join(folder, "data.hex"), "w") as handle:
        handle.writelines(f"{word & 0xFFFF_FFFF:08x}\n" for word in data or [0])
    with open(os.path.join(folder, "image.hex"), "w") as handle:
        handle.writelines(f"{word & 0xFFFF_FFFF:08x}\n" for word in image_words or [0])
    with open(os.path.join(folder, "test.txt"), "w") as handle:
        handle.write(scenario.name + "\n")
    with open(os.path.join(folder, "summary.txt"), "w") as handle:
        handle.write(summary(scenario))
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


def summary(scenario):
    lines = [f"test {scenario.name} seed {scenario.seed}"]
    for job in scenario.jobs:
        outcomes = ", ".join(
            f"gen {gen if gen != NO_GEN else '-'}: {k.STATUS_NAMES[r.status]}{_stage_text(r)} corrected {r.corrected}"
            + (f" restarts {r.restarts} state errors {r.state_errors}" if r.restarts or r.state_errors else "")
            for gen, result in job.results.items()
            for r in job.outcomes.get(gen, [result])
        )
        extra = []
        if job.abort_state:
            extra.append("aborted" if job.abort_state == ABORT_KNOWN else "abort race")
        if job.tag_uncertain:
            extra.append("tag race")
        lines.append(
            f"job {job.index} tag {job.tag} slot {job.slot} op {job.op} reads {job.reads}: {outcomes}"
            + (f" ({', '.join(extra)})" if extra else "")
        )
    return "\n".join(lines) + "\n"
