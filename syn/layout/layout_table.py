#!/usr/bin/env python3
"""Collect the layout figures of every unit under build/pnr into one reStructuredText table."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
COLUMNS = (
    "Unit", "Stage", "Die (um)", "Cells", "Util. (%)",
    "Setup slow (ns)", "Hold slow (ns)", "Setup fast (ns)", "Hold fast (ns)",
    "Output hold slow (ns)", "Output hold fast (ns)",
    "Unrouted nets", "Router DRC", "Run time (min)", "Result",
)
FLOW_TIME = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")


class ReportError(Exception):
    pass


def read_checks(path):
    """Read the figures that the layout hook writes, one key and its values a line."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {"setup": {}, "hold": {}, "output_hold": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        key, values = fields[0], fields[1:]
        try:
            if key in ("setup_slack", "hold_slack") and len(values) == 2:
                figures[key.split("_")[0]][values[0]] = float(values[1])
            elif key in ("nets_routed", "nets_unrouted", "cells") and len(values) == 1:
                figures[key] = int(values[0])
            elif key in ("cell_area_um2", "core_area_um2", "utilization") and len(values) == 1:
                figures[key] = float(values[0])
            elif key == "die_um" and len(values) == 2:
                figures[key] = (float(values[0]), float(values[1]))
            elif key in ("design", "stage") and len(values) == 1:
                figures[key] = values[0]
            elif key == "output_hold_slack" and len(values) == 3:
                if values[0] in figures["output_hold"]:
                    raise ValueError
                figures["output_hold"][values[0]] = float(values[1])
            elif key == "unrouted" and len(values) == 1:
                continue
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot read '{line}'") from None
    needed = ("design", "stage", "nets_routed", "nets_unrouted", "cells", "cell_area_um2",
              "core_area_um2", "utilization", "die_um")
    missing = [key for key in needed if key not in figures]
    missing += [f"{kind}_slack {corner}" for kind in ("setup", "hold", "output_hold") for corner in CORNERS
                if corner not in figures[kind]]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return figures


def count_drc(reports, logs):
    """Violations in the router's last report, checked against the count in its metrics."""
    drc_report = reports / "5_route_drc.rpt"
    metrics_path = logs / "5_2_route.json"
    for path in (drc_report, metrics_path):
        if not path.is_file():
            raise ReportError(f"{path} is missing")
    listed = sum(1 for line in drc_report.read_text().splitlines()
                 if line.startswith("violation type:"))
    try:
        counted = int(json.loads(metrics_path.read_text())["detailedroute__route__drc_errors"])
    except (KeyError, ValueError, TypeError) as error:
        raise ReportError(f"{metrics_path}: no readable detailedroute__route__drc_errors ({error})") from None
    if listed != counted:
        raise ReportError(f"{drc_report} lists {listed} violations, the router's metrics {counted}")
    return counted


def run_minutes(logs):
    """Sum of the elapsed times that the flow prints at the end of every step's log."""
    total = 0.0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = FLOW_TIME.match(line)
            if match:
                hours, minutes, seconds = match.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                steps += 1
    if steps == 0:
        raise ReportError(f"no step in {logs} reports its elapsed time")
    return total / 60


def read_unit(build, platform, unit):
    work = build / unit
    reports = work / "reports" / platform / unit / "base"
    logs = work / "logs" / platform / unit / "base"
    stop_file = work / "logs" / "stop_at.txt"
    if not stop_file.is_file():
        raise ReportError(f"{stop_file} is missing, so the stage the run was meant to reach is unknown")
    stop_at = stop_file.read_text().strip()
    if stop_at == "finish":
        figures = read_checks(reports / "6_layout_checks.rpt")
        figures["drc"] = count_drc(reports, logs)
    elif stop_at == "grt":
        figures = read_checks(reports / "5_layout_checks.rpt")
        figures["drc"] = None
    else:
        raise ReportError(f"{unit} stopped at '{stop_at}', which leaves no timing at both corners")
    if figures["design"] != unit:
        raise ReportError(f"the reports of {unit} are for {figures['design']}")
    figures["minutes"] = run_minutes(logs)
    return figures


def row(unit, figures):
    slacks = [figures[kind][corner] for corner in CORNERS for kind in ("setup", "hold")]
    slacks += [figures["output_hold"][corner] for corner in CORNERS]
    met = min(slacks) >= 0
    if figures["drc"] is None:
        unrouted = drc = "not routed"
        result = "timing met" if met else "timing missed"
    else:
        unrouted = str(figures["nets_unrouted"])
        drc = str(figures["drc"])
        met = met and figures["nets_unrouted"] == 0 and figures["drc"] == 0
        result = "met" if met else "missed"
    width, height = figures["die_um"]
    cells = [unit, figures["stage"].replace("_", " "), f"{width:.0f} x {height:.0f}", str(figures["cells"]),
             f"{100 * figures['utilization']:.1f}"]
    cells += [f"{slack:.3f}" for slack in slacks]
    cells += [unrouted, drc, f"{figures['minutes']:.1f}", result]
    return cells, met


def format_table(rows):
    widths = [max(len(text) for text in column) for column in zip(COLUMNS, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(text.ljust(width) for text, width in zip(COLUMNS, widths)).rstrip(), rule]
    for cells in rows:
        lines.append("  ".join(text.ljust(width) for text, width in zip(cells, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="folder that holds one folder per unit")
    parser.add_argument("--platform", default="ihp-sg13g2")
    parser.add_argument("--units", nargs="+", help="units that must be present (default: every folder found)")
    args = parser.parse_args()

    if args.units:
        units = args.units
    else:
        units = sorted(path.name for path in args.build.glob("*") if path.is_dir())
        if not units:
            print(f"layout_table: no laid-out unit under {args.build}", file=sys.stderr)
            return 1

    rows = []
    missed = []
    errors = []
    for unit in units:
        if not (args.build / unit).is_dir():
            errors.append(f"{unit}: no folder {args.build / unit}")
            continue
        try:
            cells, met = row(unit, read_unit(args.build, args.platform, unit))
        except ReportError as error:
            errors.append(f"{unit}: {error}")
            continue
        rows.append(cells)
        if not met:
            missed.append(unit)

    if rows:
        print(format_table(rows))
    for error in errors:
        print(f"layout_table: {error}", file=sys.stderr)
    if errors:
        return 1
    if missed:
        print(f"layout_table: targets missed by {' '.join(missed)}", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
