#!/usr/bin/env python3
"""Runs the SymbiYosys proofs and cover checks and prints the closing count."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

FORMAL = Path(__file__).resolve().parent

# (sby file, task, kind), longest first. A proof must end in a k-induction proof, a cover run
# must reach every cover statement.
TASKS = [
    ("acf_jobq.sby", "soft", "prove"),
    ("acf_jobq.sby", "parity_cover", "cover"),
    ("acf_jobq.sby", "safety", "prove"),
    ("acf_jobq.sby", "soft_progress", "prove"),
    ("acf_jobq.sby", "soft_cover", "cover"),
    ("acf_jobq.sby", "progress", "prove"),
    ("acf_jobq.sby", "parity", "prove"),
    ("acf_jobq.sby", "cover", "cover"),
    ("acf_regs.sby", "prove", "prove"),
    ("acf_regs.sby", "cover", "cover"),
]


def count_checks(workdir, kind):
    log = workdir / "model" / "design_smt2.log"
    if not log.exists():
        return 0
    cell = "$cover" if kind == "cover" else "$assert"
    counts = re.findall(r"^\s+(\d+)\s+" + re.escape(cell) + r"\s*$", log.read_text(), re.MULTILINE)
    return int(counts[-1]) if counts else 0


def run_task(sby, task, kind, build, timeout):
    name = f"{Path(sby).stem}_{task}"
    workdir = build / name
    if workdir.exists():
        shutil.rmtree(workdir)
    log_path = build / f"{name}.log"
    started = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(["sby", "-d", str(workdir), "-f", sby, task], cwd=FORMAL,
                                   stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return name, False, f"timed out after {timeout} s", time.time() - started
    text = log_path.read_text()
    elapsed = time.time() - started
    checks = count_checks(workdir, kind)
    if status != 0 or "DONE (PASS" not in text:
        failed = sorted(set(re.findall(r"failed assertion (\S+)", text)))
        unreached = sorted(set(re.findall(r"Unreached cover statement at \S+ (\S+)", text)))
        detail = ", ".join(failed + unreached) or f"sby exited {status}"
        return name, False, detail, elapsed
    if kind == "prove" and "successful proof by k-induction" not in text:
        return name, False, "no k-induction proof", elapsed
    if checks == 0:
        return name, False, "no check in the model", elapsed
    what = "assertions proved" if kind == "prove" else "covers reached"
    return name, True, f"{checks} {what}", elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal", help="folder for the sby work folders")
    parser.add_argument("--only", nargs="*", help="task names such as acf_jobq_safety")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per task")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    tasks = [t for t in TASKS if not args.only or f"{Path(t[0]).stem}_{t[1]}" in args.only]
    if not tasks:
        print("no task selected")
        return 1

    if shutil.which("sby") is None:
        results = [(f"{Path(s).stem}_{t}", False, "sby not found", 0.0) for s, t, _ in tasks]
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_task, s, t, k, build, args.timeout) for s, t, k in tasks]
            results = [f.result() for f in futures]

    for name, passed, detail, elapsed in results:
        print(f"{'PASS' if passed else 'FAIL'} {name} {elapsed:.0f} s: {detail}")
    passed = sum(1 for r in results if r[1])
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
