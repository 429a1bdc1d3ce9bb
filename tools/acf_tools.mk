# Tool commands for simulation, synthesis, layout and equivalence. The Makefile includes this file.

SIM ?= poppy
SYNTH ?= gatesyn
PNR ?= laypnr
EQUIV ?= eqcheck

ifndef PDK_ROOT
$(error PDK_ROOT must name the folder that holds ihp-sg13g2)
endif
STDCELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACRO := RM_IHPSG13_2P_256x32_c2_bm_bist
SLOW_LIBS := $(STDCELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(SRAM_DIR)/lib/$(SRAM_MACRO)_slow_1p08V_125C.lib
TECH_LEFS := $(STDCELL_DIR)/lef/sg13g2_tech.lef $(STDCELL_DIR)/lef/sg13g2_stdcell.lef $(SRAM_DIR)/lef/$(SRAM_MACRO).lef

SYNTH_BUILD := build/synth

# Simulation tests, SIM_JOBS of them at once (one per CPU by default). FIRST_TESTS start ahead of
# the rest.
.PHONY: sim-test
# A test gets SIM_TIMEOUT seconds of wall time. The longest took 968 s in a CI run on our loaded 8-core
# machine, and the testbench's cycle watchdog ends a hung run, so the limit only has to stay clear of
# a slower or busier machine.
SIM_TIMEOUT ?= 7200

sim-test:
	$(PYTHON) tools/run_tests.py --list dv/tests/testlist.py --build build/test $(if $(TESTS),--only $(TESTS)) \
	  $(if $(GROUP),--group $(GROUP)) $(if $(SIM_JOBS),--jobs $(SIM_JOBS)) --order $(TEST_TIMES) \
	  $(if $(FIRST_TESTS),--first $(FIRST_TESTS)) --timeout $(SIM_TIMEOUT)

# Elaboration check: no latch, loop, undriven or multiply driven net. The SRAM macro is declared
# by its ports only and stays a black box.
SRAM_PORTS := syn/macros/$(SRAM_MACRO).sv

.PHONY: elab
elab:
	@mkdir -p build/elab
	$(SYNTH) lint --top acf_top --rules chip --no-latches --ours $(SRAM_PORTS) --empty-blackboxes \
	  --blackbox $(SRAM_MACRO) -F rtl/acf_rtl.f > build/elab/lint.log 2>&1; status=$$?; \
	  tail -n 20 build/elab/lint.log; \
	  if [ $$status -eq 0 ]; then echo "RESULT elab PASS"; else echo "RESULT elab FAIL"; exit 1; fi

# Synthesis of the whole design at the slow corner, 80 MHz
SYNTH_THREADS ?= 8

.PHONY: synth
synth:
	rm -rf $(SYNTH_BUILD)
	@mkdir -p $(SYNTH_BUILD)
	$(SYNTH) tools/acf_synth.tcl -out $(SYNTH_BUILD) -top acf_top -sdc syn/acf_top.sdc \
	  -filelist rtl/acf_rtl.f -macro $(SRAM_PORTS) -blackbox $(SRAM_MACRO) \
	  $(foreach lib,$(SLOW_LIBS),-lib $(lib)) $(foreach lef,$(TECH_LEFS),-lef $(lef)) \
	  -threads $(SYNTH_THREADS) > $(SYNTH_BUILD)/synth.log 2>&1; status=$$?; \
	  grep -v "BASE-009" $(SYNTH_BUILD)/synth.log | tail -n 20; \
	  if [ $$status -ne 0 ]; then echo "RESULT synth FAIL"; exit 1; fi
	$(PYTHON) tools/synth_summary.py $(SYNTH_BUILD)
	@echo "RESULT synth PASS"

# Synthesis of one unit alone, with the same script and constraints, for example
# make synth-unit UNIT=acf_line. UNIT_LIST may name a smaller file list that holds the unit.
UNIT_LIST ?= rtl/acf_rtl.f
UNIT_BUILD = build/synth-unit/$(UNIT)

.PHONY: synth-unit
synth-unit:
	@if [ -z "$(UNIT)" ]; then echo "give the module to synthesize as UNIT=name"; exit 1; fi
	rm -rf $(UNIT_BUILD)
	@mkdir -p $(UNIT_BUILD)
	$(SYNTH) tools/acf_synth.tcl -out $(UNIT_BUILD) -top $(UNIT) -sdc syn/acf_top.sdc \
	  -filelist $(UNIT_LIST) -macro $(SRAM_PORTS) -blackbox $(SRAM_MACRO) \
	  $(foreach lib,$(SLOW_LIBS),-lib $(lib)) $(foreach lef,$(TECH_LEFS),-lef $(lef)) \
	  -threads $(SYNTH_THREADS) > $(UNIT_BUILD)/synth.log 2>&1; status=$$?; \
	  grep -v "BASE-009" $(UNIT_BUILD)/synth.log | tail -n 20; \
	  if [ $$status -ne 0 ]; then echo "RESULT synth-unit $(UNIT) FAIL"; exit 1; fi
	$(PYTHON) tools/synth_summary.py $(UNIT_BUILD)
	@echo "RESULT synth-unit $(UNIT) PASS"

# Layout
include tools/acf_pnr.mk

include tools/acf_signoff.mk
