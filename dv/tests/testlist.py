"""Simulation test list: unit benches and top-level tests, each with a fixed seed."""

import ast
import os
from pathlib import Path

PY = "python3"


def unit(name, bench, top, marker, seed=1, vectors=None, out="{build}", extra=()):
    test = {
        "name": name,
        "group": "unit",
        "lists": [f"dv/unit/{bench}/{bench}_tb.f"],
        "top": top,
        "seed": seed,
        "marker": marker,
        "plusargs": list(extra),
        "gen": [],
    }
    if vectors:
        test["gen"].append(f"{PY} dv/unit/{bench}/gen_vectors.py --out {out} --seed {seed}")
        test["plusargs"] += [f"+{key}={{build}}/{value}" for key, value in vectors.items()]
    return test


def top(name, seed=1, two_state=False, label=None):
    test = {
        "name": f"top_{label or name}" + ("_random_start" if two_state else ""),
        "group": "top",
        "top": "acf_tb",
        "seed": seed,
        "marker": name,
        "plusargs": [f"+TEST={name}", "+CASES={build}"],
        "gen": [f"{PY} dv/tests/gen_cases.py --test {name} --seed {seed} --out {{build}}"],
    }
    if name in CHECKER_COVER:
        test["plusargs"].append(f"+CHECKER_COVER={CHECKER_COVER[name]}")
    if two_state:
        test["two_state"] = "acf_top"
    return test


TOP_TESTS = [
    "encode_roundtrip",
    "hard_decode_63",
    "hard_decode_255",
    "hard_decode_1023",
    "hard_exhaustive_63",
    "max_shortening_parity",
    "framing_tlast",
    "framing_passes",
    "framing_stray",
    "framing_tag_reuse",
    "framing_stale_idle",
    "framing_stale_open",
    "framing_lost_runs",
    "framing_lost_flight",
    "framing_stray_idle",
    "framing_random_loss",
    "framing_held_cases",
    "invalid_commands",
    "tag_reuse_cycle",
    "abort_sweep_ok",
    "abort_sweep_invalid",
    "abort_sweep_uncorrectable",
    "abort_sweep_framing",
    "profile_same_cycle",
    "profile_second_commit",
    "profile_registers",
    "profile_parity",
    "profile_bank_select",
    "profile_flip_access",
    "profile_reset_access",
    "mixed_traffic",
    "reset_traffic",
    "throughput",
    "counters_irq",
    "commit_traffic",
    "status_register",
    "drop_count",
    "awgn_63",
    "awgn_255_first_half",
    "awgn_255_second_half",
    "awgn_1023_first_half",
    "awgn_1023_second_half",
    "iterative_throughput",
    "iterative_throughput_two",
    "lone_latency",
    "soft_parity",
    "soft_mixed_codes",
]



def dict_literal(path, name):
    """Keys and literal values (None for others) of the dict named name at the top level of a
    Python file, from a dict display or from name["key"] = value lines, read without running it."""
    found = {}
    if not path.exists():
        return found
    for node in ast.parse(path.read_text()).body:
        if not isinstance(node, ast.Assign):
            continue
        for target in node.targets:
            if isinstance(target, ast.Name) and target.id == name and isinstance(node.value, ast.Dict):
                pairs = zip(node.value.keys, node.value.values)
            elif isinstance(target, ast.Subscript) and getattr(target.value, "id", None) == name:
                pairs = [(target.slice, node.value)]
            else:
                continue
            for key, value in pairs:
                try:
                    found[ast.literal_eval(key)] = ast.literal_eval(value)
                except ValueError:
                    found[ast.literal_eval(key)] = None
    return found


# Share of the random run's profiles that select table mode
RANDOM_TABLE_SHARE = 0.5


def random_run(seed, jobs, part_jobs=0):
    """The random run of random_cases.py, which takes its length as a job count."""
    test = top("random_long", seed)
    test["gen"] = [f"{PY} dv/tests/random_cases.py --test random_long --seed {seed} --jobs {jobs} "
                   f"--part-jobs {part_jobs} --table-share {RANDOM_TABLE_SHARE} --out {{build}}"]
    return test


# Tests of corner_cases.py, named by its CASES dict, with seeds from its SEEDS dict
CORNER_FILE = Path(__file__).resolve().parent / "corner_cases.py"
CORNER_TESTS = list(dict_literal(CORNER_FILE, "CASES"))

# Tests of parity_cases.py, state parity and restarts of the iterative path
PARITY_FILE = Path(__file__).resolve().parent / "parity_cases.py"
PARITY_TESTS = list(dict_literal(PARITY_FILE, "CASES"))

