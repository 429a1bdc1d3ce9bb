# Layout of one unit or of every unit, under OpenROAD-flow-scripts with laypnr as its OpenROAD.
# The flow's settings are in syn/layout/config.mk, the constraints in syn/acf_top.sdc.


PNR_UNITS := acf_regs acf_jobq acf_soft acf_enc acf_syn acf_out acf_mlgd acf_line acf_bund acf_vnu acf_mem
PNR_CORES ?= 2
PNR_PLATFORM := ihp-sg13g2
PNR_CONFIG := $(CURDIR)/syn/layout/config.mk

# Stage the flow stops after: synth, floorplan, place, cts, grt, route or finish
PNR_STOP_AT ?= finish

PNR_WORK = $(CURDIR)/build/pnr/$(UNIT)
PNR_RESULTS = $(PNR_WORK)/results/$(PNR_PLATFORM)/$(UNIT)/base
PNR_NETLIST = $(PNR_WORK)/synth/$(UNIT).v

# The flow's own synthesis is skipped. The netlist and constraints are put where its first stage
# leaves them, and -o keeps make from rebuilding them on every call.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
  UNIT=$(UNIT) WORK_HOME=$(PNR_WORK) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
  OPENROAD_EXE=$(shell command -v $(PNR)) NUM_CORES=$(PNR_CORES) \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr-check-unit pnr-synth pnr-flow pnr-unit pnr pnr-report

# The layout needs the flow's folder, which the other targets do not
pnr-check-unit:
	@if [ -z "$(FLOW_HOME)" ]; then echo "FLOW_HOME must name the OpenROAD-flow-scripts flow folder"; exit 1; fi
	@if [ -z "$(UNIT)" ]; then echo "give the unit to lay out as UNIT=name"; exit 1; fi

# Synthesis into build/pnr/<unit>/synth
pnr-synth: pnr-check-unit
	rm -rf $(PNR_WORK)
	@mkdir -p $(PNR_WORK)/synth
	$(SYNTH) tools/acf_synth.tcl -out $(PNR_WORK)/synth -top $(UNIT) -sdc syn/acf_top.sdc \
	  -filelist $(UNIT_LIST) -macro $(SRAM_PORTS) -blackbox $(SRAM_MACRO) \
	  $(foreach lib,$(SLOW_LIBS),-lib $(lib)) $(foreach lef,$(TECH_LEFS),-lef $(lef)) \
	  -threads $(PNR_CORES) > $(PNR_WORK)/synth/synth.log 2>&1; status=$$?; \
	  grep -v "BASE-009" $(PNR_WORK)/synth/synth.log | tail -n 5; \
	  if [ $$status -ne 0 ]; then echo "RESULT pnr-synth $(UNIT) FAIL"; exit 1; fi

# Placement and routing of the netlist in build/pnr/<unit>/synth
pnr-flow: pnr-check-unit
	@test -f $(PNR_NETLIST) || { echo "no netlist $(PNR_NETLIST): run make pnr-synth UNIT=$(UNIT)"; exit 1; }
	@mkdir -p $(PNR_RESULTS) $(PNR_WORK)/logs
	cp -p $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp -p syn/acf_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	echo $(PNR_STOP_AT) > $(PNR_WORK)/logs/stop_at.txt
	start=$$(date +%s); \
	  $(PNR_FLOW) $(PNR_STOP_AT) > $(PNR_WORK)/logs/flow.log 2>&1; status=$$?; \
	  echo "elapsed_s $$(( $$(date +%s) - start ))" > $(PNR_WORK)/logs/elapsed.txt; \
	  tail -n 20 $(PNR_WORK)/logs/flow.log; \
	  if [ $$status -ne 0 ]; then echo "RESULT pnr-flow $(UNIT) FAIL"; exit 1; fi
	@echo "RESULT pnr-flow $(UNIT) PASS"

pnr-unit: pnr-synth
	$(MAKE) --no-print-directory pnr-flow UNIT=$(UNIT)

# Whole chip with its macros, through global route only, then its worst paths at each corner from
# the global routes. A congested global route still leaves its database, so it can be timed.
PNR_TOP_WORK = $(CURDIR)/build/pnr/acf_top
PNR_TOP_RESULTS = $(PNR_TOP_WORK)/results/$(PNR_PLATFORM)/acf_top/base

.PHONY: pnr-top
pnr-top:
	$(MAKE) --no-print-directory pnr-synth UNIT=acf_top
	$(MAKE) --no-print-directory pnr-flow UNIT=acf_top PNR_STOP_AT=grt GENERATE_ARTIFACTS_ON_FAILURE=1; \
	  echo $$? > $(PNR_TOP_WORK)/logs/flow_status.txt
	@test -f $(PNR_TOP_RESULTS)/5_1_grt.odb || { echo "RESULT pnr-top FAIL: no global route"; exit 1; }
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) UNIT=acf_top \
	  WORK_HOME=$(PNR_TOP_WORK) OPENROAD_EXE=$(shell command -v $(PNR)) NUM_CORES=$(PNR_CORES) \
	  run RUN_SCRIPT=$(CURDIR)/syn/layout/top_timing.tcl RUN_LOG_NAME_STEM=top_timing \
	  > $(PNR_TOP_WORK)/logs/top_timing.log 2>&1; status=$$?; \
	  grep -A 14 "worst endpoints" $(PNR_TOP_WORK)/logs/top_timing.log; \
	  if [ $$status -ne 0 ]; then echo "RESULT pnr-top FAIL"; exit 1; fi
	@awk '/^worst slack (max|min) / { seen++; if ($$4 < 0) late = 1 } \
	  END { exit !(seen == 2 && !late) }' $(PNR_TOP_WORK)/logs/top_timing.log \
	  || { echo "RESULT pnr-top FAIL: negative or missing worst slack"; exit 1; }
	@grep "^output hold slack " $(PNR_TOP_WORK)/logs/top_timing.log; \
	  awk '/^output hold slack / { seen++; if ($$5 == "none" || $$5 < 0) late = 1 } \
	  END { exit !(seen == 2 && !late) }' $(PNR_TOP_WORK)/logs/top_timing.log \
	  || { echo "RESULT pnr-top FAIL: negative or missing output hold slack"; exit 1; }
	@test "$$(cat $(PNR_TOP_WORK)/logs/flow_status.txt)" = 0 \
	  || { echo "RESULT pnr-top FAIL: the flow ended early, timing is of what it left"; exit 1; }
	@echo "RESULT pnr-top PASS"

# Every unit in turn, then the table. A failed unit does not stop the others.
pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-report PNR_REPORT_UNITS="$(PNR_UNITS)" || failed="$$failed report"; \
	if [ -n "$$failed" ]; then echo "RESULT pnr FAIL:$$failed"; exit 1; fi; \
	echo "RESULT pnr PASS"

# Table of every laid-out unit, or of the units in PNR_REPORT_UNITS, each of which must exist
PNR_REPORT_UNITS ?=
pnr-report:
	@mkdir -p build/pnr
	$(PYTHON) syn/layout/layout_table.py --build build/pnr --platform $(PNR_PLATFORM) \
	  $(if $(PNR_REPORT_UNITS),--units $(PNR_REPORT_UNITS)) > build/pnr/table.rst; status=$$?; \
	  cat build/pnr/table.rst; exit $$status
