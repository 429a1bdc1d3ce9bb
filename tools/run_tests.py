#!/usr/bin/env python3
"""Runs the simulation test list in Poppy and prints the closing count."""

import argparse
import concurrent.futures
import importlib.util
import os
import shlex
import subprocess
import sys
import time
from pathlib import Path

SIM = os.environ.get("POPPY", "poppy")

# Written into a test's folder once the whole run has ended, PASS or FAIL with the reason, so that
# the coverage report can credit what a passing run printed
VERDICT = "verdict.txt"

# Written into a test's folder once its cases are complete, with the generation commands, so
# that the Verilator runs can take the same cases. A failed generation leaves the other file.
CASES_DONE = "cases.done"
CASES_FAILED = "cases.failed"


def longest_first(tests, times_path):
    """The tests ordered by the run times in times_path, longest first. A test without a time
    counts as the median, so that a new test neither jumps the queue nor waits at its end."""
    if not times_path or not Path(times_path).exists():
        return tests
    times = {}
    for line in Path(times_path).read_text().splitlines():
        fields = line.split()
        if len(fields) == 2 and not line.startswith("#"):
            times[fields[0]] = float(fields[1])
    if not times:
        return tests
    known = sorted(times.values())
    median = known[len(known) // 2]
    return sorted(tests, key=lambda test: -times.get(test["name"], median))


def started_first(tests, first):
    """The tests named in first ahead of the rest, each group keeping its order."""
    wanted = set(first or [])
    return [test for test in tests if test["name"] in wanted] + [test for test in tests if test["name"] not in wanted]


def load_tests(list_path):
    spec = importlib.util.spec_from_file_location("testlist", list_path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.TESTS


def sim_command(root, test, build, stop_early=False):
    lists = test.get("lists", ["rtl/acf_sim.f", "dv/tb/acf_tb.f"])
    command = [SIM, "sim"]
    if stop_early:
        command += ["--stop-after-errors", "1"]
    for file_list in lists:
        command += ["-F", str(root / file_list)]
    command += ["--top", test["top"], "--seed", str(test["seed"])]
    if test.get("two_state"):
        command += [f"--two-state=random:{test['seed']}", "--two-state-module", test["two_state"]]
    for arg in test.get("plusargs", []):
        command.append(arg.format(build=build, root=root))
    return command


def run_one(root, test, build_root, timeout, check_build=False, stop_early=False):
    name = test["name"]
    build = build_root / name
    build.mkdir(parents=True, exist_ok=True)
    log_path = build / "sim.log"
    started = time.time()
    for marker in (CASES_DONE, CASES_FAILED, VERDICT):
        if (build / marker).exists():
            (build / marker).unlink()
    lines = [step.format(build=build, root=root) for step in test.get("gen", [])]
    with open(log_path, "w") as log:
        for line in lines:
            log.write(f"# gen: {line}\n")
            log.flush()
            try:
                done = subprocess.run(shlex.split(line), cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                      timeout=timeout)
            except subprocess.TimeoutExpired:
                (build / CASES_FAILED).write_text("timed out\n")
                return name, False, "case generation timed out", time.time() - started
            if done.returncode != 0:
                (build / CASES_FAILED).write_text(f"exited {done.returncode}\n")
                return name, False, f"case generation exited {done.returncode}", time.time() - started
        if lines:
            (build / CASES_DONE).write_text("\n".join(lines) + "\n")
        command = sim_command(root, test, build, stop_early)
        if check_build:
            lint = command[:2] + ["--lint-only"] + command[2:]
            log.write("# build: " + " ".join(lint) + "\n")
            log.flush()
            built = subprocess.run(lint, cwd=root, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
            if built.returncode != 0:
                return name, False, "does not build", time.time() - started
        log.write("# sim: " + " ".join(command) + "\n")
        log.flush()
        try:
            done = subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return name, False, f"timed out after {timeout} s", time.time() - started
    text = log_path.read_text(errors="replace")
    marker = f"TEST PASSED {test.get('marker', name)}"
    if done.returncode != 0:
        return name, False, f"simulator exited {done.returncode}", time.time() - started
    if marker not in text:
        return name, False, f"no '{marker}' line", time.time() - started
    return name, True, "", time.time() - started


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="tree to test (a mutant copy, for example)")
    parser.add_argument("--list", default="dv/tests/testlist.py")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--only", nargs="*", help="test names to run")
    parser.add_argument("--group", help="run only tests of this group")
    parser.add_argument("--first", nargs="*", help="tests to start ahead of the rest, whose verdicts another "
                                                   "run is waiting for")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=7200, help="seconds per test")
    parser.add_argument("--check-build", action="store_true", help="report a design that does not build apart")
    parser.add_argument("--stop-early", action="store_true",
                        help="end each run at its first error, for planted faults, whose verdict the first error decides")
    parser.add_argument("--order", help="run times of an earlier run (name and seconds a line), to start the "
                                        "longest tests first")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    tests = load_tests(Path(args.list).resolve())
    if args.only:
        unknown = set(args.only) - {test["name"] for test in tests}
        if unknown:
            print(f"unknown tests: {' '.join(sorted(unknown))}")
            return 2
        tests = [test for test in tests if test["name"] in args.only]
    if args.group:
        tests = [test for test in tests if test.get("group") == args.group]
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    build_root = Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    results = {}
    seconds_taken = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, root, test, build_root, args.timeout, args.check_build, args.stop_early)
                   for test in started_first(longest_first(tests, args.order), args.first)]
        for future in concurrent.futures.as_completed(futures):
            name, passed, reason, seconds = future.result()
            results[name] = (passed, reason)
            seconds_taken[name] = seconds
            state = "PASS" if passed else "FAIL"
            detail = f": {reason} ({build_root / name / 'sim.log'})" if reason else ""
            print(f"{state} {name} {seconds:.0f} s{detail}", flush=True)

    passed = failed = known = 0
    for test in tests:
        ok, reason = results[test["name"]]
        (build_root / test["name"] / VERDICT).write_text("PASS\n" if ok else f"FAIL {reason}\n")
        if ok:
            passed += 1
        elif test.get("known_issue"):
            known += 1
            print(f"KNOWN ISSUE {test['name']}: {test['known_issue']}")
        else:
            failed += 1
    ranked = sorted(seconds_taken.items(), key=lambda item: -item[1])
    (build_root / "times.txt").write_text("".join(f"{name} {seconds:.0f}\n" for name, seconds in ranked))
    if known:
        print(f"{known} known-issue tests failed as listed in the README")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