# Tests of context_cases.py, the three codeword contexts of the iterative path
CONTEXT_FILE = Path(__file__).resolve().parent / "context_cases.py"
CONTEXT_TESTS = list(dict_literal(CONTEXT_FILE, "CASES"))

# Tests of tracking_cases.py, read-threshold tracking
TRACKING_FILE = Path(__file__).resolve().parent / "tracking_cases.py"
TRACKING_TESTS = list(dict_literal(TRACKING_FILE, "CASES"))

# Tests of coverage_cases.py, which reach design behaviour that the other tests leave out
COVERAGE_FILE = Path(__file__).resolve().parent / "coverage_cases.py"
COVERAGE_TESTS = list(dict_literal(COVERAGE_FILE, "CASES"))

# Tests of table_cases.py, the table-based decoder and both algorithms side by side
TABLE_FILE = Path(__file__).resolve().parent / "table_cases.py"
TABLE_TESTS = list(dict_literal(TABLE_FILE, "CASES"))

# Seeds other than 1, ours and those of the case files
SEEDS = {}
SEEDS.update(dict_literal(CORNER_FILE, "SEEDS"))
SEEDS.update(dict_literal(COVERAGE_FILE, "SEEDS"))
SEEDS.update(dict_literal(PARITY_FILE, "SEEDS"))
SEEDS.update(dict_literal(CONTEXT_FILE, "SEEDS"))
SEEDS.update(dict_literal(TRACKING_FILE, "SEEDS"))
SEEDS.update(dict_literal(TABLE_FILE, "SEEDS"))

# Cover points of the bound checkers that a test must reach, from gen_cases.py and the same six files
GEN_FILE = Path(__file__).resolve().parent / "gen_cases.py"
CHECKER_COVER = dict_literal(GEN_FILE, "CHECKER_COVER")
CHECKER_COVER.update(dict_literal(CORNER_FILE, "CHECKER_COVER"))
CHECKER_COVER.update(dict_literal(COVERAGE_FILE, "CHECKER_COVER"))
CHECKER_COVER.update(dict_literal(PARITY_FILE, "CHECKER_COVER"))
CHECKER_COVER.update(dict_literal(CONTEXT_FILE, "CHECKER_COVER"))
CHECKER_COVER.update(dict_literal(TRACKING_FILE, "CHECKER_COVER"))
CHECKER_COVER.update(dict_literal(TABLE_FILE, "CHECKER_COVER"))

# Checker points of a line phase and of a bit phase of each algorithm starting right behind a phase of
# the other one, in the units and in the ring issuers. They join the demands of the interleaved
# table-mode tests.
ALGORITHM_SWITCH_COVER = {
    "line phase in table mode right behind a min-sum line phase":
        "c_line_table_after_minsum,c_bund_line_table_after_minsum",
    "line phase in min-sum right behind a table-mode line phase":
        "c_line_minsum_after_table,c_bund_line_minsum_after_table",
    "bit phase in table mode right behind a min-sum bit phase": "c_bund_bit_table_after_minsum,c_table_after_minsum",
    "bit phase in min-sum right behind a table-mode bit phase": "c_bund_bit_minsum_after_table,c_minsum_after_table",
    "phase start of the other algorithm taken in the issue_last cycle": "c_algorithm_switch,algorithm_switch_no_gap",
}
for _name in ("table_contexts_two", "table_contexts_three"):
    _points = [CHECKER_COVER[_name]] + [point for point in ALGORITHM_SWITCH_COVER.values() if point]
    CHECKER_COVER[_name] = ",".join(_points)

# Runs that start the design from a random two-state value in every register
RANDOM_START_TESTS = ["mixed_traffic", "reset_traffic", "framing_passes", "profile_second_commit", "framing_stray_idle"]

GENERATED_TESTS = (TOP_TESTS + CORNER_TESTS + COVERAGE_TESTS + PARITY_TESTS + CONTEXT_TESTS + TRACKING_TESTS +
                   TABLE_TESTS)
