#!/usr/bin/env python3
"""Condenses the synthesis reports of one run into summary.txt."""

import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"{path} is empty")
    return text


def find(pattern, text, source):
    match = re.search(pattern, text, re.MULTILINE)
    if match is None:
        raise ReportError(f"{source}: no line matches {pattern!r}")
    return match


def parse_log(text):
    note = find(r"^Note: \[FLOW-040\] (.*)$", text, "synth.log").group(1)
    figures = find(r"^(\d+) cells, (\d+) of them registers, area ([\d.]+)", note, "FLOW-040 note")
    met = re.search(r"is met with ([\d.]+) ns to spare", note)
    missed = re.search(r"is missed by ([\d.]+) ns", note)
    if met:
        slack = float(met.group(1))
    elif missed:
        slack = -float(missed.group(1))
    else:
        raise ReportError(f"FLOW-040 note gives no slack: {note}")
    period = find(r"the clock of ([\d.]+) ns", note, "FLOW-040 note")
    latest = find(r"^Note: \[FLOW-046\] the latest path runs from (\S+) to (\S+?);", text,
                  "synth.log")
    warnings = re.findall(r"^Warning: \[([A-Z]+-\d+)\]", text, re.MULTILINE)
    return {
        "cells": int(figures.group(1)),
        "registers": int(figures.group(2)),
        "area": float(figures.group(3)),
        "slack": slack,
        "period": float(period.group(1)),
        "latest_start": latest.group(1),
        "latest_end": latest.group(2),
        "warnings": warnings,
    }


def parse_estimate(text):
    # Only the top module's section: kept submodules follow with paths against their own port budgets
    sections = re.split(r"^(?=Module \S+: period)", text, flags=re.MULTILINE)
    sections = [section for section in sections if section.startswith("Module ")]
    if not sections:
        raise ReportError("estimate.txt: no module section")
    paths = re.findall(r"^Path from (\S+) to (\S+?): .*slack (-?[\d.]+)$", sections[0], re.MULTILINE)
    if not paths:
        raise ReportError("estimate.txt: no path with a slack")
    start, end, slack = min(paths, key=lambda path: float(path[2]))
    return {"start": start, "end": end, "slack": float(slack)}


def parse_results(text):
    return {
        "cells": int(find(r"^cells (\d+)$", text, "results.txt").group(1)),
        "registers": int(find(r"^registers (\d+)$", text, "results.txt").group(1)),
        "area": float(find(r"^area ([\d.]+)$", text, "results.txt").group(1)),
        "wns": float(find(r"^worst slack (-?[\d.]+)$", text, "results.txt").group(1)),
        "tns": float(find(r"^total negative slack (-?[\d.]+)$", text, "results.txt").group(1)),
    }


def parse_critical_path(text):
    end = find(r"^Endpoint (\S+), slack (-?[\d.]+)$", text, "critical_path.txt")
    start = find(r"^Startpoint (\S+),", text, "critical_path.txt")
    levels = len(re.findall(r"^\s+[\d.]+\s+[\d.]+ [v^]\s", text, re.MULTILINE))
    if levels == 0:
        raise ReportError("critical_path.txt: no cell on the path")
    return {"start": start.group(1), "end": end.group(1), "slack": float(end.group(2)),
            "levels": levels}


def parse_cells(text):
    top = find(r"^=== (\S+) ===$", text, "cells.txt")
    total = find(r"^\s+(\d+)\s+([\d.]+) cells$", text, "cells.txt")
    macros = re.findall(r"^\s+(\d+)\s+([\d.]+)\s+(RM_\S+)$", text, re.MULTILINE)
    return {
        "top": top.group(1),
        "cells": int(total.group(1)),
        "area": float(total.group(2)),
        "macro_cells": sum(int(count) for count, _, _ in macros),
        "macro_area": sum(float(area) for _, area, _ in macros),
        "macro_types": sorted({name for _, _, name in macros}),
    }


def parse_counts(text):
    return {
        "flops": int(find(r"^flops (\d+)$", text, "counts.txt").group(1)),
        "macros": int(find(r"^macros (\d+)$", text, "counts.txt").group(1)),
        "macro_names": re.findall(r"^macro (\S+) (\S+)$", text, re.MULTILINE),
    }


def parse_design_rules(text):
    rules = {}
    for kind in ("max_slew", "max_capacitance", "max_fanout"):
        rules[kind] = int(find(rf"^{kind}: (\d+) nets are over the limit$", text,
                               "design_rules.txt").group(1))
    return rules


