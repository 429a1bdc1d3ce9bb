#!/usr/bin/env python3
"""Applies each planted fault of the mutant table to a copy of the tree and decides it.

A row names the test that must kill it, or reads `equivalent` (decided by the proofs in
dv/mutants/eqy) or `waived` (reason in dv/mutants/README.rst, at most MAX_WAIVED rows).
"""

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

COLUMNS = ["id", "unit", "kind", "file", "line", "test", "old", "new"]
COPIED = ["rtl", "dv", "tools"]
EQUIVALENT = "equivalent"
WAIVED = "waived"
MAX_WAIVED = 2
PROOF_DIR = Path("dv") / "mutants" / "eqy"

# A failing check leaves one of these in the simulation log
CHECK_FAILED = re.compile(r"^(ERROR|FATAL):|TEST FAILED", re.MULTILINE)

# The last line of a run of the test list
CLOSING_COUNT = re.compile(r"^[0-9]+ passed, [0-9]+ failed", re.MULTILINE)


def read_table(path):
    rows = []
    for text in Path(path).read_text().splitlines():
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"malformed table row: {text!r}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def is_test(row):
    return row["test"] not in (EQUIVALENT, WAIVED)


def run_tests(root, tests, build, jobs, timeout, check_build=False, stop_early=False):
    command = [sys.executable, str(root / "tools" / "run_tests.py"), "--root", str(root), "--build", str(build),
               "--list", str(root / "dv" / "tests" / "testlist.py"), "--jobs", str(jobs), "--timeout",
               str(timeout), "--only", *tests] + (["--check-build"] if check_build else []) + \
        (["--stop-early"] if stop_early else [])
    return subprocess.run(command, cwd=root, capture_output=True, text=True)


def test_verdicts(stdout):
    verdicts = {}
    for line in stdout.splitlines():
        fields = line.split()
        if len(fields) >= 2 and fields[0] in ("PASS", "FAIL"):
            verdicts[fields[1]] = fields[0] == "PASS"
    return verdicts


def make_tree(source, row, build_root):
    tree = build_root / row["id"] / "tree"
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for folder in COPIED:
        shutil.copytree(source / folder, tree / folder, ignore=shutil.ignore_patterns("__pycache__"))
    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].rstrip("\n") != row["old"]:
        return None
    lines[index] = row["new"] + "\n"
    target.write_text("".join(lines))
    return tree


def run_test(row, tree, build_root, timeout):
    done = run_tests(tree, [row["test"]], build_root / row["id"] / "test", 1, timeout, check_build=True,
                     stop_early=True)
    log = build_root / row["id"] / "test" / row["test"] / "sim.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    verdict = test_verdicts(done.stdout).get(row["test"])
    if "does not build" in done.stdout:
        return "no build", ""
    if "timed out" in done.stdout:
        return "timeout", ""
    if verdict is None or "# sim:" not in text:
        return "no run", done.stdout.strip()[-200:]
    if verdict:
        return "survived", ""
    # The simulator ran and failed: only a failing check or assertion counts as a kill
    if CHECK_FAILED.search(text):
        return "killed", ""
    return "no run", done.stdout.strip()[-200:]


def proof_files(source, ident):
    folder = source / PROOF_DIR
    files = [folder / f"{ident}.eqy", folder / f"{ident}.sby"]
    files += sorted(folder.glob(f"{ident}.*.eqy")) + sorted(folder.glob(f"{ident}.*.sby"))
    return [path for path in files if path.exists()]


def proof_status(path, workdir):
    # eqy leaves a file named after its verdict, sby a status file that starts with it
    if path.suffix == ".eqy":
        for status in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT"):
            if (workdir / status).exists():
                return status
        return "none"
    status_file = workdir / "status"
    return status_file.read_text().split()[0] if status_file.exists() else "none"


def run_proof(path, work, jobs, timeout):
    name = path.name.replace(".", "_")
    tool = "eqy" if path.suffix == ".eqy" else "sby"
    command = [tool, "-f", "-d", name, str(path)]
    if tool == "eqy":
        command[1:1] = ["-j", str(jobs)]
    try:
        process = subprocess.Popen(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                   process_group=0)
    except FileNotFoundError:
        return False, f"{tool} not found"
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return False, f"{path.name} timed out"
    (work / f"{name}.log").write_text(output)
    status = proof_status(path, work / name)
    if process.returncode != 0 or status != "PASS":
        return False, f"{path.name}: status {status}, exit {process.returncode}"
    return True, ""


def run_equivalence(source, row, tree, build_root, jobs, timeout):
    files = proof_files(source, row["id"])
    if not files:
        return "no proof", f"nothing in {PROOF_DIR} for {row['id']}"
    work = build_root / row["id"] / "proof"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    (work / "gold").symlink_to(source)
    (work / "gate").symlink_to(tree)
    for path in files:
        proved, detail = run_proof(path, work, jobs, timeout)
        if not proved:
            return "not proved", detail
    return "proved", " ".join(path.name for path in files)


