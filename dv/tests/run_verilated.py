#!/usr/bin/env python3
"""Runs the top-level tests on the Verilator build of the testbench and prints the closing count."""

import argparse
import importlib.util
import subprocess
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--binary", default="build/verilator/obj/Vacf_tb")
    parser.add_argument("--list", default="dv/tests/testlist.py")
    parser.add_argument("--build", default="build/verilator/test")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    spec = importlib.util.spec_from_file_location("testlist", args.list)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    tests = [test for test in module.TESTS if test.get("group") == "top" and not test.get("two_state")]

    binary = Path(args.binary).resolve()
    if not binary.exists():
        print(f"no testbench binary at {binary}")
        print("0 passed, 1 failed")
        return 1
    passed = failed = 0
    for test in tests:
        build = Path(args.build).resolve() / test["name"]
        build.mkdir(parents=True, exist_ok=True)
        log_path = build / "run.log"
        with open(log_path, "w") as log:
            ok = True
            for step in test["gen"]:
                ok = ok and subprocess.run(step.format(build=build).split(), stdout=log, stderr=subprocess.STDOUT,
                                           timeout=args.timeout).returncode == 0
            plusargs = [arg.format(build=build) for arg in test["plusargs"]]
            try:
                done = subprocess.run([str(binary), *plusargs, f"+verilator+seed+{test['seed']}"], stdout=log,
                                      stderr=subprocess.STDOUT, timeout=args.timeout)
                ok = ok and done.returncode == 0
            except subprocess.TimeoutExpired:
                ok = False
        ok = ok and f"TEST PASSED {test['marker']}" in log_path.read_text(errors="replace")
        print(f"{'PASS' if ok else 'FAIL'} verilator_{test['name']}" + ("" if ok else f" ({log_path})"), flush=True)
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
