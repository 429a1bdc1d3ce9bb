#!/usr/bin/env python3
"""Merge the Verilator coverage of the top-level tests and check it against the sign-off figures."""

import argparse
import importlib.util
import re
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
KINDS = ("line", "branch")

# Files measured: the design under rtl/, without the bound checkers and the SRAM simulation model
MEASURED = re.compile(r"^rtl/")
NOT_MEASURED = re.compile(r"^rtl/(chk|mem/sim)/")

# Outcome bins that the testbench prints at the end of every run, and the bins that must be seen
OUTCOME_LINES = ("COMPLETIONS", "COMPLETION_STAGES", "SOFT_ITERATIONS")

# Script steps of the case files that lead to the END mask
STEP_NEXT_PART = 0x20
STEP_END = 0xFF

# Checker cover points that only a unit bench reaches, the bench that demands each, and why the top
# level never reaches it
UNIT_ONLY_COVERS = {
    "spec_error_dropped": ("unit_jobq", "at the top level the bit phase's verdict always comes before the first "
                                        "report of the speculative line phase after it, so its errors reach the "
                                        "tail record instead of the hold"),
    "stale_flag_dropped": ("unit_jobq", "at the top level a restart waits until its old attempt's reports have "
                                        "drained, so no report names an old attempt"),
    "c_table_clamp": ("unit_vnu_table", "only a working LLR that changes between two taps of one line phase gives a "
                                        "line an S below its bit's own phi, and the one test that makes such a "
                                        "change, table_parity_between_taps, does not reach it"),
}

# Points of a phase right behind another with no idle cycle, of another context or of the other algorithm. A
# top-level test must reach them, and the unit benches that start such phases demand them as well, so each is
# checked in both places.
UNIT_ALSO_COVERS = {
    "acf_mem_rings_chk.c_back_to_back": ("unit_line",),
    "c_back_to_back_context": ("unit_line",),
    "c_back_to_back_code": ("unit_line",),
    "c_line_back_to_back": ("unit_core",),
    "c_bit_back_to_back": ("unit_core",),
    "c_back_to_back_job": ("unit_vnu", "unit_core"),
    "c_back_to_back_scale": ("unit_vnu", "unit_core"),
    "c_vnu_pack_next_job": ("unit_mem",),
    "acf_syn_chk.c_back_to_back": ("unit_syn",),
    "c_line_table_after_minsum": ("unit_line",),
    "c_line_minsum_after_table": ("unit_line",),
    "c_table_after_minsum": ("unit_vnu_table", "unit_vnu_table_seed2"),
    "c_minsum_after_table": ("unit_vnu_table", "unit_vnu_table_seed2"),
}

OUTCOME_BINS = (
    [("COMPLETIONS", status) for status in ("OK", "UNCORRECTABLE", "PROFILE_ERROR", "FRAMING_ERROR", "INVALID",
                                            "ABORTED", "STATE_ERROR")]
    + [("COMPLETION_STAGES", stage) for stage in ("HARD", "SOFT1", "SOFT3")]
    + [("SOFT_ITERATIONS", str(count)) for count in range(9)]
)


class Failure(Exception):
    pass


def relative(path):
    file = Path(path)
    if file.is_absolute():
        try:
            return file.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            return file.as_posix()
    return file.as_posix()


