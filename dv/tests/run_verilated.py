#!/usr/bin/env python3
"""Runs the top-level tests on the Verilator build of the testbench, and optionally the unit benches that
demand checker cover points, and prints the closing count."""

import argparse
import importlib.util
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CASES_DONE = "cases.done"
CASES_FAILED = "cases.failed"

# A unit bench's build takes several minutes on a loaded machine
BUILD_TIMEOUT = 3600


def demands_property(test):
    """Whether a unit bench demands a cover property of a bound checker (labelled c_ and named
    with its checker where two checkers share the label). The job tracking checker counts its own
    points and fails the bench's run on a missed one, so its benches need no build here."""
    for arg in test["plusargs"]:
        if arg.startswith("+CHECKER_COVER="):
            if any(name.split(".")[-1].startswith("c_") for name in arg.partition("=")[2].split(",")):
                return True
    return False


def read_selection(path):
    """The tests that a list such as dv/coverage/verilator_tests.txt selects, and those that it ranked and
    left out. A line names a test first and gives the reason third."""
    rows = [line.split() for line in Path(path).read_text().splitlines() if line.strip() and not line.startswith("#")]
    selected = [row[0] for row in rows if len(row) < 3 or row[2] != "left-out"]
    left_out = [row[0] for row in rows if len(row) >= 3 and row[2] == "left-out"]
    return selected, left_out


