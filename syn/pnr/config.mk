RFDR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
RFDR_UNIT ?= rfdr_fetch_dma
SRAM_HOME = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(RFDR_UNIT)
export DESIGN_NICKNAME = rfdr

export VERILOG_FILES = $(addprefix $(RFDR_ROOT)/,$(shell grep -v -e '^[-+]' -e '^ *$$' $(RFDR_ROOT)/rtl/rfdr.f))
export SDC_FILE = $(RFDR_ROOT)/syn/rfdr.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# the timing controls ignored are the default clocking blocks of the assertions
export SYNTH_SLANG_ARGS = --ignore-timing

# macros, read at every corner
export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_HOME)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_HOME)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_HOME)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_HOME)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_HOME)/lib/$(macro)_fast_1p32V_m55C.lib)
export CORNERS = slow fast

# floorplan
# the two-port macro is 703 um wide, more than the side of the square core that 30% gives the
# report unit, so that unit gets a sparser core
ifeq ($(RFDR_UNIT),rfdr_scan_report)
export CORE_UTILIZATION ?= 20
endif
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 20 20

# ports beside a macro
# A macro that lines a core edge leaves only its halo as a channel to the ports on that edge, and
# the report unit failed global routing with 375 of its 550 ports there. The macros of these units
# are therefore placed by hand along the core edges, and the pin placer keeps off every stretch of
# edge that a macro lines, up to the macro's far side and halo.
ifeq ($(RFDR_UNIT),rfdr_scan_report)
export MACRO_PLACEMENT_TCL = $(RFDR_ROOT)/syn/pnr/macros.tcl
export PLACE_PINS_ARGS = -exclude bottom:* -exclude left:0-200 -exclude right:0-200
endif
ifeq ($(RFDR_UNIT),rfdr_staging)
export MACRO_PLACEMENT_TCL = $(RFDR_ROOT)/syn/pnr/macros.tcl
export PLACE_PINS_ARGS = -exclude left:* -exclude bottom:* -exclude top:0-850
# The routability mode of global placement kept the staging unit's 6,000 cells in its inflation
# loop for over 50 minutes at a top-2% congestion estimate of 1.1, so the unit is placed without
# it and the global and detailed router decide whether it routes.
export GPL_ROUTABILITY_DRIVEN = 0
endif

export PDN_TCL = $(RFDR_ROOT)/syn/pnr/pdn.tcl

# timing repair
# global hold margins of 0.25 ns and more ran into the resizer's buffer limit, so the extra margin
# that the SRAM macros need is put on their clock pins alone
export HOLD_SLACK_MARGIN = 0.2
export PRE_CTS_TCL = $(RFDR_ROOT)/syn/pnr/hold.tcl
export SETUP_SLACK_MARGIN = 0.05
export TNS_END_PERCENT = 100

export NUM_CORES ?= 4
export POST_FINAL_REPORT_TCL = $(RFDR_ROOT)/syn/pnr/signoff.tcl