def run_mutant(source, row, build_root, proof_jobs, timeout, proof_timeout):
    if row["test"] == WAIVED:
        return row["id"], "waived", ""
    tree = make_tree(source, row, build_root)
    if tree is None:
        return row["id"], "line gone", ""
    if row["test"] == EQUIVALENT:
        outcome, detail = run_equivalence(source, row, tree, build_root, proof_jobs, proof_timeout)
    else:
        outcome, detail = run_test(row, tree, build_root, timeout)
    return row["id"], outcome, detail


def start_order(source, rows):
    """Proofs first, those with the most proof files first, so that the longest runs start at once."""
    def weight(row):
        if row["test"] == EQUIVALENT:
            return -len(proof_files(source, row["id"]))
        return 1
    return sorted(rows, key=weight)


def earlier_verdicts(tests, earlier, wait):
    """Verdicts of the tests in the output of a run of the same list on this tree (the regression's
    own log, say). A run still going may print them later, so we wait up to wait seconds, until
    every test has a verdict or the run has printed its closing count."""
    deadline = time.monotonic() + wait
    while True:
        text = Path(earlier).read_text(errors="replace") if Path(earlier).exists() else ""
        found = test_verdicts(text)
        if all(test in found for test in tests) or CLOSING_COUNT.search(text) or time.monotonic() > deadline:
            return {test: found[test] for test in tests if test in found}
        time.sleep(10)


def clean_verdicts(source, tests, build_root, jobs, timeout, earlier, wait):
    """Verdicts of the tests on the clean tree, from an earlier run where it has them, and the rest
    run here."""
    verdicts = {}
    if earlier:
        verdicts = earlier_verdicts(tests, earlier, wait)
        if verdicts:
            print(f"clean verdicts of {len(verdicts)} tests taken from {earlier}")
    missing = [test for test in tests if test not in verdicts]
    if missing:
        clean = run_tests(source, missing, build_root / "clean", jobs, timeout)
        print(clean.stdout.strip().splitlines()[-1] if clean.stdout else "clean run printed nothing")
        verdicts.update(test_verdicts(clean.stdout))
    return verdicts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--proof-jobs", type=int, default=2, help="partitions each proof runs at once")
    parser.add_argument("--timeout", type=int, default=7200, help="seconds per test")
    parser.add_argument("--proof-timeout", type=int, default=3600, help="seconds per proof file")
    parser.add_argument("--clean-log", help="output of an earlier run of the test list on this tree, whose "
                                            "verdicts stand for the clean runs")
    parser.add_argument("--clean-wait", type=int, default=0,
                        help="seconds to wait for the tests' verdicts in the clean log while that run goes on")
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--print-tests", action="store_true",
                        help="print the tests that the rows name, one a line, and run nothing")
    args = parser.parse_args()

    source = Path(".").resolve()
    build_root = Path(args.build).resolve()
    all_rows = read_table(args.table)
    waived_rows = sum(1 for row in all_rows if row["test"] == WAIVED)
    rows = all_rows
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if args.print_tests:
        print("\n".join(sorted({row["test"] for row in rows if is_test(row)})))
        return 0

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, source, row, build_root, args.proof_jobs, args.timeout, args.proof_timeout)
                   for row in start_order(source, rows)]
        for future in concurrent.futures.as_completed(futures):
            ident, outcome, detail = future.result()
            results[ident] = outcome
            print(f"{outcome.upper()} {ident} {detail}".rstrip(), flush=True)

    # A test row counts only when its test passes on the clean tree. The rows have run
    # already, so that the clean verdicts of a regression running beside us can be used.
    tests = sorted({row["test"] for row in rows if is_test(row)})
    clean_passed = clean_verdicts(source, tests, build_root, args.jobs, args.timeout, args.clean_log,
                                  args.clean_wait) if tests else {}
    for row in rows:
        if is_test(row) and not clean_passed.get(row["test"], False):
            results[row["id"]] = "waiting"
            print(f"WAITING {row['id']} {row['unit']}: its test {row['test']} does not pass on the clean tree")

    if waived_rows > MAX_WAIVED:
        print(f"{waived_rows} rows are waived, at most {MAX_WAIVED} may be")
    passed = failed = 0
    for row in rows:
        outcome = results[row["id"]]
        ok = outcome in ("killed", "proved") or (outcome == "waived" and waived_rows <= MAX_WAIVED)
        passed += ok
        failed += not ok
        print(f"RESULT mutant-{row['id']} {'PASS' if ok else 'FAIL'} {outcome}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