def load_tests(list_path, only, units, selection=None):
    spec = importlib.util.spec_from_file_location("testlist", list_path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    tests = [test for test in module.TESTS if test.get("group") == "top" and not test.get("two_state")]
    # A test that demands a cover property runs whether it is listed or not, since only this run counts it,
    # and so does a test that the list has not ranked yet
    if selection is not None:
        selected, left_out = selection
        tests = [test for test in tests
                 if test["name"] in selected or demands_property(test) or test["name"] not in left_out]
    if units:
        tests += [test for test in module.TESTS if test.get("group") == "unit" and demands_property(test)]
    if only:
        tests = [test for test in tests if test["name"] in only]
    return tests


def build_unit(test, obj_root, verilator, jobs, timeout):
    """A Verilator build of the unit bench with the checkers' cover properties counted. Benches
    that share a file list share the build."""
    bench = ROOT / test["lists"][0]
    obj = obj_root / bench.stem
    obj.mkdir(parents=True, exist_ok=True)
    # Built at -O0, because every bench runs for seconds and the table-mode lookups of the line and bit
    # update benches make the compiler's optimization cost minutes (-Os ran past the build time-out)
    command = [verilator, "--binary", "--timing", "--assert", "--coverage-user", "-Wno-fatal", "-j", str(jobs),
               "-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0",
               "--top-module", test["top"], "-Mdir", str(obj), "-F", bench.name]
    with open(obj / "build.log", "w") as log:
        try:
            done = subprocess.run(command, cwd=bench.parent, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    binary = obj / f"V{test['top']}"
    return binary if done.returncode == 0 and binary.exists() else None


def shared_cases(test, cases_root, deadline):
    """The folder of the same test's cases from the simulator's run, when they were made by the
    same commands. A run beside us may still be writing them, so we wait for them until the
    deadline, and after it, or when that generation failed, we make our own."""
    if cases_root is None:
        return None
    folder = cases_root / test["name"]
    done = folder / CASES_DONE
    while not done.exists():
        if (folder / CASES_FAILED).exists() or time.monotonic() > deadline:
            return None
        time.sleep(5)
    wanted = [step.format(build=folder) for step in test["gen"]]
    return folder if done.read_text().split("\n")[: len(wanted)] == wanted else None


def longest_first(tests, times_path):
    """The tests ordered by the run times in times_path, longest first, a test without a time
    taken as the median."""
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


def run_test(test, binary, build_root, timeout, coverage, cases_root, deadline):
    build = build_root / test["name"]
    build.mkdir(parents=True, exist_ok=True)
    log_path = build / "run.log"
    coverage_path = build / "coverage.dat"
    if coverage_path.exists():
        coverage_path.unlink()
    start = time.monotonic()
    reason = ""
    cases = shared_cases(test, cases_root, deadline)
    with open(log_path, "w") as log:
        if cases is not None:
            log.write(f"# cases from {cases}\n")
            log.flush()
        else:
            cases = build
            for step in test["gen"]:
                try:
                    if subprocess.run(step.format(build=build).split(), stdout=log, stderr=subprocess.STDOUT,
                                      timeout=timeout).returncode != 0:
                        reason = "case generation failed"
                except subprocess.TimeoutExpired:
                    reason = "case generation timed out"
                if reason:
                    break
        if not reason:
            plusargs = [arg.format(build=cases) for arg in test["plusargs"]]
            plusargs.append(f"+verilator+seed+{test['seed']}")
            if coverage:
                plusargs.append(f"+verilator+coverage+file+{coverage_path}")
            # Run in the test's folder, where a coverage build writes its file when none is named
            try:
                done = subprocess.run([str(binary), *plusargs], cwd=build, stdout=log, stderr=subprocess.STDOUT,
                                      timeout=timeout)
                if done.returncode != 0:
                    reason = f"exited {done.returncode}"
            except subprocess.TimeoutExpired:
                reason = f"timed out after {timeout} s"
    text = log_path.read_text(errors="replace")
    if not reason and f"TEST PASSED {test['marker']}" not in text:
        reason = f"no 'TEST PASSED {test['marker']}' line"
    if reason:
        reason += first_error(text)

    # A failed run keeps no coverage, so that only passing tests are credited
    if reason and coverage_path.exists():
        coverage_path.unlink()
    return test, reason, time.monotonic() - start, log_path


def first_error(text):
    """The first error line of a run's log, to go with the reason of its failure."""
    for line in text.splitlines():
        if "%Error" in line or "TEST FAILED" in line:
            return f", first error: {line.strip()}"
    return ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--binary", default="build/verilator/obj/Vacf_tb")
    parser.add_argument("--list", default="dv/tests/testlist.py")
    parser.add_argument("--build", default="build/verilator/test")
    # A hang is caught by the testbench's cycle watchdog. This limit only has to stay clear of the
    # longest test on a loaded machine, which took 581 s at eight runs at once.
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=1, help="tests run at once (0 for one per CPU)")
    parser.add_argument("--coverage", action="store_true",
                        help="write coverage.dat beside each passing test's log (needs a coverage build)")
    parser.add_argument("--only", nargs="*", help="run only these tests (names as in the test list)")
    parser.add_argument("--select", help="file that names the top-level tests to run, one a line (the unit "
                                         "benches are not affected)")
    parser.add_argument("--cases", help="build folder of a simulator run of the same list, whose cases are used "
                                        "instead of generating them again")
    parser.add_argument("--cases-wait", type=int, default=0,
                        help="seconds from the start to wait for cases that the simulator run is still writing")
    parser.add_argument("--order", help="run times of an earlier run (name and seconds a line), to start the "
                                        "longest tests first")
    parser.add_argument("--units", help="build folder for the unit benches whose entries demand checker cover "
                                        "points, each built with its cover properties counted and run beside "
                                        "the top-level tests")
    parser.add_argument("--units-only", action="store_true",
                        help="only build those unit benches, so that a later run finds them built")
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    args = parser.parse_args()

    selection = None
    if args.select:
        selection = read_selection(args.select)
        known_names = {test["name"] for test in load_tests(args.list, None, False)}
        unknown = sorted(set(selection[0]) - known_names)
        if unknown:
            print(f"{args.select} names tests that are not top-level tests of the list: {' '.join(unknown)}")
            print("0 passed, 1 failed")
            return 1
    tests = load_tests(args.list, args.only, args.units, selection)
    if args.units_only:
        tests = [test for test in tests if test["group"] == "unit"]
    binary = Path(args.binary).resolve()
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1
    if args.units_only and not args.units:
        print("--units-only needs --units")
        print("0 passed, 1 failed")
        return 1
    if not binary.exists() and any(test["group"] != "unit" for test in tests):
        print(f"no testbench binary at {binary}")
        print("0 passed, 1 failed")
        return 1
    build_root = Path(args.build).resolve()
    cases_root = Path(args.cases).resolve() if args.cases else None
    deadline = time.monotonic() + args.cases_wait
    jobs = args.jobs if args.jobs > 0 else (os.cpu_count() or 1)

    # A test that fails and carries a known_issue is counted apart, as in the simulator's runner
    passed = failed = 0
    known = []

    def count(test, reason):
        nonlocal passed, failed
        if not reason:
            passed += 1
        elif test.get("known_issue"):
            known.append(test)
        else:
            failed += 1

    # Unit benches first, one build each, with the job count shared out among the builds
    binaries = {}
    units = [test for test in tests if test["group"] == "unit"]
    if units:
        unit_root = Path(args.units).resolve()
        benches = {ROOT / test["lists"][0]: test for test in units}
        with ThreadPoolExecutor(max_workers=min(jobs, len(benches))) as pool:
            built = {bench: pool.submit(build_unit, test, unit_root, args.verilator,
                                        max(1, jobs // len(benches)), max(args.timeout, BUILD_TIMEOUT))
                     for bench, test in benches.items()}
        for test in units:
            binaries[test["name"]] = built[ROOT / test["lists"][0]].result()
            if binaries[test["name"]] is None:
                print(f"FAIL verilator_{test['name']}: does not build (build in {unit_root})", flush=True)
                count(test, "does not build")
        tests = [test for test in tests if binaries.get(test["name"], binary) is not None]
        if args.units_only:
            print(f"{len(tests)} built, {failed} failed")
            return 1 if failed else 0

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = [pool.submit(run_test, test, binaries.get(test["name"], binary), build_root, args.timeout,
                            args.coverage, None if test["group"] == "unit" else cases_root, deadline)
                for test in longest_first(tests, args.order)]
        seconds_taken = {}
        for run in as_completed(runs):
            test, reason, seconds, log_path = run.result()
            note = f" {seconds:.0f} s" + (f": {reason} ({log_path})" if reason else "")
            print(f"{'FAIL' if reason else 'PASS'} verilator_{test['name']}{note}", flush=True)
            count(test, reason)
            if not reason:
                seconds_taken[test["name"]] = seconds
    ranked = sorted(seconds_taken.items(), key=lambda item: -item[1])
    build_root.mkdir(parents=True, exist_ok=True)
    (build_root / "times.txt").write_text("".join(f"{name} {seconds:.0f}\n" for name, seconds in ranked))
    for test in known:
        print(f"KNOWN ISSUE verilator_{test['name']}: {test['known_issue']}")
    if known:
        print(f"{len(known)} known-issue tests failed as listed in the README")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
