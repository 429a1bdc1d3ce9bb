#!/usr/bin/env python3
"""Proves one unit's netlist equal to its RTL with eqcheck, or writes the table of all units."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

GATESYN = os.environ.get("GATESYN", "gatesyn")
EQCHECK = os.environ.get("EQCHECK", "eqcheck")

EXIT_MEANING = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job, library or reference refused",
    5: "checker could not run",
}

# Cells with no logic that layout adds
PHYSICAL_ONLY = re.compile(r"^sg13g2_(fill|decap|antenna)")


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def count_cells(netlist):
    cells = physical = 0
    instance = re.compile(r"^\s*(\\?[A-Za-z_][\w$]*)\s+\\?\S+\s*\(")
    keywords = {"module", "input", "output", "inout", "wire", "assign", "reg", "endmodule"}
    with open(netlist, errors="replace") as text:
        for line in text:
            found = instance.match(line)
            if not found or found.group(1) in keywords:
                continue
            cells += 1
            if PHYSICAL_ONLY.match(found.group(1)):
                physical += 1
    return cells, physical


def write_reference(args, inputs, log):
    command = [GATESYN, "ref", "--top", args.unit, "--empty-blackboxes", "-o", str(inputs / "ref.v"),
               "--findings", str(inputs / "findings.txt")]
    for box in args.blackbox:
        command += ["--blackbox", box]
    command += args.macro_ports + ["-F", args.filelist]
    log.write("# reference: " + " ".join(command) + "\n")
    log.flush()
    done = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    return done.returncode == 0 and (inputs / "ref.v").is_file() and (inputs / "ref.v.boxes").is_file()


def finding_kinds(path):
    kinds = {}
    if path.is_file():
        for line in path.read_text(errors="replace").splitlines():
            if line.strip():
                kind = line.split()[0]
                kinds[kind] = kinds.get(kind, 0) + 1
    return kinds


# Findings that leave part of the reference unspecified. After them an x of the reference may take
# any value in the netlist, rather than every value.
LOOSE_X_FINDINGS = ("undriven", "full_case", "parallel_case")


def write_job(args, work, hints, golden_x, golden="in/ref.v", coarse=True):
    lines = [
        "input_paths:",
        f"  - ['{golden}', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.unit}'",
        f"verilog_design2_top: '{args.unit}'",
        f"liberty_files: {quoted(args.lib)}",
        "mode: replace",
        f"golden_x: {golden_x}",
    ]
    if coarse:
        lines.append("coarse_cells: true")
    lines += [
        f"clock: {quoted(args.clock)}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
        f"budget_rss_gb: {args.mem}",
    ]
    if hints:
        lines.append("hints: ['in/stages']")
    (work / "job.yaml").write_text("\n".join(lines) + "\n")


def run_job(args, work, log):
    command = [EQCHECK, "--config", "job.yaml"]
    log.write("# check: " + " ".join(command) + f" (in {work})\n")
    log.flush()
    try:
        done = subprocess.run(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=args.wall + 300)
        output, code = done.stdout, done.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        code = None
    log.write(output)
    log.flush()
    return code, verdict_line(output) or "no verdict line"


def outcome(code, verdict, wall):
    if code is None:
        return f"timed out after {wall + 300} s"
    return f"exit {code} ({EXIT_MEANING.get(code, 'crash')}): {verdict}"


def check_through_synthesis(args, work, hints, golden_x, log):
    # Two proofs in place of one: the reference against the synthesized netlist, with the stages,
    # then that netlist against the routed one, gate by gate. Each power-up of the routed netlist
    # then acts as one of the synthesized netlist, and so as one of the reference.
    synthesis = work / "synthesis"
    (synthesis / "in").mkdir(parents=True)
    for name in ("ref.v", "ref.v.boxes"):
        shutil.copyfile(work / "in" / name, synthesis / "in" / name)
    shutil.copyfile(args.synth_netlist, synthesis / "in" / "net.v")
    if hints:
        shutil.copytree(work / "in" / "stages", synthesis / "in" / "stages")
    write_job(args, synthesis, hints, golden_x)
    code, verdict = run_job(args, synthesis, log)
    steps = [("reference to synthesis", code, verdict)]
    if code == 0:
        layout = work / "layout"
        (layout / "in").mkdir(parents=True)
        shutil.copyfile(work / "in" / "ref.v.boxes", layout / "in" / "ref.v.boxes")
        shutil.copyfile(args.synth_netlist, layout / "in" / "golden.v")
        shutil.copyfile(work / "in" / "net.v", layout / "in" / "net.v")
        write_job(args, layout, False, "free", golden="in/golden.v", coarse=False)
        code, verdict = run_job(args, layout, log)
        steps.append(("synthesis to layout", code, verdict))
    return code, "; ".join(f"{name}: {outcome(code, verdict, args.wall)}" for name, code, verdict in steps)


def verdict_line(text):
    found = [line for line in text.splitlines() if "Verdict:" in line]
    if not found:
        return ""
    return found[-1].split("Verdict:", 1)[1].strip()


def record(work, unit, state, seconds, cells, detail):
    line = f"{unit} {state} {seconds:.0f} {cells} {detail}"
    (work / "result.txt").write_text(line + "\n")
    print(f"RESULT equiv {unit} {state} ({seconds:.0f} s): {detail}")


def check_unit(args):
    work = Path(args.out).resolve()
    if work.exists():
        shutil.rmtree(work)
    inputs = work / "in"
    inputs.mkdir(parents=True)
    started = time.time()
    netlist = Path(args.netlist)
    if not netlist.is_file():
        record(work, args.unit, "FAIL", 0, "-", f"no netlist at {args.netlist}")
        return 1

    with open(work / "run.log", "w") as log:
        if not write_reference(args, inputs, log):
            record(work, args.unit, "FAIL", time.time() - started, "-", "the reference could not be written")
            return 1

        # The checker refuses inputs in its working folder and paths through links, so the netlist
        # and the synthesis stages are copied one folder below it
        shutil.copyfile(netlist, inputs / "net.v")
        hints = args.hints and Path(args.hints).is_dir()
        if hints:
            shutil.copytree(args.hints, inputs / "stages")
        cells, physical = count_cells(inputs / "net.v")
        cell_text = f"{cells}/{physical}"
        kinds = finding_kinds(inputs / "findings.txt")
        golden_x = "dont_care" if any(kind in kinds for kind in LOOSE_X_FINDINGS) else "free"
        write_job(args, work, hints, golden_x)
        code, verdict = run_job(args, work, log)

        # A direct job without an answer is taken again in two steps through the synthesized
        # netlist. Routed arithmetic can stall the direct job where both steps pass in minutes.
        direct = outcome(code, verdict, args.wall)
        steps = ""
        synthesized = Path(args.synth_netlist) if args.synth_netlist else None
        if code == 2 and synthesized and synthesized.is_file() and synthesized.resolve() != netlist.resolve():
            code, steps = check_through_synthesis(args, work, hints, golden_x, log)
    seconds = time.time() - started

    noted = ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items())
                      if kind not in ("wire", "memory", "module", "file", "box"))
    suffix = f"; golden_x {golden_x}" + (f"; reference findings: {noted}" if noted else "")
    if not hints:
        suffix += "; no synthesis stages as hints"
    state = "PASS" if code == 0 else "FAIL"
    if steps:
        summary = "exit 0 (equivalent)" if code == 0 else "no proof"
        detail = f"{summary} through the synthesized netlist: {steps}; direct job: {direct}"
    else:
        detail = direct
    record(work, args.unit, state, seconds, cell_text, detail + suffix)
    return 0 if code == 0 else 1


def failed_count(rows):
    return sum(state not in ("PASS", "NOT ROUTED") for _, _, state, _, _ in rows)


def write_table(args):
    rows = []
    failed = False
    for unit in args.units:
        result = Path(args.out) / unit / "result.txt"
        if not result.is_file():
            rows.append((unit, "-", "NOT RUN", "-", "no result"))
            failed = True
            continue
        fields = result.read_text().strip().split(" ", 4)
        if len(fields) < 5:
            rows.append((unit, "-", "FAIL", "-", "unreadable result line"))
            failed = True
            continue
        name, state, seconds, cells, detail = fields
        failed |= state != "PASS"
        rows.append((name, cells, state, seconds, detail))
    # A unit without a routed netlist was not checked, so the table fails
    for unit in args.not_routed:
        rows.append((unit, "-", "NOT ROUTED", "-", "no routed netlist, not checked"))
        failed = True
    lines = ["Unit       Cells    Physical only  Result      Time (s)  Exit"]
    for unit, cells, state, seconds, detail in rows:
        total, _, physical = cells.partition("/")
        short = detail.split(":", 1)[0]
        lines.append(f"{unit:<10} {total:>7}  {physical or '-':>13}  {state:<10} {seconds:>9}  {short}")
    checked = len(args.units)
    lines.append(f"{checked - failed_count(rows)} of {checked} checked units pass"
                 + (f", {len(args.not_routed)} not routed" if args.not_routed else ""))
    table = "\n".join(lines) + "\n"
    Path(args.out, "results.txt").write_text(table)
    print(table, end="")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", help="module to check")
    parser.add_argument("--netlist", help="netlist of the unit")
    parser.add_argument("--hints", help="stages folder of the synthesis run behind the netlist")
    parser.add_argument("--synth-netlist", help="netlist of that synthesis run, for a check in two steps")
    parser.add_argument("--out", required=True, help="build folder (of the unit, or of all units with --table)")
    parser.add_argument("--filelist", default="rtl/acf_rtl.f")
    parser.add_argument("--macro-ports", nargs="*", default=[], help="port-only declarations of the macros")
    parser.add_argument("--blackbox", nargs="*", default=[])
    parser.add_argument("--lib", nargs="*", default=[])
    parser.add_argument("--clock", nargs="*", default=["clk"])
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--wall", type=int, default=3600, help="wall budget of the check in seconds")
    parser.add_argument("--mem", type=int, default=10, help="memory budget of the check in GB")
    parser.add_argument("--table", nargs="*", dest="units", help="write the table of these units' results")
    parser.add_argument("--not-routed", nargs="*", default=[], help="units listed in the table as not routed")
    args = parser.parse_args()
    if args.units is not None:
        return write_table(args)
    if not args.unit or not args.netlist or not args.lib:
        parser.error("--unit, --netlist and --lib are required")
    return check_unit(args)


if __name__ == "__main__":
    sys.exit(main())
