# Yakima-PRACH build and test entry points. Tool commands live in tools/tools.mk.

include tools/tools.mk

RTL_LIST := rtl/ykp.f
CHK_LIST := rtl/ykp_chk.f
BUILD := build
PYTHON ?= python3
SEED ?= 1

.PHONY: all lint lint-verilator lint-slang elab test synth mutants accuracy coverage formal clean

all: lint test elab

# lint: Verilator -Wall and slang on each shipped build (RTL alone, RTL with its bound checkers)
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module ykp_top -F $(RTL_LIST)
	verilator --lint-only -Wall --top-module ykp_top -F $(RTL_LIST) -F $(CHK_LIST)

lint-slang:
	slang --quiet --top ykp_top -F $(RTL_LIST)
	slang --quiet --top ykp_top -F $(RTL_LIST) -F $(CHK_LIST)

# elab: synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets
elab:
	@$(tools_check) || { echo "synthesis tool missing"; exit 1; }
	$(call elab_check,$(RTL_LIST),ykp_top)

# test: unit and top-level tests in the simulator, one top-level test also under Verilator
RESULTS := $(BUILD)/results
JOBS ?= $(shell nproc)
UNIT_TESTS := rootgen fft_core ifft2 decim
TOP_TESTS := regs desc_err axi_err abort irq overrun long_one_root short_one_root long_two_ues long_straddle \
	long_ncs0_two_reps two_cells long_desc_errors long_antenna_levels long_three_occasions \
	ring_full queue_full err_desc err_axi err_lanes err_stall err_sparse err_reset err_overlap \
	perf_throughput perf_isolation_w1 perf_isolation_w3 perf_isolation_w15 perf_gaps perf_format2 \
	perf_budget perf_third_ready perf_abort
TOP_RESET_TESTS := long_one_root
VERILATOR_TESTS := long_one_root
DET_TESTS := straddle ncs0 two_ues sidelobe short frac_delay window_edge
ALL_TESTS := $(UNIT_TESTS:%=unit_%) $(TOP_TESTS:%=top_%) $(TOP_RESET_TESTS:%=reset_%) $(VERILATOR_TESTS:%=vl_%) \
	$(DET_TESTS:%=det_%)
TOP_SIM = $(call sim_run,dv/tb/tb.f,tb,$(SEED),)

test:
	@$(tools_check) || { echo "simulator missing"; exit 1; }
	@rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(ALL_TESTS:%=$(RESULTS)/%.run)
	@$(PYTHON) dv/summarize.py $(RESULTS) "$(ALL_TESTS)" dv/known_issues.txt

# record a result: name, command
define record
	@echo "running $(1)"
	@if $(2) > $(RESULTS)/$(1).log 2>&1; then touch $(RESULTS)/$(1).pass; echo "pass $(1)"; \
	else touch $(RESULTS)/$(1).fail; echo "fail $(1) (log $(RESULTS)/$(1).log)"; fi
endef

$(RESULTS)/unit_%.run:
	$(call record,unit_$*,UNIT_OUT=$(BUILD)/unit dv/unit/run_unit.sh $* $(SEED) -- \
		$(call sim_unit,files.f,ykp_$*_tb,$(SEED),ykp_$*,+items=items.txt +bins=bins.hex))

$(RESULTS)/top_%.run:
	$(call record,top_$*,$(PYTHON) dv/run_case.py $* --seed $(SEED) --sim-cmd "$(TOP_SIM)")

# reset in mid-traffic, between the occasion's records
$(RESULTS)/reset_%.run:
	$(call record,reset_$*,$(PYTHON) dv/run_case.py $* --seed 3 --tag _reset \
		--plusarg +reset_after=161700 --sim-cmd "$(call sim_run,dv/tb/tb.f,tb,3,)")

$(RESULTS)/vl_%.run:
	$(call record,vl_$*,$(PYTHON) dv/run_case.py $* --seed 2)

# detector corner cases: records against the fixed-point model, detections against the case and the float model
$(RESULTS)/det_%.run:
	$(call record,det_$*,$(PYTHON) dv/det_check.py det_$* --seed $(SEED) --sim-cmd "$(TOP_SIM)")

# accuracy: measured on the block in the simulator against the floating-point model, fixed seeds, outside CI
accuracy:
	@$(tools_check) || { echo "simulator missing"; exit 1; }
	$(PYTHON) dv/accuracy.py --seed 1 --jobs $(JOBS) --sim-cmd "$(call sim_run,dv/tb/tb.f,tb,{seed},)"

# mutants: the deliberate one-line faults of dv/mutants/mutants.tsv, each on a copy, against its test
MUTANT_UNITS ?= host sched rpt smem fe fft rootgen corr det
MUTANT_JOBS ?= $(shell expr $$(nproc) / 2)

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) $(MUTANT_UNITS)

# synth: full-size synthesis and timing estimate at the slow corner
synth:
	@mkdir -p $(BUILD)/synth
	$(call synth_run,$(RTL_LIST),syn/ykp_top.sdc,$(BUILD)/synth)
	@grep -h "FLOW-040" $(BUILD)/synth/synth.log

clean:
	rm -rf $(BUILD)

# coverage: line and branch coverage of the RTL and the test plan's cover points, every test of the
# lists above rerun under Verilator with the same seeds and plusargs
COVERAGE_TESTS = $(foreach t,$(TOP_TESTS),--top "top_$(t)=$(t) --seed $(SEED)") \
	$(foreach t,$(TOP_RESET_TESTS),--top "reset_$(t)=$(t) --seed 3 --tag _reset --plusarg +reset_after=161700") \
	$(foreach t,$(VERILATOR_TESTS),--top "vl_$(t)=$(t) --seed 2")


coverage:
	$(PYTHON) dv/coverage.py --jobs $(JOBS) --unit-seed $(SEED) $(UNIT_TESTS:%=--unit %) $(COVERAGE_TESTS)

# formal: the SymbiYosys harnesses, work folders under build/formal
FORMAL_HARNESSES := ykp_sched_deficit ykp_rpt_seq ykp_smem_halves

formal:
	$(PYTHON) dv/formal.py $(FORMAL_HARNESSES:%=formal/%.sby)
