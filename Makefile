# Yakima-PRACH build and test entry points. Tool commands live in tools/tools.mk.

include tools/tools.mk

RTL_LIST := rtl/ykp.f
CHK_LIST := rtl/ykp_chk.f
UL_RTL_LIST := rtl/ykp_ul.f
UL_CHK_LIST := rtl/ykp_ul_chk.f
BUILD := build
PYTHON ?= python3
SEED ?= 1

.PHONY: all lint lint-verilator lint-slang elab test synth pnr pnr-block pnr-layout gate-level mutants accuracy accuracy-ul coverage formal clean

all: lint test elab

# lint: Verilator -Wall and slang on each shipped build (RTL alone, RTL with its bound checkers)
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module ykp_top -F $(RTL_LIST)
	verilator --lint-only -Wall --top-module ykp_top -F $(RTL_LIST) -F $(CHK_LIST)
	verilator --lint-only -Wall --top-module ykp_ul_top -F $(UL_RTL_LIST)
	verilator --lint-only -Wall --top-module ykp_ul_top -F $(UL_RTL_LIST) -F $(UL_CHK_LIST)

lint-slang:
	slang --quiet --top ykp_top -F $(RTL_LIST)
	slang --quiet --top ykp_top -F $(RTL_LIST) -F $(CHK_LIST)
	slang --quiet --top ykp_ul_top -F $(UL_RTL_LIST)
	slang --quiet --top ykp_ul_top -F $(UL_RTL_LIST) -F $(UL_CHK_LIST)

# elab: synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets
elab:
	@$(tools_check) || { echo "synthesis tool missing"; exit 1; }
	$(call elab_check,$(RTL_LIST),ykp_top)
	$(call elab_check,$(UL_RTL_LIST),ykp_ul_top)

# test: unit and top-level tests in the simulator, one top-level test also under Verilator
RESULTS := $(BUILD)/results
JOBS ?= $(shell nproc)
UNIT_TESTS := rootgen fft_core ifft2 decim
UL_UNIT_TESTS := ul_ref ul_chest ul_mmse ul_eq ul_rd ul_wr ul_ctl
TOP_TESTS := regs desc_err axi_err abort irq overrun long_one_root short_one_root long_two_ues long_straddle \
	long_ncs0_two_reps two_cells long_desc_errors long_antenna_levels long_three_occasions \
	ring_full queue_full err_desc err_axi err_lanes err_stall err_sparse err_reset err_overlap \
	perf_throughput perf_isolation_w1 perf_isolation_w3 perf_isolation_w15 perf_gaps perf_format2 \
	perf_budget perf_third_ready perf_abort perf_join_w15 perf_backlog err_stall_next owed_stall owed_abort order_refused rpt_error abort_queued abort_late abort_sweep fft_sat \
	perf_abort_queued perf_abort_running rpt_latency_64 rpt_error_window perf_weight_short_9_6 perf_weight_short_14_2 \
	perf_weight_short_8_1 perf_weight_long_15_9 rpt_overflow_error rpt_overflow_rewrite \
	rpt_overflow_inflight refused_three
TOP_RESET_TESTS := long_one_root
VERILATOR_TESTS := long_one_root
DET_TESTS := straddle ncs0 two_ues sidelobe short frac_delay window_edge guard0 guard2 sidelobe_distance sidelobe_strong straddle_half guard_cut far_sidelobe silent_short silent_long silent_zero_thresholds
ALL_TESTS = $(UNIT_TESTS:%=unit_%) $(UL_UNIT_TESTS:%=unit_%) $(TOP_TESTS:%=top_%) $(TOP_RESET_TESTS:%=reset_%) $(VERILATOR_TESTS:%=vl_%) \
	$(DET_TESTS:%=det_%) $(UL_ALL_TESTS)
TOP_SIM = $(call sim_run,dv/tb/tb.f,tb,$(SEED),)

