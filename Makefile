# Acanthus-FEC build and test entry points. Tool commands live in tools/acf_tools.mk.

PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
SRAM_MODEL := rtl/mem/sim/RM_IHPSG13_2P_256x32_c2_bm_bist.sv

# Run times of a full regression, by which the test runners start the longest tests first
TEST_TIMES := dv/tests/run_times.txt

include tools/acf_tools.mk

.PHONY: all ci lint lint-verilator lint-slang test model-test model-check tables phi-tables fixed-point-study drift-study throughput \
        iterative-throughput lone-latency \
        mutants verilator-build verilator-run verilator-run-all verilator-test verilator-test-all verilator-units \
        coverage coverage-report coverage-rank formal clean

all: lint test elab

# Lint of the shipped build (design only) and of the simulation build (design with bound checkers)
lint: lint-verilator lint-slang

# The two Verilator runs take one core each and run side by side, each run's output kept together
.PHONY: lint-verilator-design lint-verilator-checkers

lint-verilator:
	@$(MAKE) --no-print-directory -j 2 --output-sync=target lint-verilator-design lint-verilator-checkers
	@echo "RESULT lint-verilator PASS"

lint-verilator-design:
	$(VERILATOR) --lint-only -Wall --top-module acf_top rtl/lint/waivers.vlt -F rtl/acf_rtl.f $(SRAM_MODEL)

lint-verilator-checkers:
	$(VERILATOR) --lint-only -Wall --top-module acf_top rtl/lint/waivers.vlt -F rtl/acf_sim.f

lint-slang:
	$(SLANG) --top acf_top -Wextra -Werror -F rtl/acf_rtl.f $(SRAM_MODEL)
	$(SLANG) --top acf_top -Wextra -Werror -F rtl/acf_sim.f
	@echo "RESULT lint-slang PASS"

# Reference model: its own tests, the code checks, the constant tables, the fixed-point study and the
# read-threshold drift study
model-test:
	$(PYTHON) -m pytest -q dv/model/tests

model-check:
	$(PYTHON) dv/model/check_codes.py
	$(PYTHON) dv/model/gen_tables.py --check
	$(PYTHON) dv/model/gen_phi_tables.py --check

tables:
	$(PYTHON) dv/model/gen_tables.py --out rtl/pkg/acf_code_tables_pkg.sv

phi-tables:
	$(PYTHON) dv/model/gen_phi_tables.py --out rtl/pkg/acf_phi_tables_pkg.sv

fixed-point-study:
	$(PYTHON) dv/model/fixed_point_study.py --out build/model/fixed_point.txt

drift-study:
	$(PYTHON) dv/model/drift_study.py --out build/model/drift_study.txt

test: model-test sim-test

# Hard-path throughput over 200 back-to-back (1023,813) jobs
throughput:
	$(MAKE) sim-test TESTS=top_throughput
	@grep -h "THROUGHPUT" build/test/top_throughput/sim.log

# Iterative path: cycles per (1023,813) codeword over back-to-back SOFT1 jobs at Kmax 5, with CONTEXTS
# at 3 and at 2, in min-sum and in table mode
ITERATIVE_TESTS := top_iterative_throughput top_iterative_throughput_two top_table_iterative_throughput \
  top_table_iterative_throughput_two

iterative-throughput:
	@$(MAKE) sim-test TESTS="$(ITERATIVE_TESTS)"; status=$$?; \
	  grep -h "ITERATIVE_THROUGHPUT" $(foreach test,$(ITERATIVE_TESTS),build/test/$(test)/sim.log); exit $$status

# Lone (1023,813) codeword, last input beat to completion, under each policy at Kmax 5 and 8, in
# min-sum and in table mode
LATENCY_TESTS := top_lone_latency top_table_lone_latency

lone-latency:
	@$(MAKE) sim-test TESTS="$(LATENCY_TESTS)"; status=$$?; \
	  grep -h "LONE_LATENCY" $(foreach test,$(LATENCY_TESTS),build/test/$(test)/sim.log); exit $$status

# Long random run over every scenario kind, outside the regression, for example
# make random-long SEED=7 JOBS=10000. A run longer than the testbench's tables is written in parts.
SEED ?= 1
JOBS ?= 4000

.PHONY: random-long
random-long:
	@RANDOM_LONG_SEED=$(SEED) RANDOM_LONG_JOBS=$(JOBS) $(PYTHON) tools/run_tests.py --list dv/tests/testlist.py \
	  --build build/random-long --timeout 10800; status=$$?; \
	  grep -h -E "^(RANDOM_MIX|COMPLETION|SOFT_ITERATIONS|CYCLES|TEST )" build/random-long/top_random_long/sim.log; \
	  exit $$status

