#!/usr/bin/env python3
"""Runs the top-level tests on the Verilator build of the testbench and prints the closing count."""

import argparse
import importlib.util
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path


def load_tests(list_path, only):
    spec = importlib.util.spec_from_file_location("testlist", list_path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    tests = [test for test in module.TESTS if test.get("group") == "top" and not test.get("two_state")]
    if only:
        tests = [test for test in tests if test["name"] in only]
    return tests


def run_test(test, binary, build_root, timeout, coverage):
    build = build_root / test["name"]
    build.mkdir(parents=True, exist_ok=True)
    log_path = build / "run.log"
    coverage_path = build / "coverage.dat"
    if coverage_path.exists():
        coverage_path.unlink()
    start = time.monotonic()
    ok = True
    with open(log_path, "w") as log:
        for step in test["gen"]:
            try:
                ok = ok and subprocess.run(step.format(build=build).split(), stdout=log, stderr=subprocess.STDOUT,
                                           timeout=timeout).returncode == 0
            except subprocess.TimeoutExpired:
                ok = False
        if ok:
            plusargs = [arg.format(build=build) for arg in test["plusargs"]]
            plusargs.append(f"+verilator+seed+{test['seed']}")
            if coverage:
                plusargs.append(f"+verilator+coverage+file+{coverage_path}")
            # Run in the test's folder, where a coverage build writes its file when none is named
            try:
                done = subprocess.run([str(binary), *plusargs], cwd=build, stdout=log, stderr=subprocess.STDOUT,
                                      timeout=timeout)
                ok = done.returncode == 0
            except subprocess.TimeoutExpired:
                ok = False
    ok = ok and f"TEST PASSED {test['marker']}" in log_path.read_text(errors="replace")

    # A failed run keeps no coverage, so that only passing tests are credited
    if not ok and coverage_path.exists():
        coverage_path.unlink()
    return test, ok, time.monotonic() - start, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--binary", default="build/verilator/obj/Vacf_tb")
    parser.add_argument("--list", default="dv/tests/testlist.py")
    parser.add_argument("--build", default="build/verilator/test")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=1, help="tests run at once (0 for one per CPU)")
    parser.add_argument("--coverage", action="store_true",
                        help="write coverage.dat beside each passing test's log (needs a coverage build)")
    parser.add_argument("--only", nargs="*", help="run only these tests (names as in the test list)")
    args = parser.parse_args()

    tests = load_tests(args.list, args.only)
    binary = Path(args.binary).resolve()
    if not binary.exists():
        print(f"no testbench binary at {binary}")
        print("0 passed, 1 failed")
        return 1
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1
    build_root = Path(args.build).resolve()
    jobs = args.jobs if args.jobs > 0 else (os.cpu_count() or 1)

    passed = failed = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = [pool.submit(run_test, test, binary, build_root, args.timeout, args.coverage) for test in tests]
        for run in runs:
            test, ok, seconds, log_path = run.result()
            note = f" {seconds:.0f} s" + ("" if ok else f" ({log_path})")
            print(f"{'PASS' if ok else 'FAIL'} verilator_{test['name']}{note}", flush=True)
            passed += ok
            failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
