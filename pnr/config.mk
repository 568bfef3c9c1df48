# layout of one unit from its synthesized netlist, both named by the caller (UNIT, NETLIST)
PROJECT_DIR := $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(NETLIST)
export SYNTH_NETLIST_FILES = $(NETLIST)
export SDC_FILE = $(PROJECT_DIR)/syn/ykp.sdc

# slow corner at 1.08 V and 125 C, fast corner at 1.32 V with the standard cells at -40 C and the
# SRAM macros at -55 C (the only fast characterization of the macros)
export CORNERS = slow fast

# SRAM macros behind the RAM wrappers
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist \
              RM_IHPSG13_2P_512x32_c2_bm_bist \
              RM_IHPSG13_2P_256x32_c2_bm_bist \
              RM_IHPSG13_2P_64x32_c2
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)

# floorplan and power grid
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.62
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(PROJECT_DIR)/pnr/pdn.tcl

# repair
export HOLD_SLACK_MARGIN = 0.25
export TNS_END_PERCENT = 100

# per-corner timing and routing state after the final report
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/pnr/signoff_report.tcl
