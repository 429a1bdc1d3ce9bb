#!/usr/bin/env python3
"""Read-threshold tracking on a flash channel whose programmed state drifts, against an untracked run."""

import argparse
import pathlib
import sys
import time
from dataclasses import dataclass, field

import numpy as np

from acfmodel import bits, codes, encoder, tracking
from acftxn import constants as k
from acftxn.channel import DriftChannel
from acftxn.outcome import job_result, tracking_counts
from acftxn.profile import RESET, Profile, cfg_word, map1_word, map3_words
from acftxn.scenario import Image, Job

# Plan figures after the warm-up
DISTANCE_LIMIT_STEPS = 2.0
RATE_RATIO_LIMIT = 1.2

POLICY = k.POLICY_HARD | k.POLICY_SOFT1
KMAX = 5
TAU8 = 4
LAMBDA8 = 4
SLOT = 0


@dataclass
class Run:
    offsets: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    best_errors: list = field(default_factory=list)
    stages: dict = field(default_factory=dict)
    wrong_data: int = 0
    steps: int = 0
    final_offset: int = 0


def make_profile(code_id):
    config = cfg_word(code_id, 0, kmax=KMAX, tau=TAU8, lam=LAMBDA8, policy=POLICY)
    return Profile((config, map1_word(RESET.map1), *map3_words(RESET.map3)))


def make_jobs(code_id, count, rng):
    """Random data (as scrambled) and each cell's standard normal deviation."""
    code = codes.CODES[code_id]
    info = rng.integers(0, 2, (count, code.k), dtype=np.uint8)
    words = encoder.encode_batch(code_id, 0, info)
    return words, rng.standard_normal(words.shape)


def run(code_id, channel, words, noise, limit, bound, lag, tracked):
    code = codes.CODES[code_id]
    profile = make_profile(code_id)
    tracker = tracking.Tracker(bound=bound)
    result_run = Run()
    after = []
    for index in range(channel.jobs):
        # The sequencer reads at the offset left by the completions that have already come back
        source = index - lag - 1
        offset = after[source] if tracked and source >= 0 else 0
        threshold = channel.nominal() + offset
        word = words[index]
        voltage = channel.voltages(word, index, noise[index])
        read0 = (voltage < threshold).astype(np.uint8)
        best_read = (voltage < channel.best(index)).astype(np.uint8)

        job = Job(index, 0, index & 0xFF, SLOT, 1, k.OP_DECODE, None)
        admitted = tracker.admit(SLOT)
        result = job_result(job, profile, False, Image(index, word, [word ^ read0]))
        name = k.STATUS_NAMES[result.status] if result.status != k.OK else ("HARD", "SOFT1")[result.stage - 1]
        result_run.stages[name] = result_run.stages.get(name, 0) + 1
        if result.status == k.OK and result.words != bits.pack(word[: code.k]):
            result_run.wrong_data += 1
        feed = tracking_counts(job, result)
        if feed is not None and tracked:
            result_run.steps += abs(tracker.complete(admitted, limit, *feed))
        else:
            tracker.drop(admitted)
        after.append(tracker.offsets[SLOT])

        result_run.offsets.append(offset)
        result_run.errors.append(int(np.count_nonzero(read0 != word)))
        result_run.best_errors.append(int(np.count_nonzero(best_read != word)))
    result_run.final_offset = tracker.offsets[SLOT]
    return result_run


def figures(channel, result, warmup, window):
    jobs = range(warmup, channel.jobs)
    distance = [abs(channel.nominal() + result.offsets[j] - channel.best(j)) for j in jobs]
    errors = np.array(result.errors[warmup:], dtype=np.int64)
    best = np.array(result.best_errors[warmup:], dtype=np.int64)
    windows = [
        errors[start : start + window].sum() / max(best[start : start + window].sum(), 1)
        for start in range(0, len(errors) - window + 1, window)
    ]
    expected = [
        channel.expected_rate(j, channel.nominal() + result.offsets[j]) / channel.expected_rate(j, channel.best(j))
        for j in jobs
    ]
    return {
        "distance_max": max(distance),
        "distance_mean": float(np.mean(distance)),
        "ratio": errors.sum() / max(best.sum(), 1),
        "window_worst": max(windows),
        "expected_max": max(expected),
        "expected_mean": float(np.mean(expected)),
    }


def line(label, limit, values, result, seconds):
    outcomes = ", ".join(f"{stage} {count}" for stage, count in sorted(result.stages.items()))
    if result.wrong_data:
        outcomes += f", OK with wrong data {result.wrong_data}"
    return (
        f"{label:<14} {limit:>5}  {values['distance_max']:8.2f} / {values['distance_mean']:5.2f}  "
        f"{values['ratio']:9.3f}  {values['window_worst']:12.3f}  "
        f"{values['expected_max']:8.3f} / {values['expected_mean']:5.3f}  "
        f"{result.steps:5d}  {result.final_offset:+5d}  {outcomes}  ({seconds:.0f} s)"
    )


def meets(values):
    return values["distance_max"] <= DISTANCE_LIMIT_STEPS and values["window_worst"] <= RATE_RATIO_LIMIT


