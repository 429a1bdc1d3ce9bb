#!/usr/bin/env python3
"""Runs top-level tests on the synthesized netlist in Poppy, and the start-from-X check."""

import argparse
import re
import shutil
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import run_tests  # noqa: E402

STEP_DELAY = 0x08


def load_list(root):
    return {test["name"]: test for test in run_tests.load_tests(root / "dv/tests/testlist.py")}


def write_netlist_list(args, build):
    cells = Path(args.cells)
    files = [cells / "sg13g2_udp.v", cells / "sg13g2_stdcell.v", Path(args.sram_model), Path(args.netlist)]
    missing = [str(path) for path in files if not path.is_file()]
    if missing:
        raise SystemExit(f"missing: {' '.join(missing)}")
    # A copy, so that a synthesis run started meanwhile cannot change the netlist under a test
    files[-1] = build / "netlist" / Path(args.netlist).name
    files[-1].parent.mkdir(exist_ok=True)
    shutil.copyfile(args.netlist, files[-1])
    path = build / "netlist.f"
    path.write_text("".join(f"{file.resolve()}\n" for file in files))
    return path


def gate_test(tests, name, netlist_list, build, extra_lists=()):
    """The RTL test of that name with the netlist in place of the RTL and its bound checkers."""
    test = dict(tests[f"top_{name}"])
    if test.get("two_state"):
        raise SystemExit(f"{name} starts from a random two-state value; gate-level runs start from X")
    test["lists"] = [str(netlist_list), "dv/tb/acf_tb.f", *extra_lists]
    test["gen"] = list(test["gen"])
    # The cell models' specify blocks are left out: the netlist runs with zero delays. The define
    # drops the testbench's forces on RTL registers, which the netlist does not have.
    test["plusargs"] = list(test["plusargs"]) + ["-nospecify", "+define+ACF_TB_NETLIST", "--threads", "2",
                                                 "--cache", str(build / "cache")]
    return test


def cycles_run(log_path):
    text = log_path.read_text(errors="replace") if log_path.is_file() else ""
    found = re.findall(r"^CYCLES (\d+)", text, re.MULTILINE)
    return f"{found[-1]} cycles" if found else "cycles unknown"


def prepend_delay(script, cycles):
    text = Path(script).read_text()
    Path(script).write_text(f"{STEP_DELAY:x} {cycles:x} 0 0 0 0\n" + text)


def x_summary(log_path, idle):
    """Reads the monitor's lines and says what failed, or nothing."""
    lines = [line for line in log_path.read_text(errors="replace").splitlines() if line.startswith("X_CHECK")]
    head = [line for line in lines if line.startswith("X_CHECK cycles=")]
    if not head or "X_CHECK PASS" not in lines:
        return lines, "the monitor found unknown outputs or gave no summary"
    fields = dict(item.split("=") for item in head[0].split()[1:])
    if int(fields["quiet_cycles"]) < idle:
        return lines, f"ports idle for {fields['quiet_cycles']} cycles after reset, fewer than {idle}"
    return lines, ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist")
    parser.add_argument("--cells", help="folder of the standard cells' simulation models")
    parser.add_argument("--sram-model")
    parser.add_argument("--build", default="build/gate")
    parser.add_argument("--tests", nargs="*", default=[], help="top-level tests to run on the netlist")
    parser.add_argument("--x-check", nargs="*", default=[],
                        help="tests that follow the idle cycles of the start-from-X check, one run each")
    parser.add_argument("--idle", type=int, default=2000, help="idle cycles after reset in the X check")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per run")
    parser.add_argument("--prepend-delay", nargs=2, metavar=("SCRIPT", "CYCLES"), help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.prepend_delay:
        prepend_delay(args.prepend_delay[0], int(args.prepend_delay[1]))
        return 0
    if not (args.netlist and args.cells and args.sram_model):
        parser.error("--netlist, --cells and --sram-model are required")

    root = HERE.parent
    build = (root / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    netlist_list = write_netlist_list(args, build)
    tests = load_list(root)
    wanted = args.tests + args.x_check
    unknown = [name for name in wanted if f"top_{name}" not in tests]
    if unknown:
        print(f"not in the test list: {' '.join(unknown)}")
        return 2

    failed = 0
    rows = []
    for name in args.tests:
        test = gate_test(tests, name, netlist_list, build)
        _, passed, reason, seconds = run_tests.run_one(root, test, build / "test", args.timeout)
        cycles = cycles_run(build / "test" / test["name"] / "sim.log")
        rows.append(f"{name} {'PASS' if passed else 'FAIL'} {seconds:.0f} s {cycles} {reason}".rstrip())
        failed += not passed

    for name in args.x_check:
        test = gate_test(tests, name, netlist_list, build, ["dv/gate/acf_gate_x.f"])
        test["name"] = f"x_{name}"
        # The case's script starts with a delay, so the ports stay idle after reset
        delay = f"{sys.executable} {Path(__file__).resolve()} --prepend-delay {{build}}/script.txt {args.idle}"
        test["gen"].append(delay)
        _, passed, reason, seconds = run_tests.run_one(root, test, build / "x", args.timeout)
        lines, problem = x_summary(build / "x" / test["name"] / "sim.log", args.idle)
        if problem and passed:
            passed, reason = False, problem
        for line in lines:
            print(line)
        cycles = cycles_run(build / "x" / test["name"] / "sim.log")
        rows.append(f"x_check {name} {'PASS' if passed else 'FAIL'} {seconds:.0f} s {cycles} {reason}".rstrip())
        failed += not passed

    for row in rows:
        print(f"RESULT gate {row}")
    (build / ("x_results.txt" if args.x_check else "results.txt")).write_text("\n".join(rows) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
