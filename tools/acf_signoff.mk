# Sign-off checks on netlists: equivalence of the routed units and gate-level simulation of the
# synthesized top. None of them runs in CI.

UNITS := acf_regs acf_jobq acf_soft acf_enc acf_syn acf_mlgd acf_out acf_line acf_bund acf_vnu acf_mem

# Equivalence of each routed unit with its RTL. The macro is a black box in both designs, with
# its ports from the reference, so its Liberty file is left out: the checker refuses a box that
# shadows a library cell.
EQUIV_BUILD := build/equiv
EQUIV_WALL ?= 3600
EQUIV_MEM ?= 10
EQUIV_THREADS ?= 2
routed_netlist = build/pnr/$(1)/results/ihp-sg13g2/$(1)/base/6_final.v
EQUIV_NETLIST = $(call routed_netlist,$(UNIT))
EQUIV_HINTS = build/pnr/$(UNIT)/synth/stages
EQUIV_SYNTH = build/pnr/$(UNIT)/synth/$(UNIT).v
ROUTED_UNITS = $(foreach unit,$(UNITS),$(if $(wildcard $(call routed_netlist,$(unit))),$(unit)))
EQUIV_UNITS ?= $(ROUTED_UNITS)

EQUIV_COMMAND = $(PYTHON) tools/acf_equiv.py --filelist rtl/acf_rtl.f --macro-ports $(SRAM_PORTS) \
  --blackbox $(SRAM_MACRO) --lib $(filter-out $(SRAM_DIR)/%,$(SLOW_LIBS)) --clock clk \
  --threads $(EQUIV_THREADS) --wall $(EQUIV_WALL) --mem $(EQUIV_MEM)

.PHONY: equiv equiv-unit
equiv-unit:
	@if [ -z "$(UNIT)" ]; then echo "give the unit as UNIT=name"; exit 1; fi
	$(EQUIV_COMMAND) --unit $(UNIT) --netlist $(EQUIV_NETLIST) --hints $(EQUIV_HINTS) \
	  --synth-netlist $(EQUIV_SYNTH) --out $(EQUIV_BUILD)/$(UNIT)

# Every routed unit, or the units named in EQUIV_UNITS, one at a time
equiv:
	@if [ -z "$(strip $(EQUIV_UNITS))" ]; then echo "no routed unit to check"; echo "RESULT equiv FAIL"; exit 1; fi
	@for unit in $(EQUIV_UNITS); do \
	  $(EQUIV_COMMAND) --unit $$unit --netlist $(call routed_netlist,$$unit) \
	    --hints build/pnr/$$unit/synth/stages --synth-netlist build/pnr/$$unit/synth/$$unit.v \
	    --out $(EQUIV_BUILD)/$$unit; \
	done; \
	$(PYTHON) tools/acf_equiv.py --out $(EQUIV_BUILD) --table $(EQUIV_UNITS) \
	  --not-routed $(filter-out $(EQUIV_UNITS) $(ROUTED_UNITS),$(UNITS)) && echo "RESULT equiv PASS" || \
	  { echo "RESULT equiv FAIL"; exit 1; }

# Gate-level simulation of the synthesized top: two tests, and the start from X
GATE_BUILD := build/gate
GATE_NETLIST ?= $(SYNTH_BUILD)/acf_top.v
GATE_TESTS ?= hard_decode_1023 awgn_short
GATE_X_TEST ?= hard_decode_63 table_short
GATE_X_IDLE ?= 2000
GATE_COMMAND = $(PYTHON) tools/run_gate.py --netlist $(GATE_NETLIST) --cells $(STDCELL_DIR)/verilog \
  --sram-model $(SRAM_MODEL) --build $(GATE_BUILD)

.PHONY: gate-test gate-x
gate-test:
	$(GATE_COMMAND) --tests $(GATE_TESTS)

gate-x:
	$(GATE_COMMAND) --x-check $(GATE_X_TEST) --idle $(GATE_X_IDLE)
