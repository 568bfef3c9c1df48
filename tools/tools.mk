# Commands of the team's simulator, synthesis, layout and equivalence tools. The project Makefile calls
# only these variables and functions, so a change of tools stays in this folder.

SIMULATOR := poppy
SYNTHESIS := gatesyn

IHP_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref
IHP_STD_SLOW := $(IHP_LIB)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
IHP_TECH_LEF := $(IHP_LIB)/sg13g2_stdcell/lef/sg13g2_tech.lef
IHP_SRAM_SLOW := $(IHP_LIB)/sg13g2_sram/lib/RM_IHPSG13_1P_1024x64_c2_bm_bist_slow_1p08V_125C.lib \
                 $(IHP_LIB)/sg13g2_sram/lib/RM_IHPSG13_2P_512x32_c2_bm_bist_slow_1p08V_125C.lib \
                 $(IHP_LIB)/sg13g2_sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist_slow_1p08V_125C.lib \
                 $(IHP_LIB)/sg13g2_sram/lib/RM_IHPSG13_2P_64x32_c2_slow_1p08V_125C.lib

# sim_run: file list, testbench top, seed, extra words (plusargs, defines)
# The design under test starts from a random state drawn from the seed.
sim_run = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module ykp_top $(4)

# sim_assert_line: pattern of the simulator's log line for a failed assertion
sim_assert_line := \[ProcAssertFail\]

# sim_unit: file list, testbench top, seed, module started from a random state, extra words
sim_unit = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)

# elab_check: file list, top; refuses latches, loops, undriven and multiply driven nets
elab_check = $(SYNTHESIS) lint --top $(2) --rules chip --no-latches -F $(1)

# synth_run: top module, file list, constraints, output folder, optional environment; reports and the
# netlist land in the output folder, and the closing note with cells, area and slack is printed
synth_run = test -n "$(PDK_ROOT)" && \
	$(5) IHP_TECH_LEF=$(IHP_TECH_LEF) SYNTH_THREADS=$(SYNTH_THREADS) $(SYNTHESIS) tools/synth.tcl $(1) $(2) $(3) $(4) \
	$(IHP_STD_SLOW) $(IHP_SRAM_SLOW) > $(4)/synth.log 2>&1 && \
	grep -h "^Note: \[FLOW-040\]" $(4)/synth.log
SYNTH_THREADS ?= $$(nproc)

# tool presence check, so a missing tool fails the target
tools_check = command -v $(SIMULATOR) >/dev/null && command -v $(SYNTHESIS) >/dev/null

# Layout and equivalence
LAYOUT := laypnr
EQUIVALENCE := eqcheck
layout_tools_check = $(tools_check) && command -v $(LAYOUT) >/dev/null && command -v $(EQUIVALENCE) >/dev/null

# synth_unit: top module, file list, constraints, output folder; as synth_run, and also writes the
# inner stages that guide the equivalence check
synth_unit = $(call synth_run,$(1),$(2),$(3),$(4),SYNTH_STAGES=$(abspath $(4))/stages)

# pnr_flow: unit, work folder, cores; the stock flow with the layout tool as its OpenROAD. The flow's
# synthesis results (1_2_yosys.v and .sdc) are put in place beforehand and marked old, so that the
# flow starts at the floorplan.
pnr_results = $(2)/results/ihp-sg13g2/$(1)/base
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile finish \
	DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(2) UNIT=$(1) \
	NETLIST=$(call pnr_results,$(1),$(2))/1_2_yosys.v NUM_CORES=$(3) \
	OPENROAD_EXE=$$(command -v $(LAYOUT)) \
	-o $(call pnr_results,$(1),$(2))/1_2_yosys.v -o $(call pnr_results,$(1),$(2))/1_2_yosys.sdc

# equivalence_run: unit, file list, routed netlist, synthesis stages, work folder, result file.
# The checker runs in the work folder with its inputs one folder below, and only exit 0 is a proof;
# the result file gets "equivalent" or the exit code and its meaning.
EQUIVALENCE_WALL_S ?= 3000
equivalence_run = rm -rf $(5) && mkdir -p $(5)/in && \
	cp $(3) $(5)/in/net.v && cp -r $(4) $(5)/in/stages && \
	$(SYNTHESIS) ref --top $(1) --lib $(IHP_STD_SLOW) $(foreach l,$(IHP_SRAM_SLOW),--lib $(l)) \
		-D YKP_SRAM_MACROS -F $(2) -o $(5)/in/ref.v --findings $(5)/in/findings.txt > $(5)/ref.log 2>&1 && \
	printf '%s\n' \
		"input_paths:" \
		"  - ['in/ref.v', 'in/ref.v.boxes']" \
		"  - ['in/net.v', 'in/ref.v.boxes']" \
		"verilog_design1_top: '$(1)'" \
		"verilog_design2_top: '$(1)'" \
		"liberty_files: [$(subst $(space),$(comma)$(space),$(strip $(IHP_STD_SLOW) $(IHP_SRAM_SLOW)))]" \
		"mode: replace" \
		"golden_x: $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(5)/in/findings.txt && echo dont_care || echo free)" \
		"coarse_cells: true" \
		"clock: ['clk']" \
		"hints: ['in/stages']" \
		"budget_wall_s: $(EQUIVALENCE_WALL_S)" \
		"report_json: 'report.json'" \
		"log_file: 'eq.log'" > $(5)/job.yaml && \
	cd $(5) && { $(EQUIVALENCE) --config job.yaml > run.log 2>&1; code=$$?; \
	case $$code in 0) echo equivalent;; 1) echo "not equivalent (exit 1)";; 2) echo "no answer (exit 2)";; \
	*) echo "not run (exit $$code)";; esac > $(6); }
# gate_sim: sources, netlist, top, seed, extra words; the netlist with the kit's cell and SRAM models and
# without specify blocks, every register starting unknown unless random_start is among the extra words
IHP_CELL_MODELS := $(IHP_LIB)/sg13g2_stdcell/verilog/sg13g2_stdcell.v $(IHP_LIB)/sg13g2_stdcell/verilog/sg13g2_udp.v \
                   $(wildcard $(IHP_LIB)/sg13g2_sram/verilog/RM_IHPSG13_*.v)
random_start = --two-state=random:$(1) --two-state-module ykp_top
gate_sim = $(SIMULATOR) sim $(1) $(2) $(foreach m,$(IHP_CELL_MODELS),-v $(m)) --top $(3) --seed $(4) -nospecify $(5)

# Compiled two-state run of the netlist: the simulator's Verilator mode builds the testbench with the
# netlist. It can't compile the kit's cell models (user primitives), so gate_cell_models writes models
# of the cells from the slow Liberty file (output file); the kit's SRAM models compile as they are.
# POPPY_CELLS=plain keeps the simulator from merging cells into words: on one block netlist that merge
# stepped the build down to its event form ("form: world"), which ran about 100 times slower.
GATE_VERILATE := env POPPY_CELLS=plain $(SIMULATOR) verilate
gate_cell_models = yosys -q -p "read_liberty -ignore_miss_func $(IHP_STD_SLOW); write_verilog -noattr $(1)"
IHP_SRAM_MODELS := $(foreach m,1P_1024x64_c2_bm_bist 1P_core_behavioral_bm_bist 2P_512x32_c2_bm_bist \
	2P_256x32_c2_bm_bist 2P_core_behavioral_bm_bist_ideal 2P_64x32_c2 2P_core_behavioral_ideal,\
	$(IHP_LIB)/sg13g2_sram/verilog/RM_IHPSG13_$(m).v)

comma := ,
empty :=
space := $(empty) $(empty)