# uplink equalizer: cases of dv/ul/tests/cases against the fixed-point model, the register test, and
# error and abort tests checked against the interface specification
UL_TOP_TESTS := ul_regs ul_layers1 ul_layers2 ul_layers3 ul_layers4 ul_spacing6 ul_smooth ul_delay_every_g \
	ul_hopping ul_shortened ul_extended_cp ul_phase_lists ul_edges ul_occ ul_cross4k ul_two_cells ul_invalid \
	ul_mu_mimo ul_level_high ul_silent ul_separation_4layers ul_separation_mu ul_axi_errors ul_tb_full_band ul_tb_mixed \
	ul_err_grid ul_err_output ul_err_record ul_err_fetch ul_err_table ul_abort ul_ring_full ul_desc_held ul_budget \
	ul_invalid_fields ul_queue_full ul_abort_pass1 ul_abort_pass2 ul_abort_weights ul_abort_output ul_reset_flight \
	ul_irq ul_err_grid_data ul_abort_fetch
UL_SLOW_TESTS := ul_tb_mixed ul_cross4k
UL_RESET_TESTS := ul_tb_mixed
UL_VERILATOR_TESTS := ul_layers2
UL_COST_TESTS := ul_tb_full_band ul_tb_small_items
# heavy backpressure, so that write data runs ahead of its address
UL_STALL_TESTS := ul_tb_mixed
# throughput and isolation over 40 subframes, a minute or two each, so not rerun by make coverage
UL_PERF_TESTS := ul_tp_full_band ul_tp_mixed ul_tp_isolation ul_tp_isolation_mixed ul_tp_isolation_w3
UL_ALL_TESTS := $(UL_TOP_TESTS) $(UL_SLOW_TESTS:ul_%=ulslow_%) $(UL_RESET_TESTS:ul_%=ulreset_%) \
	$(UL_VERILATOR_TESTS:ul_%=ulvl_%) $(UL_COST_TESTS:ul_%=ulcost_%) $(UL_PERF_TESTS) $(UL_STALL_TESTS:ul_%=ulstall_%)
UL_SIM = $(call sim_unit,dv/ul/tb/tb.f,ykp_ul_tb,$(1),ykp_ul_top,)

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

# the module that starts from a random state, where it is not the unit's own name
UNIT_STATE_ul_ctl := ykp_ul_sched

$(RESULTS)/unit_%.run:
	$(call record,unit_$*,UNIT_OUT=$(BUILD)/unit UNIT_ASSERT_LINE='$(sim_assert_line)' dv/unit/run_unit.sh $* $(SEED) -- \
		$(call sim_unit,files.f,ykp_$*_tb,$(SEED),$(or $(UNIT_STATE_$*),ykp_$*),+items=items.txt +bins=bins.hex))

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

$(RESULTS)/ul_%.run:
	$(call record,ul_$*,$(PYTHON) dv/ul/run_ul.py ul_$* --seed $(SEED) --sim-cmd "$(call UL_SIM,$(SEED))")

# memory latency up to 1,000 cycles with heavy backpressure
$(RESULTS)/ulslow_%.run:
	$(call record,ulslow_$*,$(PYTHON) dv/ul/run_ul.py ul_$* --seed 5 --tag _slow --plusarg +axi_latency=1000 \
		--plusarg +axi_ready=30 --plusarg +axi_valid=40 --plusarg +cycles_percent=300 --sim-cmd "$(call UL_SIM,5)")

# per-item cost over the read beats, one cell, memory latency up to 100 cycles and no backpressure
$(RESULTS)/ulcost_%.run:
	$(call record,ulcost_$*,$(PYTHON) dv/ul/run_ul.py ul_$* --seed 4 --tag _cost --fixed-cost --plusarg +axi_latency=100 \
		--plusarg +axi_ready=100 --plusarg +axi_valid=100 --plusarg +axi_interleave=0 --sim-cmd "$(call UL_SIM,4)")

