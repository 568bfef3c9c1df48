# Commands of the team's simulator, synthesis and equivalence tools. The project Makefile calls only these
# variables and functions, so a change of tools stays in this folder.

SIMULATOR := poppy
SYNTHESIS := gatesyn

IHP_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref
IHP_STD_SLOW := $(IHP_LIB)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
IHP_TECH_LEF := $(IHP_LIB)/sg13g2_stdcell/lef/sg13g2_tech.lef
IHP_SRAM_SLOW := $(IHP_LIB)/sg13g2_sram/lib/RM_IHPSG13_1P_1024x64_c2_bm_bist_slow_1p08V_125C.lib \
                 $(IHP_LIB)/sg13g2_sram/lib/RM_IHPSG13_2P_512x32_c2_bm_bist_slow_1p08V_125C.lib \
                 $(IHP_LIB)/sg13g2_sram/lib/RM_IHPSG13_2P_1024x32_c2_bm_bist_slow_1p08V_125C.lib \
                 $(IHP_LIB)/sg13g2_sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist_slow_1p08V_125C.lib \
                 $(IHP_LIB)/sg13g2_sram/lib/RM_IHPSG13_2P_64x32_c2_slow_1p08V_125C.lib

# sim_run: file list, testbench top, seed, extra words (plusargs, defines)
# The design under test starts from a random state drawn from the seed.
sim_run = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module ykp_top $(4)

# sim_unit: file list, testbench top, seed, module started from a random state, extra words
sim_unit = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)

# elab_check: file list, top; refuses latches, loops, undriven and multiply driven nets
elab_check = $(SYNTHESIS) lint --top $(2) --rules chip --no-latches -F $(1)

# synth_run: top module, file list, constraints, output folder; reports and the netlist land in the
# output folder, and the closing note with cells, area and slack is printed
synth_run = test -n "$(PDK_ROOT)" && \
	IHP_TECH_LEF=$(IHP_TECH_LEF) SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTHESIS) tools/synth.tcl $(1) $(2) $(3) $(4) \
	$(IHP_STD_SLOW) $(IHP_SRAM_SLOW) > $(4)/synth.log 2>&1 && \
	grep -h "^Note: \[FLOW-040\]" $(4)/synth.log
SYNTH_THREADS ?= $$(nproc)

# tool presence check, so a missing tool fails the target
tools_check = command -v $(SIMULATOR) >/dev/null && command -v $(SYNTHESIS) >/dev/null