# The top-level testbench also runs on Verilator. One build with line coverage serves both the Verilator
# tests and the coverage report. The model is compiled at -O1 because -Os spends minutes on its largest
# file once the points are in.
COVERAGE_BUILD := build/coverage
COVERAGE_JOBS ?= 0

verilator-build:
	@mkdir -p $(COVERAGE_BUILD)/obj
	$(VERILATOR) --binary --timing --assert --coverage-line --coverage-user -j 0 --top-module acf_tb -Mdir $(COVERAGE_BUILD)/obj \
	  -MAKEFLAGS "OPT_FAST=-O1" -F rtl/acf_sim.f -F dv/tb/acf_tb.f dv/tb/acf_tb_lint.vlt > $(COVERAGE_BUILD)/build.log 2>&1 || \
	  { tail -n 30 $(COVERAGE_BUILD)/build.log; echo "RESULT verilator-build FAIL"; exit 1; }
	@echo "RESULT verilator-build PASS"

# The top-level tests of VERILATOR_TESTS on that build, each leaving its coverage beside its log.
# CASES=build/test takes the cases that a simulator run of the same list writes, waiting up to
# CASES_WAIT seconds for those it has not finished. The unit benches that demand a checker cover
# property build and run there too. verilator-run-all runs every top-level test instead.
CASES_WAIT ?= 0
VERILATOR_TESTS := dv/coverage/verilator_tests.txt
VERILATOR_RUN = $(PYTHON) dv/tests/run_verilated.py --binary $(COVERAGE_BUILD)/obj/Vacf_tb \
  --build $(COVERAGE_BUILD)/test --coverage --jobs $(COVERAGE_JOBS) --order $(TEST_TIMES) \
  --units $(COVERAGE_BUILD)/units $(if $(CASES),--cases $(CASES) --cases-wait $(CASES_WAIT))

verilator-run:
	rm -rf $(COVERAGE_BUILD)/test
	$(VERILATOR_RUN) --select $(VERILATOR_TESTS)

verilator-run-all:
	rm -rf $(COVERAGE_BUILD)/test
	$(VERILATOR_RUN)

verilator-test: verilator-build
	@$(MAKE) --no-print-directory verilator-run

verilator-test-all: verilator-build
	@$(MAKE) --no-print-directory verilator-run-all

# Remakes VERILATOR_TESTS from a run of every top-level test, after a change to the RTL or to the
# tests. The list is kept as it was when a top-level test failed, since its points would be missing.
coverage-rank: verilator-build
	@$(MAKE) --no-print-directory verilator-run-all; status=$$?; \
	  $(PYTHON) dv/coverage/rank.py --tests $(COVERAGE_BUILD)/test --out $(VERILATOR_TESTS) || exit 1; exit $$status

# Those unit benches built ahead, beside the Verilator build, so that verilator-run finds them built
verilator-units:
	$(PYTHON) dv/tests/run_verilated.py --build $(COVERAGE_BUILD)/test --units $(COVERAGE_BUILD)/units --units-only \
	  --jobs $(COVERAGE_JOBS)

# Line and branch coverage of the RTL from the passing Verilator runs, and the cover points from
# those and from the simulator's run of the whole list in SIM_RESULTS, whose verdicts the report
# waits for up to SIM_WAIT seconds
SIM_RESULTS ?= build/test
SIM_WAIT ?= 0

coverage-report:
	$(PYTHON) dv/coverage/report.py --tests $(COVERAGE_BUILD)/test --out $(COVERAGE_BUILD) \
	  --sim-tests $(SIM_RESULTS) --sim-wait $(SIM_WAIT)

coverage: verilator-build
	-@$(MAKE) --no-print-directory verilator-run
	@$(MAKE) --no-print-directory coverage-report

# SymbiYosys proofs of job tracking and bank drain on the (63,45) code, and of the tracker's offset rules.
# A task gets an hour. The longest took 477 s in a CI run on our machine, and CI's own machine ran the
# proofs 2.4 times slower.
formal:
	$(PYTHON) formal/run_formal.py --build build/formal --timeout 3600 $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS))

# Planted one-line faults (deliberate test bugs), each applied to a copy of the tree. MUTANT_JOBS sets
# the rows run at once, and CLEAN_LOG names the output of a simulation run of the same list, whose
# verdicts then stand for the clean runs. CLEAN_WAIT gives that run, if still going, so many seconds
# to print them.
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build build/mutants \
	  $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS)) $(if $(CLEAN_LOG),--clean-log $(CLEAN_LOG)) \
	  $(if $(CLEAN_WAIT),--clean-wait $(CLEAN_WAIT))

ci:
	bash .ci/run

clean:
	rm -rf build