# write data ahead of its address under heavy backpressure; fails unless the protocol checker saw it
$(RESULTS)/ulstall_%.run:
	$(call record,ulstall_$*,$(PYTHON) dv/ul/run_ul.py ul_$* --seed 1 --tag _stall --plusarg +axi_ready=30 \
		--plusarg +axi_valid=40 --plusarg +cycles_percent=300 --plusarg +early_writes_min=1 --sim-cmd "$(call UL_SIM,1)")

# reset in mid-traffic, then the whole case again from the first cycle after reset
$(RESULTS)/ulreset_%.run:
	$(call record,ulreset_$*,$(PYTHON) dv/ul/run_ul.py ul_$* --seed 3 --tag _reset --plusarg +reset_after=6000 \
		--sim-cmd "$(call UL_SIM,3)")

$(RESULTS)/ulvl_%.run:
	$(call record,ulvl_$*,$(PYTHON) dv/ul/run_ul.py ul_$* --seed 2)

# accuracy: measured on the block in the simulator against the floating-point model, fixed seeds, outside CI
accuracy:
	@$(tools_check) || { echo "simulator missing"; exit 1; }
	$(PYTHON) dv/accuracy.py --seed 1 --jobs $(JOBS) --sim-cmd "$(call sim_run,dv/tb/tb.f,tb,{seed},)"

# uplink accuracy, EVM and separation: generated allocations through the block in the simulator against
# the floating-point model, fixed seeds, outside CI
accuracy-ul:
	@$(tools_check) || { echo "simulator missing"; exit 1; }
	$(PYTHON) dv/ul/accuracy_ul.py --seed 1 --jobs $(JOBS) --sim-cmd "$(call UL_SIM,{seed})"

# mutants: the deliberate one-line faults of both tables, each on a copy, against its test, and the proof of
# each waived survivor; every row of a table when its unit list is empty
MUTANT_UNITS ?=
UL_MUTANT_UNITS ?=
MUTANT_JOBS ?= $(shell expr $$(nproc) / 2)

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) $(MUTANT_UNITS)
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --block ul $(UL_MUTANT_UNITS)

# synth: synthesis and timing estimate at the slow corner, of either block or of one unit (TOP=ykp_fe,
# TOP=ykp_ul_top, TOP=ykp_ul_host); an uplink top takes the uplink file list
TOP ?= ykp_top
SYNTH_LIST = $(if $(filter ykp_ul_%,$(TOP)),$(UL_RTL_LIST),$(RTL_LIST))
# the uplink is synthesized for 80 % of the period, which leaves its long sums room for their wires
SYNTH_ENV = $(if $(filter ykp_ul_%,$(TOP)),SYNTH_AIM=0.8,)

synth:
	@mkdir -p $(BUILD)/synth/$(TOP)
	$(call synth_run,$(TOP),$(SYNTH_LIST),syn/ykp.sdc,$(BUILD)/synth/$(TOP),$(SYNTH_ENV))

# pnr: each unit synthesized, placed and routed at the slow and fast corners and its routed netlist
# proved equal to its RTL; beside them the synthesized block through one top-level test and a reset
# from unknown state; outside CI
PNR_UNITS ?= ykp_fe ykp_corr ykp_fft ykp_det ykp_smem ykp_rpt ykp_host ykp_sched ykp_rootgen
PNR_CORES ?= 4
PNR := $(abspath $(BUILD)/pnr)