# Coverage data
def read_points_text(text, where="coverage data"):
    points = []
    for number, line in enumerate(text.splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise Failure(f"{where}:{number}: line not understood")
        fields = {}
        for pair in match.group(1).split("\x01"):
            if pair:
                key, _, value = pair.partition("\x02")
                fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise Failure(f"{where}:{number}: point without '{key}'")
        fields["f"] = relative(fields["f"])
        points.append((fields, int(match.group(2))))
    return points


def read_points(path):
    """Points of a Verilator coverage file as (fields, count)."""
    return read_points_text(path.read_text(errors="replace"), str(path))


def write_points(path, points):
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
            out.write(f"C '{key}' {count}\n")


def source_points(points):
    """Design points merged over instances and parameter sets: a point of the source is reached
    when any instance of its module reaches it."""
    merged = {}
    for fields, count in points:
        if fields["t"] not in KINDS or not MEASURED.match(fields["f"]) or NOT_MEASURED.match(fields["f"]):
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n"), fields["t"], fields.get("o"))
        if key in merged:
            merged[key][1] += count
        else:
            kept = dict(fields)
            kept["page"] = re.sub(r"__\w+$", "", kept.get("page", ""))
            kept.pop("h", None)
            merged[key] = [kept, count]
    return [tuple(point) for _, point in sorted(merged.items())]


# Exclusions
class Exclusion:
    def __init__(self, where, file, text, arms, reason, lines):
        self.where = where
        self.file = file
        self.text = text
        self.arms = arms
        self.reason = reason
        self.lines = lines
        self.used = 0

    def covers(self, fields):
        if fields["f"] != self.file or int(fields["l"]) not in self.lines:
            return False
        return bool({"all", "function"} & self.arms) or fields["t"] in self.arms or fields.get("o") in self.arms


def read_exclusions(path):
    """One exclusion a line: file | text of the point's line | arms | reason. The arms are point
    kinds (line, branch), Verilator's point names (if, else, cond_then, cond_else, case, block,
    elsif), all, or function for every point from that line to its endfunction."""
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        where = f"{path.name}:{number}"
        parts = [part.strip() for part in text.split(" | ")]
        if len(parts) != 4 or not all(parts):
            raise Failure(f"{where}: an exclusion needs file, text, arms and reason")
        file, match, arms, reason = parts
        arms = set(arms.split(","))
        source = ROOT / file
        if not source.exists():
            raise Failure(f"{where}: no file {file}")
        lines = source.read_text().splitlines()
        found = [index for index, line in enumerate(lines, 1) if match in line]
        if len(found) != 1:
            raise Failure(f"{where}: '{match}' is on {len(found)} lines of {file}, it must name one")
        first = last = found[0]
        if "function" in arms:
            ends = [index for index in range(first + 1, len(lines) + 1)
                    if lines[index - 1].strip().startswith("endfunction")]
            if not ends:
                raise Failure(f"{where}: no endfunction after line {first} of {file}")
            last = ends[0]
        exclusions.append(Exclusion(where, file, match, arms, reason, range(first, last + 1)))
    return exclusions


# Cover points
def load_list(path):
    """The test list module, whose CHECKER_COVER entries are what each run was handed."""
    spec = importlib.util.spec_from_file_location("testlist", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def scoreboard_points(sources):
    """Cover bits of the END step by name: COVER_ localparams of the scoreboard, and the COVER_
    constants of the model for bits that the model's outcomes set."""
    points = {}
    for path in sources:
        text = path.read_text()
        for name, bit in re.findall(r"localparam\s+int\s+COVER_(\w+)\s*=\s*(\d+)\s*;", text):
            points[int(bit)] = name
        for name, bit in re.findall(r"^COVER_(\w+)\s*=\s*1\s*<<\s*(\d+)\s*$", text, re.MULTILINE):
            points[int(bit)] = name
    if not points:
        raise Failure("no COVER_ points in " + ", ".join(relative(path) for path in sources))
    return points


def end_mask(run):
    """Mask of the END step in the run's script, which the testbench fails on when unmet. A run
    that took the simulator run's cases names their folder in its log. A case in parts has its
    END step in the last part, which we reach through the NEXT_PART steps."""
    case = run
    log = run / "run.log"
    if not (case / "script.txt").exists() and log.exists():
        shared = re.search(r"^# cases from (\S+)$", log.read_text(errors="replace"), re.MULTILINE)
        if shared:
            case = Path(shared.group(1))
    script = case / "script.txt"
    if not script.exists():
        return 0
    seen = set()
    while True:
        seen.add(script)
        following = None
        for line in script.read_text().splitlines():
            words = line.split()
            if len(words) < 2:
                continue
            code = int(words[0], 16)
            if code == STEP_END:
                return int(words[1], 16)
            if code == STEP_NEXT_PART:
                following = case / f"part{int(words[1], 16)}" / "script.txt"
                break
        if following is None:
            return 0
        if following in seen or not following.exists():
            raise Failure(f"{relative(script)}: NEXT_PART names a missing or earlier part ({relative(following)})")
        script = following


def checker_hits(log_text):
    """Hit counts of the bound checkers' cover points, from the CHECKER_COVER lines of a run."""
    hits = {}
    for line in log_text.splitlines():
        words = line.split()
        if words and words[0] == "CHECKER_COVER":
            for word in words[1:]:
                name, _, value = word.partition("=")
                if not name or not value.isdigit():
                    raise Failure(f"checker cover line not understood: {line}")
                hits[name] = hits.get(name, 0) + int(value)
    return hits


def sva_hits(path):
    """Hit counts of the bound checkers' cover properties in one run's coverage file, by checker,
    label and instance. Verilator merges the instances of a generate loop into one point, but a
    checker bound to several units keeps one point per unit."""
    hits = {}
    for line in path.read_text(errors="replace").splitlines():
        if "t\x02user" not in line:
            continue
        for fields, count in read_points_text(line):
            # A unit bench's build names its files from the bench's folder
            file = re.sub(r"^(\.\./)+", "", fields["f"])
            if file.startswith("rtl/chk/"):
                key = (Path(file).stem, fields.get("o", ""), fields.get("h", ""))
                hits[key] = hits.get(key, 0) + count
    return hits


def property_names(keys):
    """Name of each cover property as a test demands it: the label, or checker.label where the
    label occurs in more than one checker."""
    checkers = defaultdict(set)
    for checker, label, _ in keys:
        checkers[label].add(checker)
    return {key: key[1] if len(checkers[key[1]]) == 1 else f"{key[0]}.{key[1]}" for key in keys}


def run_outcomes(log_text):
    bins = {}
    for line in log_text.splitlines():
        words = line.split()
        if words and words[0] in OUTCOME_LINES:
            for word in words[1:]:
                key, _, value = word.partition("=" if "=" in word else ":")
                if not value.isdigit():
                    raise Failure(f"outcome line not understood: {line}")
                bins[(words[0], key)] = int(value)
    return bins


# Simulator runs
SIM_LOG = "sim.log"
SIM_VERDICT = "verdict.txt"


class SimulatorRuns:
    """The simulator's run of the test list: one folder per test with its log, its cases and the
    verdict that the runner writes once the whole run has ended."""

    def __init__(self, folder, tests, wait):
        self.folder = Path(folder) if folder else None
        self.tests = tests
        self.passed = set()
        self.failed = {}
        self.missing = []
        if self.folder is None:
            self.missing = [test["name"] for test in tests]
            return
        deadline = time.monotonic() + wait
        while self._unfinished() and time.monotonic() < deadline:
            time.sleep(10)
        for test in tests:
            name = test["name"]
            verdict = self.folder / name / SIM_VERDICT
            log = self.folder / name / SIM_LOG
            if not verdict.exists() or not log.exists():
                self.missing.append(name)
                continue
            text = verdict.read_text().strip()
            marker = f"TEST PASSED {test.get('marker', name)}"
            if text == "PASS" and marker in log.read_text(errors="replace"):
                self.passed.add(name)
            else:
                self.failed[name] = text if text != "PASS" else f"no '{marker}' line"

    def _unfinished(self):
        return any(not (self.folder / test["name"] / SIM_VERDICT).exists() for test in self.tests)

    def log_text(self, name):
        return (self.folder / name / SIM_LOG).read_text(errors="replace")

    def end_mask(self, name):
        return end_mask(self.folder / name)


def credits(simulator, verilator):
    """Where a point was credited, for the report's cover lines."""
    places = [f"{tool}: {', '.join(sorted(runs))}" for tool, runs in (("simulator", simulator),
                                                                       ("Verilator", verilator)) if runs]
    return "credited in " + "; ".join(places) if places else "credited nowhere"


# Report
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{percent(hit, total):6.2f}% {hit:>5}/{total:<5}"


def unit_of(file):
    parts = file.split("/")
    return parts[1] if len(parts) > 2 else file


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", default="build/coverage/test", help="folder with one folder per test run")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--list", default="dv/tests/testlist.py",
                        help="test list whose CHECKER_COVER entries name the checker points each test must reach")
    parser.add_argument("--cover-names", nargs="+",
                        default=["dv/tb/acf_tb_scoreboard.sv", "dv/model/acftxn/parity.py"],
                        help="files that name the cover bits of the END step")
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--sim-tests", help="folder of the simulator's run of the test list, with each test's "
                                            "sim.log and verdict.txt")
    parser.add_argument("--sim-wait", type=int, default=0,
                        help="seconds to wait for that run to write the verdicts it has not written yet")
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    failures = []
    test_list = load_list(ROOT / args.list)

    # The simulator's verdicts. Its runs credit the END step's bits, the job tracking points and the
    # outcome bins, which both simulators print. A test of the list without a result may demand any
    # of them, so it fails the step.
    sim = SimulatorRuns(args.sim_tests, test_list.TESTS, args.sim_wait)
    print(f"simulator runs: {len(test_list.TESTS)} listed, passed: {len(sim.passed)}, failed: {len(sim.failed)}, "
          f"without a result: {len(sim.missing)}")
    for name, reason in sorted(sim.failed.items()):
        print(f"not credited: {name} (simulator: {reason})")
    if sim.missing:
        shown = ", ".join(sim.missing[:10]) + (f" and {len(sim.missing) - 10} more" if len(sim.missing) > 10 else "")
        failures.append(f"no simulator result of {len(sim.missing)} tests of the list "
                        f"({args.sim_tests or 'no --sim-tests given'}): {shown}")
    sim_hits = {}
    for name in sim.passed:
        hits = checker_hits(sim.log_text(name))
        sim_hits[name] = {point: count for point, count in hits.items() if not point.split(".")[-1].startswith("c_")}

    # Runs: only a passing run that left its coverage file is credited
    tests = Path(args.tests)
    runs = sorted(path for path in tests.iterdir() if (path / "run.log").exists()) if tests.is_dir() else []
    if not runs:
        raise Failure(f"no test runs in {args.tests}")
    passed = {run.name for run in runs if (run / "coverage.dat").exists()
              and "TEST PASSED" in (run / "run.log").read_text(errors="replace")}
    # Line and branch points come from the top-level runs, cover properties also from the unit benches
    data = [run / "coverage.dat" for run in runs if run.name in passed and not run.name.startswith("unit_")]
    print(f"Verilator runs: {len(runs)}, credited: {len(passed)}, of which top-level: {len(data)}")
    for run in runs:
        if run.name not in passed:
            print(f"not credited: {run.name} (failed, or run without coverage)")
    if not data:
        raise Failure("no coverage data")

    merged = out / "merged.dat"
    subprocess.run([args.tool, "--write", str(merged), *map(str, data)], check=True, stdout=subprocess.DEVNULL)

    # Design points, with the exclusions taken off
    exclusions = read_exclusions(ROOT / args.exclusions)
    design = []
    excluded = []
    for fields, count in source_points(read_points(merged)):
        rule = next((rule for rule in exclusions if rule.covers(fields)), None)
        if rule:
            rule.used += 1
            excluded.append((fields, count, rule))
        else:
            design.append((fields, count))
    if not design:
        raise Failure("no design points in the coverage data")
    write_points(out / "design.dat", design)
    for rule in exclusions:
        if not rule.used:
            failures.append(f"{rule.where}: exclusion matches no point ({rule.file}: {rule.text})")
    for fields, count, rule in excluded:
        if count:
            failures.append(f"{rule.where}: excluded point was reached {count} times "
                            f"({fields['f']}:{fields['l']} {fields.get('o', '')})")

    # Figures per unit and per file
    totals = defaultdict(lambda: [0, 0])
    for fields, count in design:
        for scope in ("design", "unit:" + unit_of(fields["f"]), "file:" + fields["f"]):
            entry = totals[(scope, fields["t"])]
            entry[0] += count > 0
            entry[1] += 1

    def row(scope, label):
        line = totals[(scope, "line")]
        branch = totals[(scope, "branch")]
        return f"{label:<36} {figure(*line)}  {figure(*branch)}"

    header = f"{'':<36} {'line points':<20}  {'branch points':<20}"
    units = sorted({scope[5:] for scope, _ in totals if scope.startswith("unit:")})
    files = sorted({scope[5:] for scope, _ in totals if scope.startswith("file:")})
    report = [header] + [row("unit:" + unit, "rtl/" + unit) for unit in units] + [row("design", "design")]
    detail = [header] + [row("file:" + file, file) for file in files]
    pointless = sorted(relative(path) for path in (ROOT / "rtl").rglob("*.sv")
                       if not NOT_MEASURED.match(relative(path)) and relative(path) not in files
                       and all(relative(path) != fields["f"] for fields, _, _ in excluded))
    detail += [f"{file:<36} no points" for file in pointless]
    print("\n".join(report))
    print(f"RTL files without points (packages, interfaces, wiring): {len(pointless)}")
    (out / "files.txt").write_text("\n".join(detail) + "\n")

    # Unreached points, with their source line, for closing the gap
    sources = {}
    unreached = []
    for fields, count in sorted(design, key=lambda point: (point[0]["f"], int(point[0]["l"]))):
        if count:
            continue
        if fields["f"] not in sources:
            sources[fields["f"]] = (ROOT / fields["f"]).read_text(errors="replace").splitlines()
        text = sources[fields["f"]][int(fields["l"]) - 1].strip()
        unreached.append(f"{fields['f']}:{fields['l']} {fields['t']} {fields.get('o', '')}  {text}")
    (out / "unreached.txt").write_text("\n".join(unreached) + "\n")
    (out / "excluded.txt").write_text("".join(
        f"{fields['f']}:{fields['l']} {fields['t']} {fields.get('o', '')} ({rule.where})  {rule.reason}\n"
        for fields, _, rule in excluded))
    print(f"excluded points: {len(excluded)} by {len(exclusions)} exclusions; "
          f"unreached points: {len(unreached)} (list in {out / 'unreached.txt'})")
    subprocess.run([args.tool, "--annotate", str(out / "annotated"), "--annotate-all", "--annotate-min", "1",
                    "--annotate-points", str(out / "design.dat")],
                   check=True, stdout=subprocess.DEVNULL, cwd=ROOT)

    # The totals must agree with the coverage tool's own summary of the same points
    summary = subprocess.run([args.tool, "--report", "summary", str(out / "design.dat")], check=True,
                             capture_output=True, text=True).stdout
    for kind in KINDS:
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", summary, re.MULTILINE)
        if not match:
            raise Failure(f"no {kind} figure in the summary of {args.tool}")
        if (int(match.group(1)), int(match.group(2))) != tuple(totals[("design", kind)]):
            raise Failure(f"{kind} points {match.group(1)}/{match.group(2)} in the summary of {args.tool} "
                          f"differ from the count here")

    for kind in KINDS:
        hit, total = totals[("design", kind)]
        if percent(hit, total) < args.target:
            failures.append(f"{kind} coverage {percent(hit, total):.2f}% is below {args.target:g}%")

    # Cover bits of the END step: each demanded by some run's script and reached by a passing one,
    # whose END step fails the run when a demanded bit was not hit
    names = scoreboard_points([ROOT / source for source in args.cover_names])
    masks = {run.name: end_mask(run) for run in runs}
    sim_masks = {name: sim.end_mask(name) for name in sim.passed | set(sim.failed)}
    for bit, name in sorted(names.items()):
        by_verilator = sorted(run for run, mask in masks.items() if mask >> bit & 1 and run in passed)
        by_sim = sorted(run for run, mask in sim_masks.items() if mask >> bit & 1 and run in sim.passed)
        demanding = sorted({run for source in (masks, sim_masks) for run, mask in source.items() if mask >> bit & 1})
        state = "hit" if by_sim or by_verilator else "MISSED"
        print(f"cover {name:<24} {state:<7} demanded by {', '.join(demanding) or 'no test'}, "
              f"{credits(by_sim, by_verilator)}")
        if state != "hit":
            unknown = [run for run in sim.missing if run not in masks]
            if unknown:
                failures.append(f"cover point {name} is not reached by a passing test that demands it, and the "
                                f"END steps of {', '.join(unknown[:10])} are unknown, since they left no simulator "
                                f"result")
            else:
                failures.append(f"cover point {name} is not reached by a passing test that demands it")

    # Cover points of the bound checkers: those of the job tracking checkers from the CHECKER_COVER
    # lines of the runs, and the cover properties of the others from each run's coverage file. Each
    # must be named in the CHECKER_COVER entry of some test and reached in a passing run of such a test.
    checker_demands = defaultdict(list)
    for test, listed in test_list.CHECKER_COVER.items():
        for name in listed.split(","):
            checker_demands[name].append(f"top_{test}")
    unit_demands = {}
    for test in test_list.TESTS:
        for plusarg in test.get("plusargs", []):
            if test.get("group") == "unit" and plusarg.startswith("+CHECKER_COVER="):
                unit_demands[test["name"]] = set(plusarg.partition("=")[2].split(","))
    property_runs = {run.name: sva_hits(run / "coverage.dat") for run in runs if run.name in passed}
    property_name = property_names(set().union(*property_runs.values()))
    if not property_name:
        failures.append("the coverage files hold no cover property of the bound checkers "
                        "(the testbench must be built with --coverage-user)")
    instances = defaultdict(set)
    for run, hits in property_runs.items():
        if not run.startswith("unit_"):
            for key in hits:
                instances[property_name[key]].add(key[2])
    ambiguous = {key[1] for key, name in property_name.items() if name != key[1]}

    # Per run: the jobq checker's points by name, and the instances of each cover property reached
    run_hits = {}
    for run in runs:
        log_text = (run / "run.log").read_text(errors="replace")
        hits = {name: {"": count} for name, count in checker_hits(log_text).items()}
        for key, count in property_runs.get(run.name, {}).items():
            hits.setdefault(property_name[key], {})[key[2]] = count
        run_hits[run.name] = hits
    for name in set().union(*run_hits.values()) - set(instances):
        instances[name] = {""}

    measured = set(property_name.values())

    def unit_check(name, bench):
        """State of a point in the unit bench that demands it, where it was credited, and the failure, if
        any. A job tracking point is credited from a passing run of the bench in either simulator, whose
        checker fails the run on a missed demand. A cover property must be reached in every instance that
        the bench binds, in its passing run here."""
        places = run_hits.get(bench, {}).get(name, {}) if bench in passed else {}
        if name in measured:
            state = "unit" if places and all(places.values()) else "MISSED"
            where = credits([], [bench] if state == "unit" else [])
        else:
            by_sim = [bench] if sim_hits.get(bench, {}).get(name, 0) > 0 else []
            by_verilator = [bench] if any(places.values()) else []
            state = "unit" if by_sim or by_verilator else "MISSED"
            where = credits(by_sim, by_verilator)
        if name not in unit_demands.get(bench, set()):
            return state, where, f"checker cover point {name} is listed as reached by {bench}, whose entry in " \
                                 f"the test list does not demand it"
        if name in measured and bench not in passed:
            return state, where, f"checker cover point {name} is listed as reached by {bench}, which has no " \
                                 f"passing Verilator run here"
        if state != "unit" and name in measured:
            return state, where, f"checker cover point {name} is not reached in every instance by {bench}, " \
                                 f"which demands it"
        if state != "unit":
            result = "no result" if bench in sim.missing else sim.failed.get(bench, "passed without reaching it")
            return state, where, f"checker cover point {name} is listed as reached by {bench}, which has no " \
                                 f"passing run that reached it (simulator: {result})"
        return state, where, None

    for name in sorted(set(instances) | set(checker_demands) | set(UNIT_ALSO_COVERS)):
        if name in UNIT_ONLY_COVERS:
            bench, reason = UNIT_ONLY_COVERS[name]
            state, where, failure = unit_check(name, bench)
            print(f"cover {name:<24} {state:<7} demanded by {bench}: {reason} (checker), {where}")
            if failure:
                failures.append(failure)
            continue
        for bench in UNIT_ALSO_COVERS.get(name, ()):
            state, where, failure = unit_check(name, bench)
            shown = "hit" if state == "unit" else state
            print(f"cover {name:<24} {shown:<7} demanded by {bench} (checker, unit bench), {where}")
            if failure:
                failures.append(failure)
        demanding = sorted(checker_demands.get(name, []))
        if name in ambiguous:
            failures.append(f"checker cover point {name} is demanded by {', '.join(demanding)} but names points "
                            f"of several checkers, so it must be named as checker.{name}")
            continue
        reached = [run for run in demanding if run in passed
                   and any(count > 0 for count in run_hits.get(run, {}).get(name, {}).values())]
        by_sim = [] if name in measured else [run for run in demanding if sim_hits.get(run, {}).get(name, 0) > 0]
        # A point of a checker bound to several units counts once every unit's instance is reached
        places = {place for run in reached for place, count in run_hits[run][name].items() if count > 0}
        if by_sim:
            places.add("")
        missing = instances.get(name, {""}) - places
        others = sum(any(count > 0 for count in run_hits[run].get(name, {}).values()) for run in passed)
        others_sim = sum(hits.get(name, 0) > 0 for hits in sim_hits.values())
        state = "hit" if (reached or by_sim) and not missing else "MISSED"
        print(f"cover {name:<24} {state:<7} demanded by {', '.join(demanding) or 'no test'}, "
              f"reached in {others_sim} simulator and {others} Verilator runs (checker), {credits(by_sim, reached)}")
        if not reached and not by_sim:
            unknown = [run for run in demanding if run in sim.missing and run not in passed]
            if unknown:
                failures.append(f"checker cover point {name} is not reached by a passing test that demands it, "
                                f"and {', '.join(unknown)} left no simulator result")
            else:
                failures.append(f"checker cover point {name} is not reached by a passing test that demands it")
        elif missing:
            failures.append(f"checker cover point {name} is not reached in {', '.join(sorted(missing))} "
                            f"by a passing test that demands it")

    # Outcome bins of the completion port over every passing run of either simulator
    outcomes = {"simulator": defaultdict(int), "Verilator": defaultdict(int)}
    for run in runs:
        if run.name in passed:
            for key, value in run_outcomes((run / "run.log").read_text(errors="replace")).items():
                outcomes["Verilator"][key] += value
    for name in sim.passed:
        for key, value in run_outcomes(sim.log_text(name)).items():
            outcomes["simulator"][key] += value
    for key in OUTCOME_BINS:
        if all(key not in bins for bins in outcomes.values()):
            failures.append(f"no run printed the outcome bin {key[0]} {key[1]}")
        elif not any(bins.get(key) for bins in outcomes.values()):
            failures.append(f"outcome bin {key[0]} {key[1]} was never seen")
    for tool, bins in outcomes.items():
        print(f"outcomes in the {tool} " + " ".join(f"{line}.{name}={bins.get((line, name), 0)}"
                                                    for line, name in OUTCOME_BINS))

    for failure in failures:
        print(f"coverage: {failure}")
    line = totals[("design", "line")]
    branch = totals[("design", "branch")]
    print(f"COVERAGE line={percent(*line):.2f}% branch={percent(*branch):.2f}%")
    print(f"RESULT coverage {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError, subprocess.CalledProcessError) as error:
        print(f"coverage: {error}")
        print("RESULT coverage FAIL")
        sys.exit(1)
