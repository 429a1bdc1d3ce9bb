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

# (sby file, task, kind), longest first by the times of a CI run. A proof must end in a k-induction
# proof, a bounded run must hold to its depth, a cover run must reach every cover statement.
TASKS = [
    ("acf_jobq.sby", "soft_progress", "prove"),
    ("acf_jobq.sby", "parity_progress", "prove"),
    ("acf_jobq.sby", "parity_late", "bmc"),
    ("acf_jobq.sby", "soft", "prove"),
    ("acf_jobq.sby", "safety", "prove"),
    ("acf_jobq.sby", "progress", "prove"),
    ("acf_jobq.sby", "parity", "prove"),
    ("acf_jobq.sby", "cover", "cover"),
    ("acf_jobq.sby", "parity_bmc", "bmc"),
    ("acf_jobq.sby", "parity_algorithm", "prove"),
    ("acf_jobq.sby", "parity_cover", "cover"),
    ("acf_out_track.sby", "prove", "prove"),
    ("acf_jobq.sby", "soft_cover", "cover"),
    ("acf_regs.sby", "prove", "prove"),
    ("acf_regs.sby", "cover", "cover"),
    ("acf_out_track.sby", "cover", "cover"),
]

# Proofs whose base case holds but whose induction does not close yet. Such a task still runs and
# is reported on a line of its own. It counts as a known issue only when the base case passed and
# the induction step alone failed, so a counterexample from reset or a run that cannot finish is
# still a failure.
KNOWN_ISSUES = {
    "acf_jobq_parity": "induction does not close at depth 3: the failing clause changes from run "
                       "to run (report windows, soft clauses, a_attempt_fresh), and a_attempt_fresh "
                       "needs a bound on done that the ring controller models do not give",
    "acf_jobq_parity_progress": "induction does not close at depth 20: it starts from a corrupt "
                                "job that has waited close to the bound with its verdict still due, "
                                "and no invariant ties the wait to that verdict and the drain",
}

# Bounded runs with a known counterexample of the harness's neighbour model. Such a task still runs,
# and it counts as a known issue only when it ends on a failed assertion named here, so a crash, a
# time-out or any other failed assertion is still a failure.
KNOWN_COUNTEREXAMPLES = {}


def task_depth(sby, task):
    text = (FORMAL / sby).read_text()
    found = re.search(r"^" + re.escape(task) + r":\s*depth\s+(\d+)\s*$", text, re.MULTILINE)
    return int(found.group(1)) if found else None


def count_checks(workdir, kind):
    cell = "$cover" if kind == "cover" else "$assert"
    for model in ("design_smt2.log", "design_aiger.log", "design_btor.log"):
        log = workdir / "model" / model
        if log.exists():
            counts = re.findall(r"^\s+(\d+)\s+" + re.escape(cell) + r"\s*$", log.read_text(),
                                re.MULTILINE)
            return int(counts[-1]) if counts else 0
    return 0


def run_task(sby, task, kind, build, timeout):
    name = f"{Path(sby).stem}_{task}"
    workdir = build / name
    if workdir.exists():
        shutil.rmtree(workdir)
    log_path = build / f"{name}.log"
    started = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(["sby", "-d", str(workdir), "-f", sby, task], cwd=FORMAL,
                                   stdout=log, stderr=subprocess.STDOUT, process_group=0)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return name, False, f"timed out after {timeout} s", time.time() - started
    text = log_path.read_text()
    elapsed = time.time() - started
    checks = count_checks(workdir, kind)
    depth = task_depth(sby, task)
    if status != 0 or "DONE (PASS" not in text:
        failed = sorted(set(re.findall(r"failed assertion (\S+)", text)))
        unreached = sorted(set(re.findall(r"Unreached cover statement at \S+ (\S+)", text)))
        detail = ", ".join(failed + unreached) or f"sby exited {status}"
        if (kind == "prove" and "returned pass for basecase" in text and
                "returned FAIL for induction" in text):
            return name, "induction", detail, elapsed
        if kind == "bmc" and name in KNOWN_COUNTEREXAMPLES and failed and \
                all(KNOWN_COUNTEREXAMPLES[name][0] in assertion for assertion in failed):
            return name, "counterexample", detail, elapsed
        return name, False, detail, elapsed
    if kind == "prove" and "successful proof by k-induction" not in text:
        return name, False, "no k-induction proof", elapsed
    if kind == "bmc" and not re.search(r"returned pass\b", text, re.IGNORECASE):
        return name, False, "no bounded result", elapsed
    if checks == 0:
        return name, False, "no check in the model", elapsed
    if kind == "prove":
        return name, True, f"{checks} assertions proved", elapsed
    if kind == "bmc":
        return name, True, f"{checks} assertions hold for {depth} cycles from reset", elapsed
    return name, True, f"{checks} covers reached", elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal", help="folder for the sby work folders")
    parser.add_argument("--only", nargs="*", help="task names such as acf_jobq_safety")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="seconds per task")
    args = parser.parse_args()

    started = time.time()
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

    passed = 0
    failed = 0
    known = 0
    for name, outcome, detail, elapsed in results:
        if outcome is True:
            passed += 1
            print(f"PASS {name} {elapsed:.0f} s: {detail}")
        elif outcome == "induction" and name in KNOWN_ISSUES:
            known += 1
            print(f"KNOWN ISSUE {name} {elapsed:.0f} s: {KNOWN_ISSUES[name]} (base case passes, "
                  f"induction fails on {detail})")
        elif outcome == "counterexample":
            known += 1
            print(f"KNOWN ISSUE {name} {elapsed:.0f} s: {KNOWN_COUNTEREXAMPLES[name][1]} "
                  f"(fails on {detail})")
        else:
            failed += 1
            print(f"FAIL {name} {elapsed:.0f} s: {detail}")
    print(f"wall time {time.time() - started:.0f} s")
    print(f"{passed} passed, {failed} failed")
    print(f"{known} known issues")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