TESTS = [top(name, SEEDS.get(name, 1)) for name in GENERATED_TESTS] + [
    top(name, seed=2, two_state=True) for name in RANDOM_START_TESTS
] + [
    # Table-mode soft traffic of both algorithms from a random state
    top("table_mixed_traffic", seed=2, two_state=True, label="table"),
    # Parts of about 250 jobs, so that every run loads later parts into the testbench's tables
    random_run(seed=1, jobs=500, part_jobs=250),
    unit("unit_regs", "regs", "acf_regs_tb", "acf_regs"),
    # The scoreboard's own tracker against hand-worked completions and writes
    dict(unit("unit_tb_tracker", "tb", "acf_tb_tracker_test", "tracker"), lists=["dv/tb/acf_tb_tracker_test.f"]),
    # The held speculative error and the stale flag are driven by the unit bench, because the top
    # level never produces them (see the coverage notes)
    unit("unit_jobq", "jobq", "jobq_tb", "jobq_tb",
         extra=["+CHECKER_COVER=spec_error_dropped,stale_flag_dropped,restart_taken,abort_meets_error,"
                "line_pick_plain,line_pick_speculative,bind_freed_context,three_iterating,"
                "line_start_draining,bit_start_draining,release_parked,bind_contexts_lowered,"
                "bind_contexts_raised,line_start_no_gap,bit_start_no_gap,line_start_table,table_restart,"
                "algorithm_switch_no_gap"]),
    # The ingress bench holds beats with no job dispatched, behind runs of lost passes, and drops beats with no job
    unit("unit_soft", "soft", "soft_tb", "soft_tb", vectors={"load_vectors": "load_vectors.txt"},
         extra=["+CHECKER_COVER=c_held_queue_empty,c_close_behind_far,c_stray_no_job"]),
    unit("unit_soft_seed2", "soft", "soft_tb", "soft_tb", seed=2, vectors={"load_vectors": "load_vectors.txt"}),
    unit("unit_soft_seed4", "soft", "soft_tb", "soft_tb", seed=4, vectors={"load_vectors": "load_vectors.txt"}),
    # These benches start a phase right behind another with no idle cycle, as the top level does whenever a
    # context is ready, and demand the checker points of it along with the top-level tests
    unit("unit_mem", "mem", "mem_tb", "mem_tb", vectors={"load_vectors": "load_vectors.txt"},
         extra=["+CHECKER_COVER=c_vnu_pack_next_job"]),
    unit("unit_rings", "rings", "rings_tb", "rings"),
    unit("unit_line", "line", "line_tb", "line", vectors={"vectors": "vectors.txt"},
         extra=["+CHECKER_COVER=acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,c_back_to_back_code,"
                "c_line_table_after_minsum,c_line_minsum_after_table"]),
    unit("unit_vnu", "vnu", "vnu_tb", "vnu", vectors={"vectors": "vectors.txt"}, out="{build}/vectors.txt",
         extra=["+CHECKER_COVER=c_back_to_back_job,c_back_to_back_scale"]),
    # The bit update alone, driven with both algorithms' inputs, so that table mode is tested
    # ahead of the bundle unit's, and with own phi values that no line phase could produce
    *[dict(unit(name, "vnu", "vnu_table_tb", "vnu_table", seed=seed,
                extra=["+CHECKER_COVER=c_table_after_minsum,c_minsum_after_table,c_table_clamp",
                       "+vectors={build}/vectors.txt"]),
           lists=["dv/unit/vnu/vnu_table_tb.f"],
           gen=[f"{PY} dv/unit/vnu/gen_table_vectors.py --out {{build}}/vectors.txt --seed {seed}"])
      for name, seed in (("unit_vnu_table", 1), ("unit_vnu_table_seed2", 2))],
    unit("unit_core", "core", "core_tb", "core", vectors={"vectors": "core_vectors.txt"},
         extra=["+CHECKER_COVER=c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,c_back_to_back_scale"]),
    unit("unit_out", "out", "acf_out_tb", "out"),
    unit("unit_track", "track", "track_tb", "track",
         extra=["+CHECKER_COVER=c_step_up,c_step_down,c_clamp_high,c_clamp_low,c_bound_lowered_clamp,"
                "c_stale_dropped,c_write_meets_update,c_limit_zero"]),
    unit("unit_mlgd", "mlgd", "acf_mlgd_tb", "mlgd",
         vectors={"vectors": "vectors.txt", "throughput": "throughput.txt"}),
    unit("unit_enc", "enc", "enc_tb", "enc_tb", vectors={"vectors": "vectors.txt"}, out="{build}/vectors.txt"),
    unit("unit_syn", "syn", "syn_tb", "syn_tb", vectors={"vectors": "vectors.txt"}, out="{build}/vectors.txt",
         extra=["+CHECKER_COVER=acf_syn_chk.c_back_to_back"]),
]

# make random-long sets these, and the list then holds that long run alone
if os.environ.get("RANDOM_LONG_JOBS"):
    TESTS = [random_run(int(os.environ.get("RANDOM_LONG_SEED", "1")), int(os.environ["RANDOM_LONG_JOBS"]))]
