# Acanthus-FEC build and test entry points. Tool commands live in tools/acf_tools.mk.

PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
SRAM_MODEL := rtl/mem/sim/RM_IHPSG13_2P_256x32_c2_bm_bist.sv

include tools/acf_tools.mk

.PHONY: all ci lint lint-verilator lint-slang test model-test model-check tables fixed-point-study throughput \
        iterative-throughput lone-latency \
        mutants verilator-build verilator-test coverage formal clean

all: lint test elab

# Lint of the shipped build (design only) and of the simulation build (design with bound checkers)
lint: lint-verilator lint-slang

lint-verilator:
	@mkdir -p build/lint
	$(VERILATOR) --lint-only -Wall --top-module acf_top rtl/lint/waivers.vlt -F rtl/acf_rtl.f $(SRAM_MODEL)
	$(VERILATOR) --lint-only -Wall --top-module acf_top rtl/lint/waivers.vlt -F rtl/acf_sim.f
	@echo "RESULT lint-verilator PASS"

lint-slang:
	$(SLANG) --top acf_top -Wextra -Werror -F rtl/acf_rtl.f $(SRAM_MODEL)
	$(SLANG) --top acf_top -Wextra -Werror -F rtl/acf_sim.f
	@echo "RESULT lint-slang PASS"

# Reference model: its own tests, the code checks, the constant table and the fixed-point study
model-test:
	$(PYTHON) -m pytest -q dv/model/tests

model-check:
	$(PYTHON) dv/model/check_codes.py

tables:
	$(PYTHON) dv/model/gen_tables.py --out rtl/pkg/acf_code_tables_pkg.sv

fixed-point-study:
	$(PYTHON) dv/model/fixed_point_study.py --out build/model/fixed_point.txt

test: model-test sim-test

# Hard-path throughput over 200 back-to-back (1023,813) jobs
throughput:
	$(MAKE) sim-test TESTS=top_throughput
	@grep -h "THROUGHPUT" build/test/top_throughput/sim.log

# Iterative path: cycles per (1023,813) codeword over back-to-back SOFT1 jobs at Kmax 5
iterative-throughput:
	@$(MAKE) sim-test TESTS=top_iterative_throughput; status=$$?; \
	  grep -h "ITERATIVE_THROUGHPUT" build/test/top_iterative_throughput/sim.log; exit $$status

# Lone (1023,813) codeword, last input beat to completion, under each policy at Kmax 5 and 8
lone-latency:
	@$(MAKE) sim-test TESTS=top_lone_latency; status=$$?; \
	  grep -h "LONE_LATENCY" build/test/top_lone_latency/sim.log; exit $$status

# Long random run over every scenario kind, outside the regression, for example
# make random-long SEED=7 JOBS=3500. The testbench holds at most 4,096 jobs.
SEED ?= 1
JOBS ?= 4000

.PHONY: random-long
random-long:
	@RANDOM_LONG_SEED=$(SEED) RANDOM_LONG_JOBS=$(JOBS) $(PYTHON) tools/run_tests.py --list dv/tests/testlist.py \
	  --build build/random-long --timeout 10800; status=$$?; \
	  grep -h -E "^(RANDOM_MIX|COMPLETION|SOFT_ITERATIONS|CYCLES|TEST )" build/random-long/top_random_long/sim.log; \
	  exit $$status

# The top-level testbench also runs on Verilator, which later gives line and branch coverage
VERILATOR_BUILD := build/verilator

verilator-build:
	@mkdir -p $(VERILATOR_BUILD)/obj
	$(VERILATOR) --binary --timing --assert -j 0 --top-module acf_tb -Mdir $(VERILATOR_BUILD)/obj \
	  -F rtl/acf_sim.f -F dv/tb/acf_tb.f dv/tb/acf_tb_lint.vlt > $(VERILATOR_BUILD).log 2>&1 || \
	  { tail -n 30 $(VERILATOR_BUILD).log; exit 1; }

verilator-test: verilator-build
	$(PYTHON) dv/tests/run_verilated.py --binary $(VERILATOR_BUILD)/obj/Vacf_tb --build $(VERILATOR_BUILD)/test

# Line and branch coverage of the RTL from every top-level test on a coverage build of the testbench.
# The model is compiled at -O1 because -Os spends minutes on its largest file once the points are in.
COVERAGE_BUILD := build/coverage
COVERAGE_JOBS ?= 0

coverage:
	@mkdir -p $(COVERAGE_BUILD)/obj
	$(VERILATOR) --binary --timing --assert --coverage-line -j 0 --top-module acf_tb -Mdir $(COVERAGE_BUILD)/obj \
	  -MAKEFLAGS "OPT_FAST=-O1" -F rtl/acf_sim.f -F dv/tb/acf_tb.f dv/tb/acf_tb_lint.vlt > $(COVERAGE_BUILD)/build.log 2>&1 || \
	  { tail -n 30 $(COVERAGE_BUILD)/build.log; echo "RESULT coverage FAIL"; exit 1; }
	rm -rf $(COVERAGE_BUILD)/test
	-$(PYTHON) dv/tests/run_verilated.py --binary $(COVERAGE_BUILD)/obj/Vacf_tb --build $(COVERAGE_BUILD)/test \
	  --coverage --jobs $(COVERAGE_JOBS)
	$(PYTHON) dv/coverage/report.py --tests $(COVERAGE_BUILD)/test --out $(COVERAGE_BUILD)

# SymbiYosys proofs of job tracking and bank drain on the (63,45) code
formal:
	$(PYTHON) formal/run_formal.py --build build/formal

# Planted one-line faults (deliberate test bugs), each applied to a copy of the tree
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build build/mutants

ci:
	bash .ci/run

clean:
	rm -rf build
