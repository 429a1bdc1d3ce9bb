"""Simulation test list: unit benches and top-level tests, each with a fixed seed."""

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


def top(name, seed=1, two_state=False):
    test = {
        "name": f"top_{name}" + ("_random_start" if two_state else ""),
        "group": "top",
        "top": "acf_tb",
        "seed": seed,
        "marker": name,
        "plusargs": [f"+TEST={name}", "+CASES={build}"],
        "gen": [f"{PY} dv/tests/gen_cases.py --test {name} --seed {seed} --out {{build}}"],
    }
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
    "invalid_commands",
    "tag_reuse_cycle",
    "abort_sweep",
    "profile_same_cycle",
    "profile_second_commit",
    "profile_registers",
    "profile_parity",
    "profile_bank_select",
    "mixed_traffic",
    "reset_traffic",
    "throughput",
    "counters_irq",
    "commit_traffic",
    "status_register",
    "drop_count",
]

# Runs that start the design from a random two-state value in every register
RANDOM_START_TESTS = ["mixed_traffic", "reset_traffic", "framing_passes", "profile_second_commit"]

TESTS = [top(name) for name in TOP_TESTS] + [top(name, seed=2, two_state=True) for name in RANDOM_START_TESTS] + [
    unit("unit_regs", "regs", "acf_regs_tb", "acf_regs"),
    unit("unit_jobq", "jobq", "jobq_tb", "jobq_tb"),
    unit("unit_soft", "soft", "soft_tb", "soft_tb"),
    unit("unit_out", "out", "acf_out_tb", "out"),
    unit("unit_mlgd", "mlgd", "acf_mlgd_tb", "mlgd",
         vectors={"vectors": "vectors.txt", "throughput": "throughput.txt"}),
    unit("unit_enc", "enc", "enc_tb", "enc_tb", vectors={"vectors": "vectors.txt"}, out="{build}/vectors.txt"),
    unit("unit_syn", "syn", "syn_tb", "syn_tb", vectors={"vectors": "vectors.txt"}, out="{build}/vectors.txt"),
]
