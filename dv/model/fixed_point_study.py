#!/usr/bin/env python3
"""Eb/N0 at FER 1e-2 on BI-AWGN for the fixed-point min-sum and table decoders against their float models."""

import argparse
import pathlib
import sys
import time

import numpy as np

from acfmodel import codes, encoder, minsum, table

ITERATIONS = 5
TAU8 = 4
LAMBDA8 = 4
TARGET_FER = 1e-2
LOSS_LIMIT_DB = 0.15

# Min-sum channel LLR = round(8 y), clipped to +-15, for a received amplitude y of nominal +-1
CHANNEL_SCALE = 8.0

# Table mode takes the LLR in nats, rounded to 1 and clipped to +-15, because its tables count one
# channel unit as 1 nat. Its lambda per code, which the float Table I shares.
TABLE_CHANNEL_SCALE = 1.0
TABLE_LAMBDA8 = {1: 5, 2: 6}

MODELS = ["table2_float", "table2_fixed", "table1_float", "table1_fixed"]
PAIRS = [("min-sum", "table2_float", "table2_fixed"), ("table", "table1_float", "table1_fixed")]

# Points bracket FER 1e-2 for every model. Every model decodes the same frames, and a point stops
# once each has min_errors frame errors, or at max_frames.
FULL_PLAN = {
    1: {"grid": [3.0, 3.25, 3.5, 3.75], "batch": 1000, "max_frames": 30000, "min_errors": 150},
    2: {"grid": [3.5, 3.65, 3.8, 3.95], "batch": 250, "max_frames": 8000, "min_errors": 100},
}
QUICK_PLAN = {
    1: {"grid": [3.0, 3.5, 4.0], "batch": 200, "max_frames": 400, "min_errors": 10**9},
    2: {"grid": [3.5, 3.8, 4.1], "batch": 50, "max_frames": 100, "min_errors": 10**9},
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
    lambda8 = TABLE_LAMBDA8[code.code_id]
    errors = dict.fromkeys(MODELS, 0)
    frames = 0
    while frames < plan["max_frames"]:
        words, received, sigma = frames_at(code, ebn0_db, plan["batch"], rng)
        llr = 2.0 * received / sigma**2
        decoded = {
            "table2_float": minsum.decode_minsum_float_batch(
                code.code_id, 0, llr, ITERATIONS, TAU8 / 8, LAMBDA8 / 8
            )[0],
            "table2_fixed": minsum.decode_fixed_batch(
                code.code_id, 0, minsum.quantize_channel(received, CHANNEL_SCALE), ITERATIONS, TAU8, LAMBDA8
            )[0],
            "table1_float": minsum.decode_float_batch(code.code_id, 0, llr, ITERATIONS, lambda8 / 8)[0],
            "table1_fixed": table.decode_table_batch(
                code.code_id, 0, minsum.quantize_channel(llr, TABLE_CHANNEL_SCALE), ITERATIONS, lambda8
            )[0],
        }
        for model in MODELS:
            errors[model] += int((decoded[model] != words).any(axis=1).sum())
        frames += len(words)
        if min(errors.values()) >= plan["min_errors"]:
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
    curves = {model: [] for model in MODELS}
    columns = "float II / fixed II / float I / table"
    lines.append(f"{name}  Eb/N0 dB  frames  errors {columns}   FER {columns}")
    for index, ebn0 in enumerate(plan["grid"]):
        errors, frames = run_point(code, ebn0, plan, seed=1000 * code_id + index)
        fer = {model: errors[model] / frames for model in MODELS}
        for model in MODELS:
            curves[model].append((ebn0, fer[model]))
        lines.append(
            f"{name}  {ebn0:7.2f}  {frames:6d}  "
            + " / ".join(f"{errors[model]:5d}" for model in MODELS)
            + "   "
            + " / ".join(f"{fer[model]:.2e}" for model in MODELS)
        )
        print(lines[-1], flush=True)
    return {model: crossing(points) for model, points in curves.items()}


def rounded(value):
    return "not bracketed" if value is None else f"{value:.3f} dB"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="smoke run with a few frames, no measurement")
    parser.add_argument("--codes", default="1,2", help="code field values, comma separated")
    parser.add_argument("--out", type=pathlib.Path, default=None, help="also write the table to this file")
    args = parser.parse_args()

    plan = QUICK_PLAN if args.quick else FULL_PLAN
    fixed = minsum.DEFAULT_FIXED
    lines = [
        f"Fixed point against float, BI-AWGN, BPSK, {ITERATIONS} iterations",
        f"min-sum: tau = lambda = {TAU8}/8, channel LLR = clip(round({CHANNEL_SCALE:g} y), +-{fixed.chan_max}), "
        f"widths {fixed}",
        f"table: lambda per code {{{', '.join(f'{c}: {l}/8' for c, l in TABLE_LAMBDA8.items())}}} (float Table I "
        f"the same), channel LLR = clip(round({TABLE_CHANNEL_SCALE:g} x LLR in nats), +-{fixed.chan_max}), "
        f"PHI_FRAC_BITS {table.PHI_FRAC_BITS}",
        "",
    ]
    failed = False
    summary = []
    for code_id in [int(c) for c in args.codes.split(",")]:
        start = time.time()
        result = study(code_id, plan[code_id], lines)
        code = codes.CODES[code_id]
        name = f"({code.n},{code.k})"
        for algorithm, reference_model, fixed_model in PAIRS:
            reference = result[reference_model]
            fixed_point = result[fixed_model]
            if reference is None or fixed_point is None:
                loss_text = "not bracketed"
                failed = failed or not args.quick
            else:
                loss = fixed_point - reference
                loss_text = f"{loss:+.3f} dB"
                if loss > LOSS_LIMIT_DB and not args.quick:
                    failed = True
            summary.append(
                f"{name}  {algorithm:8s} float {rounded(reference)}  fixed {rounded(fixed_point)}  loss {loss_text}"
            )
        summary.append(f"{name}  run time {time.time() - start:.0f} s")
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
