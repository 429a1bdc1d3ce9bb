#!/usr/bin/env python3
"""Eb/N0 at FER 1e-2 on BI-AWGN for the fixed-point min-sum decoder against the float models."""

import argparse
import pathlib
import sys
import time

import numpy as np

from acfmodel import codes, encoder, minsum

ITERATIONS = 5
TAU8 = 4
LAMBDA8 = 4
TABLE1_LAMBDA = {1: 0.5, 2: 0.6}
TARGET_FER = 1e-2
LOSS_LIMIT_DB = 0.15

# Channel LLR = round(8 y), clipped to +-15, for a received amplitude y of nominal +-1
CHANNEL_SCALE = 8.0

# Points bracket FER 1e-2 for every model. A point stops once each min-sum model has
# min_errors frame errors, or at max_frames. Table I runs on the first table1_frames only.
FULL_PLAN = {
    1: {"grid": [3.0, 3.25, 3.5, 3.75], "batch": 1000, "max_frames": 30000, "min_errors": 150, "table1_frames": 10000},
    2: {"grid": [3.5, 3.65, 3.8, 3.95], "batch": 250, "max_frames": 8000, "min_errors": 100, "table1_frames": 2000},
}
QUICK_PLAN = {
    1: {"grid": [3.0, 3.5, 4.0], "batch": 200, "max_frames": 400, "min_errors": 10**9, "table1_frames": 200},
    2: {"grid": [3.5, 3.8, 4.1], "batch": 50, "max_frames": 100, "min_errors": 10**9, "table1_frames": 50},
}


def frames_at(code, ebn0_db, count, rng):
    info = rng.integers(0, 2, (count, code.k), dtype=np.uint8)
    words = encoder.encode_batch(code.code_id, 0, info)
    rate = code.k / code.n
    sigma = np.sqrt(1.0 / (2.0 * rate * 10 ** (ebn0_db / 10.0)))
    received = 1.0 - 2.0 * words + sigma * rng.standard_normal(words.shape)
    return words, received, sigma


def run_point(code, ebn0_db, plan, seed):
    rng = np.random.default_rng(seed)
    errors = {"table2_float": 0, "table2_fixed": 0, "table1_float": 0}
    frames = {"table2_float": 0, "table2_fixed": 0, "table1_float": 0}
    while frames["table2_fixed"] < plan["max_frames"]:
        words, received, sigma = frames_at(code, ebn0_db, plan["batch"], rng)
        llr = 2.0 * received / sigma**2
        decoded, _, _ = minsum.decode_minsum_float_batch(code.code_id, 0, llr, ITERATIONS, TAU8 / 8, LAMBDA8 / 8)
        errors["table2_float"] += int((decoded != words).any(axis=1).sum())

        chan = minsum.quantize_channel(received, CHANNEL_SCALE)
        decoded, _, _, _ = minsum.decode_fixed_batch(code.code_id, 0, chan, ITERATIONS, TAU8, LAMBDA8)
        errors["table2_fixed"] += int((decoded != words).any(axis=1).sum())

        if frames["table1_float"] < plan["table1_frames"]:
            decoded, _, _ = minsum.decode_float_batch(code.code_id, 0, llr, ITERATIONS, TABLE1_LAMBDA[code.code_id])
            errors["table1_float"] += int((decoded != words).any(axis=1).sum())
            frames["table1_float"] += len(words)

        frames["table2_float"] += len(words)
        frames["table2_fixed"] += len(words)
        if min(errors["table2_float"], errors["table2_fixed"]) >= plan["min_errors"]:
            break
    return errors, frames


def crossing(points, target=TARGET_FER):
    """Eb/N0 where FER falls through target, interpolating log10(FER) linearly between points."""
    for (x0, f0), (x1, f1) in zip(points, points[1:]):
        if f0 >= target > f1:
            if f1 == 0:
                return None
            slope = (np.log10(f1) - np.log10(f0)) / (x1 - x0)
            return x0 + (np.log10(target) - np.log10(f0)) / slope
    return None


def study(code_id, plan, lines):
    code = codes.CODES[code_id]
    name = f"({code.n},{code.k})"
    curves = {"table2_float": [], "table2_fixed": [], "table1_float": []}
    lines.append(f"{name}  Eb/N0 dB  frames  errors float II / fixed II / float I   FER float II / fixed II / float I")
    for index, ebn0 in enumerate(plan["grid"]):
        errors, frames = run_point(code, ebn0, plan, seed=1000 * code_id + index)
        fer = {model: errors[model] / frames[model] for model in errors}
        for model in curves:
            curves[model].append((ebn0, fer[model]))
        lines.append(
            f"{name}  {ebn0:7.2f}  {frames['table2_fixed']:6d}  "
            f"{errors['table2_float']:5d} / {errors['table2_fixed']:5d} / {errors['table1_float']:5d} "
            f"({frames['table1_float']} frames)   "
            f"{fer['table2_float']:.2e} / {fer['table2_fixed']:.2e} / {fer['table1_float']:.2e}"
        )
        print(lines[-1], flush=True)
    return {model: crossing(points) for model, points in curves.items()}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="smoke run with a few frames, no measurement")
    parser.add_argument("--codes", default="1,2", help="code field values, comma separated")
    parser.add_argument("--out", type=pathlib.Path, default=None, help="also write the table to this file")
    args = parser.parse_args()

    plan = QUICK_PLAN if args.quick else FULL_PLAN
    fixed = minsum.DEFAULT_FIXED
    lines = [
        f"Fixed-point min-sum against float, BI-AWGN, BPSK, {ITERATIONS} iterations, "
        f"tau = lambda = {TAU8}/8, Table I lambda per code {TABLE1_LAMBDA}",
        f"channel LLR = clip(round({CHANNEL_SCALE:g} y), +-{fixed.chan_max}); widths {fixed}",
        "",
    ]
    failed = False
    summary = []
    for code_id in [int(c) for c in args.codes.split(",")]:
        start = time.time()
        result = study(code_id, plan[code_id], lines)
        code = codes.CODES[code_id]
        name = f"({code.n},{code.k})"
        reference = result["table2_float"]
        fixed_point = result["table2_fixed"]
        if reference is None or fixed_point is None:
            loss_text = "not bracketed"
            failed = failed or not args.quick
        else:
            loss = fixed_point - reference
            loss_text = f"{loss:+.3f} dB"
            if loss > LOSS_LIMIT_DB and not args.quick:
                failed = True
        table1 = result["table1_float"]
        summary.append(
            f"{name}  float II {reference if reference is None else round(reference, 3)} dB  "
            f"fixed II {fixed_point if fixed_point is None else round(fixed_point, 3)} dB  "
            f"loss {loss_text}  float I {table1 if table1 is None else round(table1, 3)} dB  "
            f"({time.time() - start:.0f} s)"
        )
        lines.append("")

    lines.append(f"Eb/N0 at FER {TARGET_FER:g}, loss limit {LOSS_LIMIT_DB} dB")
    lines += summary
    if args.quick:
        lines.append("quick run: too few frames for a measurement")
    text = "\n".join(lines) + "\n"
    print("\n".join(lines[-len(summary) - 2 :]))
    if args.out is not None:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(text)
    if failed:
        print("fixed_point_study: FAILED")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
