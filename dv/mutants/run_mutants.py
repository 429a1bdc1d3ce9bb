#!/usr/bin/env python3
"""Applies each planted fault of the mutant table to a copy of the tree and runs its catching test."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "kind", "file", "line", "test", "old", "new"]
COPIED = ["rtl", "dv", "tools"]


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


def clean_test_passed(build_root, test):
    log = build_root / "clean" / test / "sim.log"
    return log.exists() and f"TEST PASSED" in log.read_text(errors="replace")


def run_tests(root, tests, build, jobs, timeout, check_build=False):
    command = [sys.executable, str(root / "tools" / "run_tests.py"), "--root", str(root), "--build", str(build),
               "--list", str(root / "dv" / "tests" / "testlist.py"), "--jobs", str(jobs), "--timeout",
               str(timeout), "--only", *tests] + (["--check-build"] if check_build else [])
    return subprocess.run(command, cwd=root, capture_output=True, text=True)


def run_mutant(source, row, build_root, timeout):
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
        return row["id"], "line gone", ""
    lines[index] = row["new"] + "\n"
    target.write_text("".join(lines))

    done = run_tests(tree, [row["test"]], build_root / row["id"] / "test", 1, timeout, check_build=True)
    log = build_root / row["id"] / "test" / row["test"] / "sim.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    if "does not build" in done.stdout:
        return row["id"], "no build", ""
    if "timed out" in done.stdout:
        return row["id"], "timeout", ""
    if "TEST PASSED" in text:
        return row["id"], "survived", ""
    if "# sim:" not in text:
        return row["id"], "no run", done.stdout.strip()[-200:]
    return row["id"], "killed", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    source = Path(".").resolve()
    build_root = Path(args.build).resolve()
    rows = read_table(args.table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]

    # Only mutants whose catching test passes on the clean tree take part
    tests = sorted({row["test"] for row in rows})
    clean = run_tests(source, tests, build_root / "clean", args.jobs, args.timeout)
    print(clean.stdout.strip().splitlines()[-1] if clean.stdout else "clean run printed nothing")
    active = [row for row in rows if clean_test_passed(build_root, row["test"])]
    for row in rows:
        if row not in active:
            print(f"WAITING {row['id']} {row['unit']}: its test {row['test']} does not pass on the clean tree yet")

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, source, row, build_root, args.timeout) for row in active]
        for future in concurrent.futures.as_completed(futures):
            ident, outcome, detail = future.result()
            results[ident] = outcome
            print(f"{outcome.upper()} {ident} {detail}".rstrip(), flush=True)

    killed = sum(1 for outcome in results.values() if outcome == "killed")
    failed = len(results) - killed
    for row in active:
        print(f"RESULT mutant-{row['id']} {'PASS' if results[row['id']] == 'killed' else 'FAIL'}")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