pnr:
	@$(layout_tools_check) || { echo "synthesis, layout or equivalence tool missing"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold the OpenROAD flow scripts"; exit 1; }
	@rm -f $(PNR_UNITS:%=$(PNR)/%/layout.done) $(PNR_UNITS:%=$(PNR)/%/done)
	@rm -rf $(GATE)
	-@$(MAKE) --no-print-directory -k -j$(words x $(PNR_UNITS)) $(PNR_UNITS:%=$(PNR)/%/done) pnr-block
	$(PYTHON) pnr/check.py $(PNR) $(PNR_UNITS)

# a failed synthesis leaves no netlist behind, so the gate-level runs cannot take an older one
pnr-block:
	@rm -f $(GATE_NETLIST)
	-@$(MAKE) --no-print-directory -j1 synth TOP=ykp_top SYNTH_THREADS=$(PNR_CORES)
	-@$(MAKE) --no-print-directory -j1 gate-level

# Synthesis and layout of one unit hold a lock, so that one layout runs at a time, while the
# equivalence checks of finished units run beside them.
$(PNR)/%/layout.done: SYNTH_THREADS = $(PNR_CORES)
$(PNR)/%/layout.done:
	@mkdir -p $(PNR)
	@flock $(PNR)/layout.lock $(MAKE) --no-print-directory -j1 pnr-layout UNIT=$*
	@touch $@

pnr-layout:
	@rm -rf $(PNR)/$(UNIT) && mkdir -p $(PNR)/$(UNIT)/synth $(call pnr_results,$(UNIT),$(PNR)/$(UNIT))
	@echo "synthesis of $(UNIT)"
	@$(call synth_unit,$(UNIT),$(RTL_LIST),syn/ykp.sdc,$(PNR)/$(UNIT)/synth) > $(PNR)/$(UNIT)/synth.txt
	@cp $(PNR)/$(UNIT)/synth/$(UNIT).v $(call pnr_results,$(UNIT),$(PNR)/$(UNIT))/1_2_yosys.v
	@cp syn/ykp.sdc $(call pnr_results,$(UNIT),$(PNR)/$(UNIT))/1_2_yosys.sdc
	@echo "layout of $(UNIT) (log $(PNR)/$(UNIT)/flow.log)"
	@start=$$(date +%s); $(call pnr_flow,$(UNIT),$(PNR)/$(UNIT),$(PNR_CORES)) > $(PNR)/$(UNIT)/flow.log 2>&1; \
		echo "exit $$? seconds $$(( $$(date +%s) - start ))" > $(PNR)/$(UNIT)/flow.txt

$(PNR)/%/done: $(PNR)/%/layout.done
	@echo "equivalence of $*"
	@$(call equivalence_run,$*,$(abspath $(RTL_LIST)),$(call pnr_results,$*,$(PNR)/$*)/6_final.v,\
		$(PNR)/$*/synth/stages,$(PNR)/$*/equivalence,$(PNR)/$*/equivalence.txt)
	@echo "equivalence of $* $$(cat $(PNR)/$*/equivalence.txt)"
	@touch $@

# gate-level: the synthesized block (make synth) through one top-level test, compiled in two states
# from a random start as in the RTL tests, and out of reset from unknown state in four states with
# every handshake and interrupt output known. Each result file holds pass or fail.
GATE := $(PNR)/gate_level
GATE_TEST ?= short_one_root
GATE_NETLIST := $(BUILD)/synth/ykp_top/ykp_top.v
GATE_RESULTS := $(GATE)/gate_level_test.txt $(GATE)/reset_from_x.txt

gate-level:
	@rm -rf $(GATE) && mkdir -p $(GATE)
	@for f in $(GATE_RESULTS); do echo fail > $$f; done
	@test -f $(GATE_NETLIST) || { echo "no netlist of the block, run make synth"; exit 1; }
	@$(call gate_cell_models,$(GATE)/cells.v) > $(GATE)/cells.log 2>&1 || { echo "cell models not written"; exit 1; }
	@printf '%s\n' "-F dv/gate/gate_files.f" "$(GATE_NETLIST)" "-v $(GATE)/cells.v" \
		$(foreach m,$(IHP_SRAM_MODELS),"-v $(m)") > $(GATE)/files.f
	@echo "gate-level $(GATE_TEST) (log $(GATE)/gate_level_test.log)"
	@start=$$(date +%s); \
	if $(PYTHON) dv/run_case.py $(GATE_TEST) --seed $(SEED) --tag _gate --build $(GATE) --filelist $(GATE)/files.f \
		--verilator "$(GATE_VERILATE)" --opt=-O1 > $(GATE)/gate_level_test.log 2>&1; \
		then echo pass; else echo fail; fi > $(GATE)/gate_level_test.txt; \
	echo "$$(( $$(date +%s) - start )) seconds" > $(GATE)/gate_level_test_time.txt
	@echo "gate-level reset from unknown state (log $(GATE)/reset_from_x.log)"
	@if $(call gate_sim,dv/gate/ykp_gate_reset_tb.sv,$(GATE_NETLIST),ykp_gate_reset_tb,$(SEED),) \
		> $(GATE)/reset_from_x.log 2>&1 && grep -q "^1 passed, 0 failed" $(GATE)/reset_from_x.log; \
		then echo pass; else echo fail; fi > $(GATE)/reset_from_x.txt
	@echo "gate-level test $$(cat $(GATE)/gate_level_test.txt) in $$(cat $(GATE)/gate_level_test_time.txt)," \
		"reset from unknown state $$(cat $(GATE)/reset_from_x.txt)"
	@grep -qx pass $(GATE)/gate_level_test.txt && grep -qx pass $(GATE)/reset_from_x.txt

clean:
	rm -rf $(BUILD)

# coverage: line and branch coverage of the RTL and the test plan's cover points, every test of the
# lists above rerun under Verilator with the same seeds and plusargs
COVERAGE_TESTS = $(foreach t,$(TOP_TESTS),--top "top_$(t)=$(t) --seed $(SEED)") \
	$(foreach t,$(TOP_RESET_TESTS),--top "reset_$(t)=$(t) --seed 3 --tag _reset --plusarg +reset_after=161700") \
	$(foreach t,$(VERILATOR_TESTS),--top "vl_$(t)=$(t) --seed 2")

UL_COVERAGE_TESTS = $(foreach t,$(UL_TOP_TESTS),--top "$(t)=$(t) --seed $(SEED)") \
	$(foreach t,$(UL_SLOW_TESTS),--top "$(t:ul_%=ulslow_%)=$(t) --seed 5 --tag _slow --plusarg +axi_latency=1000 \
		--plusarg +axi_ready=30 --plusarg +axi_valid=40 --plusarg +cycles_percent=300") \
	$(foreach t,$(UL_RESET_TESTS),--top "$(t:ul_%=ulreset_%)=$(t) --seed 3 --tag _reset --plusarg +reset_after=6000") \
	$(foreach t,$(UL_VERILATOR_TESTS),--top "$(t:ul_%=ulvl_%)=$(t) --seed 2") \
	$(foreach t,$(UL_COST_TESTS),--top "$(t:ul_%=ulcost_%)=$(t) --seed 4 --tag _cost --fixed-cost --plusarg +axi_latency=100 \
		--plusarg +axi_ready=100 --plusarg +axi_valid=100 --plusarg +axi_interleave=0")

# both blocks run, and the target fails if either does
coverage:
	@status=0; \
	$(PYTHON) dv/coverage.py --jobs $(JOBS) --unit-seed $(SEED) $(UNIT_TESTS:%=--unit %) $(COVERAGE_TESTS) || status=1; \
	$(PYTHON) dv/coverage.py --block ul --jobs $(JOBS) --unit-seed $(SEED) $(UL_UNIT_TESTS:%=--unit %) \
		$(UL_COVERAGE_TESTS) || status=1; \
	exit $$status

# formal: the SymbiYosys harnesses, work folders under build/formal
FORMAL_HARNESSES := ykp_sched_deficit ykp_rpt_seq ykp_smem_halves ykp_host_abort ykp_fft_feed_shift
UL_FORMAL_HARNESSES := ykp_ul_sched_deficit ykp_ul_rd_credit ykp_ul_rd_abort ykp_ul_wr_seq

formal:
	$(PYTHON) dv/formal.py $(FORMAL_HARNESSES:%=formal/%.sby) $(UL_FORMAL_HARNESSES:%=formal/%.sby)