def parse_unit_worst(text):
    # Worst endpoint of each top-level instance (or port), among endpoints within half a period
    worst = {}
    for end, slack, start in re.findall(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$", text, re.MULTILINE):
        unit = end.split(".")[0] if end.startswith("u_") else "ports"
        if unit not in worst or float(slack) < worst[unit][0]:
            worst[unit] = (float(slack), start, end)
    if not worst:
        raise ReportError("endpoints_by_unit.txt: no endpoint")
    return sorted(worst.items(), key=lambda item: item[1][0])


def parse_memories(text):
    return [line for line in text.splitlines() if line and not line.startswith("#")]


def parse_self_check(text):
    return find(r"^self-check (\w+)$", text, "self_check.txt").group(1)


def summarize(folder):
    log = parse_log(read(folder, "synth.log"))
    estimate = parse_estimate(read(folder, "estimate.txt"))
    results = parse_results(read(folder, "results.txt"))
    path = parse_critical_path(read(folder, "critical_path.txt"))
    cells = parse_cells(read(folder, "cells.txt"))
    counts = parse_counts(read(folder, "counts.txt"))
    rules = parse_design_rules(read(folder, "design_rules.txt"))
    memories = parse_memories(read(folder, "memories.txt"))
    unit_worst = parse_unit_worst(read(folder, "endpoints_by_unit.txt"))
    self_check = parse_self_check(read(folder, "self_check.txt"))

    # The reports must agree on what they share
    if (log["cells"], results["cells"]) != (cells["cells"], cells["cells"]):
        raise ReportError(f"cell counts differ: note {log['cells']}, results {results['cells']}, "
                          f"usage {cells['cells']}")
    if counts["flops"] != results["registers"]:
        raise ReportError(f"flip-flop counts differ: netlist {counts['flops']}, results "
                          f"{results['registers']}")
    if counts["macros"] != cells["macro_cells"]:
        raise ReportError(f"macro counts differ: netlist {counts['macros']}, usage "
                          f"{cells['macro_cells']}")
    if abs(log["slack"] - estimate["slack"]) > 0.01:
        raise ReportError(f"estimated slack differs: note {log['slack']}, report {estimate['slack']}")

    lines = [
        f"Synthesis of {cells['top']} at a clock period of {log['period']:.2f} ns",
        "",
        f"cells (with macros)          {cells['cells']}",
        f"area (um2)                   {cells['area']:.0f}",
        f"standard-cell area (um2)     {cells['area'] - cells['macro_area']:.0f}",
        f"macro area (um2)             {cells['macro_area']:.0f}",
        f"macros                       {counts['macros']} ({', '.join(cells['macro_types'])})",
        f"flip-flops                   {counts['flops']}",
        f"memories built from flops    {len(memories)}",
        "",
        "Setup, by the estimate of the layout (wires, clock tree, port buffers)",
        f"  worst slack (ns)           {log['slack']:.3f}",
        f"  from                       {estimate['start']}",
        f"  to                         {estimate['end']}",
        "Setup, by ideal clocks and fan-out wires before repair",
        f"  worst slack (ns)           {path['slack']:.3f}",
        f"  total negative slack (ns)  {results['tns']:.3f}",
        f"  from                       {path['start']}",
        f"  to                         {path['end']}",
        f"  cells on the path          {path['levels']}",
        "Hold                         not timed in synthesis",
        "",
        "Nets over the library limits (before layout buffering)",
        f"  max_slew {rules['max_slew']}, max_capacitance {rules['max_capacitance']}, "
        f"max_fanout {rules['max_fanout']}",
        f"self-check                   {self_check}",
        f"warnings                     {len(log['warnings'])} "
        f"({', '.join(sorted(set(log['warnings']))) or 'none'})",
    ]
    lines.append("Worst endpoint per unit, ideal clocks (units with a slack under half a period)")
    for unit, (slack, start, end) in unit_worst:
        lines.append(f"  {unit:<10} {slack:7.3f}  {start} -> {end}")
    for line in memories:
        lines.append(f"memory: {line}")
    for name, kind in counts["macro_names"]:
        lines.append(f"macro: {name} ({kind})")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path, help="build folder of the synthesis run")
    parser.add_argument("--out", type=Path, help="summary file (default: FOLDER/summary.txt)")
    args = parser.parse_args()
    out = args.out or args.folder / "summary.txt"
    try:
        summary = summarize(args.folder)
    except (ReportError, ValueError) as error:
        out.unlink(missing_ok=True)
        print(f"synth_summary: {error}", file=sys.stderr)
        return 1
    out.write_text(summary)
    print(summary, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