def study(code_id, args, lines):
    code = codes.CODES[code_id]
    name = f"({code.n},{code.k})"
    limit = args.limit if args.limit is not None else tracking.RECOMMENDED_LIMIT[code_id]
    channel = DriftChannel.linear(args.sigma, args.separation * args.sigma, args.drift, args.jobs)
    first = channel.expected_rate(0, channel.best(0))
    last = channel.expected_rate(args.jobs - 1, channel.best(args.jobs - 1))
    lines.append(
        f"{name}: best threshold moves {channel.best(args.jobs - 1) - channel.best(0):+.1f} steps, "
        f"raw BER at the best threshold {first:.2e} at the first job and {last:.2e} at the last"
    )
    lines.append(
        f"{'run':<14} {'L':>5}  {'distance max/mean':>17}  {'BER ratio':>9}  {'worst window':>12}  "
        f"{'expected max/mean':>17}  {'steps':>5}  {'final':>5}  outcomes"
    )

    plan = [("tracked", limit, args.seed, True)]
    plan += [(f"seed {seed}", limit, seed, True) for seed in args.more_seeds]
    plan += [(f"L = {other}", other, args.seed, True) for other in (limit // 2, limit * 2) if args.neighbours]
    plan += [("untracked", "-", args.seed, False)]
    jobs = {}
    verdicts = []
    for label, run_limit, seed, tracked in plan:
        if seed not in jobs:
            jobs[seed] = make_jobs(code_id, args.jobs, np.random.default_rng([seed, code_id]))
        words, noise = jobs[seed]
        start = time.time()
        result = run(code_id, channel, words, noise, run_limit if tracked else 0, args.bound, args.lag, tracked)
        values = figures(channel, result, args.warmup, args.window)
        lines.append(line(label, run_limit, values, result, time.time() - start))
        print(lines[-1], flush=True)
        if tracked and run_limit == limit:
            verdicts.append((seed, values))

    seed, main_values = verdicts[0]
    lines.append(
        f"{name} at L = {limit}, seed {seed}: largest distance {main_values['distance_max']:.2f} steps, "
        f"mean {main_values['distance_mean']:.2f} (plan: within {DISTANCE_LIMIT_STEPS:g}), "
        f"worst window BER ratio {main_values['window_worst']:.3f}, over all jobs {main_values['ratio']:.3f} "
        f"(plan: within {RATE_RATIO_LIMIT:g}): {'met' if meets(main_values) else 'MISSED'}"
    )
    if len(verdicts) > 1:
        met = [seed for seed, values in verdicts if meets(values)]
        lines.append(f"{name} at L = {limit}: plan figures met on {len(met)} of {len(verdicts)} seeds "
                     f"({', '.join(str(seed) for seed in met) or 'none'})")
    lines.append("")
    return meets(main_values)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=3000, help="jobs per code")
    parser.add_argument("--codes", default="1,2", help="code field values, comma separated")
    parser.add_argument("--sigma", type=float, default=10.0, help="spread of each state in offset steps")
    parser.add_argument("--separation", type=float, default=7.0, help="starting distance of the means in sigmas")
    parser.add_argument("--drift", type=float, default=-24.0, help="programmed state's drift over the run in steps")
    parser.add_argument("--limit", type=int, default=None, help="tracking limit L (default: recommended per code)")
    parser.add_argument("--more-seeds", default="2,3", help="seeds of further tracked runs, comma separated")
    parser.add_argument("--no-neighbours", dest="neighbours", action="store_false",
                        help="leave out the runs at half and twice the limit")
    parser.add_argument("--bound", type=int, default=tracking.BOUND_MAX)
    parser.add_argument("--lag", type=int, default=k.PENDING_DEPTH + k.IN_FLIGHT,
                        help="completions still outstanding when a job's reads start")
    parser.add_argument("--warmup", type=int, default=300, help="jobs left out of the figures")
    parser.add_argument("--window", type=int, default=250, help="jobs per window of the worst BER ratio")
    parser.add_argument("--out", type=pathlib.Path, default=None, help="also write the report to this file")
    args = parser.parse_args()
    args.more_seeds = [int(value) for value in args.more_seeds.split(",") if value]

    code_ids = [int(value) for value in args.codes.split(",")]
    limits = ", ".join(
        f"{args.limit if args.limit is not None else tracking.RECOMMENDED_LIMIT[code_id]} for "
        f"({codes.CODES[code_id].n},{codes.CODES[code_id].k})"
        for code_id in code_ids
    )
    lines = [
        "Read-threshold tracking on a drifting flash channel",
        "",
        f"seed {args.seed} (further tracked runs on seeds {', '.join(map(str, args.more_seeds)) or 'none'}), "
        f"{args.jobs} jobs per code, "
        f"unshortened, random data",
        f"cells storing 1 in the lower state, read as 1 below the threshold; two Gaussian states of spread "
        f"sigma = {args.sigma:g} steps (one step = sigma / {args.sigma:g}), starting {args.separation:g} sigma apart; "
        f"the programmed state drifts {args.drift:+g} steps, linearly over the jobs",
        f"read 0 at the starting best threshold plus the offset; policy HARD then SOFT1, Kmax {KMAX}, "
        f"tau = lambda = {TAU8}/8, one-read map {RESET.map1}",
        f"tracker: L {limits}, bound {args.bound}, each job read at the offset left by all but the last "
        f"{args.lag} completions before it; untracked: offset held at 0",
        f"figures over jobs {args.warmup} on: distance of read 0's threshold from the best one (the midpoint of "
        f"the means) in steps; BER ratio = read 0's raw errors over the same cells' errors at the best threshold, "
        f"over all those jobs and in the worst window of {args.window} jobs; expected ratio from the Gaussian "
        f"tails, per job",
        "",
    ]
    started = time.time()
    met = True
    for code_id in code_ids:
        met = study(code_id, args, lines) and met
    lines.append(f"run time {time.time() - started:.0f} s")
    text = "\n".join(lines) + "\n"
    print(text)
    if args.out is not None:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(text)
    if not met:
        print("drift_study: plan figures MISSED")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
