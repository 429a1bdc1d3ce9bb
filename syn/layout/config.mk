# Layout of one unit or of the whole chip, for example UNIT=acf_enc

LAYOUT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_DIR := $(abspath $(LAYOUT_DIR)/../..)

UNIT ?= acf_top
export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Netlist and constraints
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/synth/$(UNIT).v
export SDC_FILE = $(PROJECT_DIR)/syn/acf_top.sdc

# Corners and repair
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05
export TNS_END_PERCENT = 100

# Figures for the layout table
export POST_GLOBAL_ROUTE_TCL = $(PROJECT_DIR)/syn/layout/layout_checks.tcl
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/layout/layout_checks.tcl

# Decap cells are left out because they break rule M1.b in the PDK's sign-off DRC.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Core utilisation in percent by unit
UTILIZATION_acf_regs = 45
UTILIZATION_acf_jobq = 45
UTILIZATION_acf_soft = 45
UTILIZATION_acf_enc = 45
UTILIZATION_acf_syn = 45
UTILIZATION_acf_out = 45
UTILIZATION_acf_mlgd = 45
UTILIZATION_acf_line = 45
UTILIZATION_acf_bund = 22
UTILIZATION_acf_vnu = 45
UTILIZATION_acf_top = 40

export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(UNIT)),45)
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY_LB_ADDON = 0.15

# Pins of the bundle and bit update units
# Their tap and super value ports come to 22,500 and 12,800 pins, more than one layer a side
# holds, so they take two layers a side. They keep to every second track, because pins on every
# track leave the router too little room at the die edge. The bundle unit gets a larger die for
# its pins.
ifneq ($(filter $(UNIT),acf_bund acf_vnu),)
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
endif

# ---------------------------------------------------------------------------
# Units with SRAM macros (acf_mem and acf_top)
# ---------------------------------------------------------------------------
SRAM_MACRO = RM_IHPSG13_2P_256x32_c2_bm_bist
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

ifneq ($(filter $(UNIT),acf_mem acf_top),)
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM_MACRO).lef
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM_MACRO)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM_MACRO).gds
export MACRO_PLACE_HALO = 20 20
export MACRO_PLACEMENT_TCL = $(PROJECT_DIR)/syn/layout/macro_placement.tcl
export PDN_TCL = $(PROJECT_DIR)/syn/layout/pdn_macros.tcl
endif

# acf_mem alone has about 19,000 pins. Its die is set by hand with the macros inside the core, and the
# pins may sit one track apart, so that they spread over every edge. The third context's rings took
# its synthesized area from 7.1 to 8.9 mm2 and the wider line message took it on to 10.5 mm2, and
# each time the die grew by the same ratio in area.
ifeq ($(UNIT),acf_mem)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 4240 4240
export CORE_AREA = 25 25 4215 4215
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
# ---------------------------------------------------------------------------
