# ============================================================================
# Makefile : lint, elaboration, tests and implementation runs
# ============================================================================

include tools/tools.mk

BUILD          ?= build
SEED           ?= 1
JOBS           ?= $(shell nproc)

# Python with NumPy and SciPy, by default the one that make setup installs
VENV           := $(BUILD)/venv
PYTHON         ?= $(if $(wildcard $(VENV)/bin/python),$(VENV)/bin/python,python3)

RTL_LIST       := rtl/bcy.f
SIM_LIST       := rtl/bcy_sim.f
TB_LIST        := dv/tb/tb.f
MODEL_SRC      := dv/model/bcy_model.c dv/model/bcy_model_cam.c \
                  dv/model/bcy_regs_dpi.c

# ----------------------------------------------------------------------------
# Test lists
# ----------------------------------------------------------------------------

# Unit testbenches in dv/unit/<name>/ with top tb_bcy_<name>
UNIT_TESTS     := locate horner post traj cam_fifo cam

# Top-level runs as case.seed; plusargs of a run in ARGS.<case>.<seed>
TOP_RUNS       := smoke.1 lanes8.2 knots.3 accuracy.4 throughput.5 smoke.6 smoke.7 \
                  junction_tie.11 junction_cross.12 convoy.13 convoy_same.14 \
                  collision.15 gate_close.16 gate_delay.17 swap_mid.18 \
                  dma_error.19 abort_pass.20 arm.21 window_overlap.22 \
                  split_merge.23 pass_refused.24 early_backpressure.25 \
                  ttl_latency.26 smoke.8 smoke.9 lanes8.10 smoke.27 \
                  seq_faults.31 ttl_late.32 readout_timeout.33 arm_undecided.34 \
                  acquire_timeout.35 outside_grid.36 endpoint_miss.37 lane_queue.38 \
                  ttl_exact.39 zone_edge.40 clamp.41 lane_refuse.42 \
                  lanes8.43 junction_tie.44 split_merge.45 abort_pass.46 \
                  loop_zero.61 halt_blocked.62 arm_lost.63 acquire_pair.64 tick_wrap.65 \
                  stage_edge.66 swap_after_load.67 swap_same_frame.68 clamp_again.69 \
                  swap_tick_after.70 cmd_buffers.80 clamp_wait.81 halt_buffers.82 \
                  photons.71 photon_gate.72 arm_lost_back.90 arm_lost_wait.91 \
                  wait_lost.95 acquire_timeout.47 collision.48 photon_gate.49 \
                  run_renumber.96 lanes8_lead.120 lanes8_late.121 abort_swap.122 \
                  abort_load.123 arm_drop_swap.124 branch_strobe.111 tick_load_edge.112 \
                  arm_lost_many.113 window_drops.114 gate_blind.130 early_close.131 \
                  cut_short.132 abort_clear_early.133 run_load.134 late_owed.135 \
                  refuse_reserved.136 refuse_restage.137 refuse_boundary.138 \
                  load_wait.139 accuracy_two_pole.150 throughput_two_pole.151 \
                  settle_two_pole.152 full_scale_rest.153 clamp_two_pole.154 \
                  swap_poles.155 arm_dark_approach.156 \
                  rate_accuracy.160 rate_endpoints.161 rate_lanes8.162 \
                  rate_reversal.163 rate_arm.164 rate_stage8.165 rate_branch.166 \
                  rate_split_merge.167 rate_abort_pass.168 rate_abort_short.169 \
                  rate_short.170 rate_gate.171 rate_change.172 rate_refuse.173 \
                  rate_refill.174 \
                  accuracy_couple.180 throughput_couple.181 rest_couple.182 \
                  restart_couple.183 abort_couple.184 offsets_couple.185 \
                  split_merge_couple.186 reset_couple.187 arm_phases.188 \
                  split_refuse_hold.190 abort_load_coef.191 \
                  cal_edge_couple.192 cal_edge_couple.193 \
                  swap_behind_load_couple.194 swap_behind_load_couple.195 \
                  cal_late_couple.196 cal_early_couple.197 \
                  cam_converge.200 cam_outcomes.201 cam_latency.203 cam_latency_slow.204 \
                  cam_swap_twice.205 cam_no_swap.206 cam_reset_cam.207 \
                  cam_trim_chain.208 cam_no_margin.209 cam_target_transport.210 \
                  cam_merge_donor.211 cam_accuracy.212 cam_throughput.213 \
                  cam_arm_phases.214 \
                  smoke.220 smoke.221 reset_couple.222 reset_couple.223 lanes8.224 \
                  disarm_timeout_10.230 disarm_timeout_13.231 disarm_timeout_16.232 \
                  disarm_grant.233 abort_done_ramp.234 \
                  drop_abort_p12.236 drop_abort_p15.237 drop_abort_fault.238 \
                  arm_lost_grant.239 arm_lost_grant_odd.240 deadlock_withdraw.241 \
                  deadlock_withdraw_three.242 \
                  readout_flood.225 readout_flood_late.226 readout_flood_abort.227 \
                  clamp_clear_p2.228 clamp_clear_p8.229 clamp_clear_p14.250 \
                  lane_fault_flood.251 lane_fault_short.252 late_start_flood.253 \
                  late_start_refused.254 late_start_abort.255 \
                  srcwait_short.256 srcwait_endpoint.257 srcwait_short.258 \
                  srcwait_endpoint.259 acquire_timeout_backlog.260
ARGS.smoke.6   := +reset_mid=1
ARGS.smoke.7   := +dac_stress=1
ARGS.smoke.8   := +test=regs
ARGS.smoke.9   := +test=dma_error
ARGS.lanes8.10 := +dac_stress=2
ARGS.smoke.27  := $(call sim_random_init,27)
ARGS.reset_couple.187 := +reset_mid=1

# One-edge resets at set frame phases, while idle, loading and streaming
ARGS.smoke.220        := +reset_mid=1 +reset_cycles=1 +reset_idle=1 +reset_phase=0,7,13
ARGS.smoke.221        := +reset_mid=1 +reset_cycles=1 +reset_idle=1 +reset_phase=3,15,9
ARGS.reset_couple.222 := +reset_mid=1 +reset_cycles=1 +reset_idle=1 +reset_phase=5,11,2
ARGS.reset_couple.223 := +reset_mid=1 +reset_cycles=1 +reset_idle=1 +reset_phase=14,1,6

# The formal checkers, bound into their units as concurrent assertions
FORMAL_CHECKERS := formal/bcy_junction_props.sv formal/bcy_fb_props.sv \
                   formal/bcy_ttl_props.sv formal/bcy_dacout_props.sv \
                   formal/bcy_readout_props.sv formal/bcy_traj_jump_props.sv \
                   formal/bcy_traj_props.sv
ARGS.lanes8.43       := $(FORMAL_CHECKERS)
ARGS.junction_tie.44 := $(FORMAL_CHECKERS)
ARGS.split_merge.45  := $(FORMAL_CHECKERS)
ARGS.abort_pass.46   := $(FORMAL_CHECKERS)
ARGS.acquire_timeout.47 := $(FORMAL_CHECKERS)
ARGS.collision.48    := $(FORMAL_CHECKERS)
ARGS.photon_gate.49  := $(FORMAL_CHECKERS)
ARGS.rate_change.172 := $(FORMAL_CHECKERS)
ARGS.rate_refill.174 := $(FORMAL_CHECKERS)
ARGS.lanes8.224      := $(FORMAL_CHECKERS) +reset_mid=1 +reset_cycles=1 +reset_phase=4,10

# Runs that fail today and are listed in the README's known issues; they
# run and are reported, but do not fail the suite
KNOWN_FAIL     := top_cam_merge_donor.211 top_late_start_refused.254 top_late_start_abort.255

# Runs start longest first, by the times that dv/run_times.py measured in
# a full make test; a run missing from the table starts first
RUN_TIMES      := dv/run_times.tsv
TIMED_RUNS     := $(shell tail -n +2 $(RUN_TIMES) | cut -f1)
longest_first   = $(filter-out $(TIMED_RUNS),$(1)) $(filter $(1),$(TIMED_RUNS))

CASES          := $(sort $(basename $(TOP_RUNS)))
CASE_FILES     := $(foreach c,$(CASES),$(BUILD)/cases/$(c)/case.txt)
UNIT_RCS       := $(foreach u,$(UNIT_TESTS),$(BUILD)/test/unit_$(u).rc)
TOP_RCS        := $(foreach r,$(TOP_RUNS),$(BUILD)/test/top_$(r).rc)

# Every run of make test by name, the Verilator build as verilate
TEST_RUNS      := verilate verilator_smoke $(foreach u,$(UNIT_TESTS),unit_$(u)) \
                  $(foreach r,$(TOP_RUNS),top_$(r))
test_target     = $(if $(filter verilate,$(1)),$(BUILD)/verilator/vtb,$(BUILD)/test/$(1).rc)

.PHONY: all setup lint elab test unit top cases verilate coverage formal mutants clean help FORCE

all: lint elab test

help:
	@echo "make setup | lint | elab | test | unit | top | coverage | formal | mutants | synth | pnr | budgets | between | equiv | gl | clean"

# ============================================================================
# Set-up
# ============================================================================

# NumPy and SciPy for the case generator and the model check, in a virtual
# environment inside the build folder
setup:
	python3 -m venv $(VENV)
	$(VENV)/bin/python -m pip install --quiet --no-cache-dir --disable-pip-version-check numpy scipy
	@$(VENV)/bin/python -c "import sys, numpy, scipy; \
	  print('setup: Python', sys.version.split()[0], 'NumPy', numpy.__version__, 'SciPy', scipy.__version__)"

# ============================================================================
# Lint
# ============================================================================

lint:
	verilator --lint-only -Wall --top-module bcy_top -f $(SIM_LIST)
	slang --top bcy_top -f $(SIM_LIST)

# ============================================================================
# Elaboration check
# ============================================================================

elab:
	$(ELAB_CMD)
	@echo "elab: bcy_top passed, no latch, loop, undriven or multiply driven net"

# ============================================================================
# Tests
# ============================================================================

$(BUILD)/test:
	mkdir -p $@

# Wall time of a run from its start time $(1), beside its exit code
run_seconds = echo $$(( $$(date +%s) - $(1) )) > $(@:.rc=.seconds)

cases: $(CASE_FILES)

$(BUILD)/cases/%/case.txt: $(wildcard dv/gen/*.py)
	$(PYTHON) dv/gen/bcy_gen.py --case $* --out $(BUILD)/cases/$* --seed $(SEED) > /dev/null

unit: $(UNIT_RCS)

$(BUILD)/test/unit_%.rc: FORCE | $(BUILD)/test
	-start=$$(date +%s); $(call sim_cmd,tb_bcy_$*,$(SEED),-f dv/unit/$*/files.f $(MODEL_SRC)) \
	  > $(BUILD)/test/unit_$*.log 2>&1; echo $$? > $@; $(call run_seconds,$$start)
	@echo "unit $*: $$(tail -n 1 $(BUILD)/test/unit_$*.log)"

top: $(TOP_RCS)

$(BUILD)/test/top_%.rc: FORCE $(CASE_FILES) | $(BUILD)/test
	-start=$$(date +%s); $(call sim_cmd,tb,$(subst .,,$(suffix $*)),-f $(SIM_LIST) -f $(TB_LIST) $(MODEL_SRC) \
	  +case=$(BUILD)/cases/$(basename $*) $(ARGS.$*)) > $(BUILD)/test/top_$*.log 2>&1; echo $$? > $@; \
	  $(call run_seconds,$$start)
	@echo "top $*: $$(tail -n 1 $(BUILD)/test/top_$*.log)"

$(BUILD)/verilator/vtb: FORCE | $(BUILD)/test
	-start=$$(date +%s); verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  --top-module tb -Mdir $(BUILD)/verilator -o vtb \
	  -f $(SIM_LIST) -f $(TB_LIST) $(MODEL_SRC) -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
	  > $(BUILD)/test/verilate.log 2>&1; echo $$? > $(BUILD)/test/verilate.rc; \
	  echo $$(( $$(date +%s) - $$start )) > $(BUILD)/test/verilate.seconds

$(BUILD)/test/verilator_smoke.rc: $(BUILD)/verilator/vtb $(CASE_FILES)
	-start=$$(date +%s); $(BUILD)/verilator/vtb +case=$(BUILD)/cases/smoke +seed=$(SEED) \
	  > $(BUILD)/test/verilator_smoke.log 2>&1; echo $$? > $@; $(call run_seconds,$$start)
	@echo "verilator smoke: $$(tail -n 5 $(BUILD)/test/verilator_smoke.log | grep passed)"

verilate: $(BUILD)/test/verilator_smoke.rc

test:
	rm -f $(BUILD)/test/*.rc $(BUILD)/test/*.seconds
	$(MAKE) -j$(JOBS) $(foreach r,$(call longest_first,$(TEST_RUNS)),$(call test_target,$(r)))
	@$(PYTHON) dv/summarize.py $(BUILD)/test $(KNOWN_FAIL)

# ============================================================================
# Coverage
# ============================================================================

COV_DIR        := $(BUILD)/coverage

# Run-once code is compiled without optimization, which cuts the compile
# time to about a third
COV_BUILD      := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
                  --coverage-line --coverage-user -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"

COV_RUNS       := $(foreach r,$(TOP_RUNS),top_$(r)) $(foreach u,$(UNIT_TESTS),unit_$(u))

.PRECIOUS: $(COV_DIR)/unit_%/vtb

$(COV_DIR)/run:
	mkdir -p $@

$(COV_DIR)/tb/vtb: FORCE | $(COV_DIR)/run
	@rm -f $@
	-verilator $(COV_BUILD) --top-module tb -Mdir $(COV_DIR)/tb -o vtb \
	  -f $(SIM_LIST) -f $(TB_LIST) $(MODEL_SRC) > $(COV_DIR)/tb.log 2>&1 \
	  || echo "coverage build of tb failed, see $(COV_DIR)/tb.log"

$(COV_DIR)/unit_%/vtb: FORCE | $(COV_DIR)/run
	@rm -f $@
	-verilator $(COV_BUILD) --top-module tb_bcy_$* -Mdir $(COV_DIR)/unit_$* -o vtb \
	  -f dv/unit/$*/files.f $(MODEL_SRC) > $(COV_DIR)/unit_$*.log 2>&1 \
	  || echo "coverage build of tb_bcy_$* failed, see $(COV_DIR)/unit_$*.log"

# A failing test stops in $$fatal and writes no coverage data. Only the
# plusargs of a run are passed on, because its other arguments are the
# simulator's own options.
$(COV_DIR)/run/top_%.rc: $(COV_DIR)/tb/vtb $(CASE_FILES) | $(COV_DIR)/run
	-start=$$(date +%s); $(COV_DIR)/tb/vtb +case=$(BUILD)/cases/$(basename $*) +seed=$(subst .,,$(suffix $*)) \
	  +verilator+seed+$(subst .,,$(suffix $*)) $(filter +%,$(ARGS.$*)) \
	  +verilator+coverage+file+$(@:.rc=.dat) > $(@:.rc=.log) 2>&1; echo $$? > $@; \
	  $(call run_seconds,$$start)

$(COV_DIR)/run/unit_%.rc: $(COV_DIR)/unit_%/vtb | $(COV_DIR)/run
	-start=$$(date +%s); $(COV_DIR)/unit_$*/vtb +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(@:.rc=.dat) > $(@:.rc=.log) 2>&1; echo $$? > $@; \
	  $(call run_seconds,$$start)

coverage: $(CASE_FILES)
	rm -rf $(COV_DIR)/run $(COV_DIR)/merged.dat $(COV_DIR)/annotated
	$(MAKE) -j$(JOBS) $(foreach r,$(call longest_first,$(COV_RUNS)),$(COV_DIR)/run/$(r).rc)
	-verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/run/*.dat \
	  > $(COV_DIR)/merge.log 2>&1
	-verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 \
	  $(COV_DIR)/merged.dat >> $(COV_DIR)/merge.log 2>&1
	$(PYTHON) dv/coverage/report.py $(COV_DIR)/merged.dat --runs $(COV_DIR)/run \
	  --expect $(COV_RUNS) --known $(KNOWN_FAIL) --detail $(COV_DIR)/uncovered.txt

# ============================================================================
# Formal proofs
# ============================================================================

FORMAL_JOBS    := bcy_fb:fault bcy_fb:result bcy_ttl:prove bcy_dacout:prove \
                  bcy_readout:prove bcy_junction:prove bcy_junction:cover \
                  bcy_traj_jump:formula_a bcy_traj_jump:formula_b \
                  bcy_traj_jump:formula_c bcy_traj_jump:formula_d bcy_traj_jump:jump \
                  bcy_csa_tree:few bcy_csa_tree:hist bcy_csa_tree:mix \
                  bcy_traj:refill bcy_traj:cover \
                  bcy_cam_fifo:idle bcy_cam_fifo:reset \
                  bcy_lane_fault:prove

FORMAL_RCS     := $(foreach j,$(FORMAL_JOBS),$(BUILD)/formal/$(subst :,.,$(j)).rc)

$(BUILD)/formal/%.rc: FORCE
	@mkdir -p $(BUILD)/formal
	-sby -f --prefix $(BUILD)/formal/$* formal/$(basename $*).sby $(subst .,,$(suffix $*)) \
	  > $(BUILD)/formal/$*.log 2>&1; echo $$? > $@
	@echo "formal $*: $$(grep -E 'DONE \(' $(BUILD)/formal/$*.log | tail -n 1)"

formal:
	rm -f $(BUILD)/formal/*.rc
	$(MAKE) -j$(JOBS) $(FORMAL_RCS)
	@passed=0; failed=0; for j in $(FORMAL_JOBS); do \
	  tag=$$(echo $$j | tr ':' '.'); \
	  if [ "$$(cat $(BUILD)/formal/$$tag.rc 2>/dev/null)" = 0 ] && \
	     grep -q 'DONE (PASS' $(BUILD)/formal/$$tag.log; then passed=$$((passed+1)); \
	  else failed=$$((failed+1)); echo "FAIL formal $$tag"; fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed = 0 ]

# ============================================================================
# Mutants (deliberate test bugs, applied to copies)
# ============================================================================

# Units whose own tests pass; their rows of the mutant table run
MUTANT_UNITS   := regs,seq,junction,traj,locate,horner,post,dacout,readout,fb,ttl

# Survivors waived in the mutant README; reported, not failed
MUTANT_KNOWN   :=

# Rows to run, all when empty, and units whose RTL assertions are compiled
# out of the copies, to show that a row is killed by the testbench alone
MUTANT_ROWS      ?=
MUTANT_NO_ASSERT ?=

mutants: cases
	$(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) --jobs $(JOBS) \
	  --unit-cmd '$(call sim_cmd,tb_bcy_{unit},1,-f dv/unit/{unit}/files.f $(MODEL_SRC))' \
	  --top-cmd '$(call sim_cmd,tb,1,-f $(SIM_LIST) -f $(TB_LIST) $(MODEL_SRC) +case=$(BUILD)/cases/{case})' \
	  --build-cmd '$(MUTANT_BUILD)' --known '$(MUTANT_KNOWN)' --times $(RUN_TIMES) \
	  --rows '$(MUTANT_ROWS)' --no-assert '$(MUTANT_NO_ASSERT)'

# ============================================================================
# Implementation
# ============================================================================

IMPL           := $(BUILD)/impl

# The implementation targets take the ASAP7 platform from the OpenROAD flow
# scripts, so they stop at once when FLOW_HOME is not set
ifneq ($(filter synth pnr equiv gl between budgets $(IMPL)/%,$(MAKECMDGOALS)),)
ifeq ($(FLOW_HOME),)
$(error FLOW_HOME must name the flow folder of OpenROAD-flow-scripts, which holds platforms/asap7)
endif
endif

RTL_FILES      := $(shell cat $(RTL_LIST))
PNR_UNITS      ?= fb dacout seq traj regs ttl horner locate junction readout post cam

# Allowance at each join of two units (ps) and load of each reading unit on
# an output (fF), for the port budgets
BUDGET_JOIN    ?= 20
BUDGET_LOAD    ?= 8

.PHONY: synth pnr equiv gl between budgets
.PRECIOUS: $(IMPL)/synth/%/done $(IMPL)/pnr/%/done $(IMPL)/equiv/%/status
.SECONDEXPANSION:

# Unit outputs that reach another unit through logic, timed by the
# synthesis of the top
$(IMPL)/synth/top/unit_outputs.tsv: $(RTL_FILES) syn/unit_outputs.py
	mkdir -p $(@D)
	$(PYTHON) syn/unit_outputs.py --out $@

# Full top at the slow corner
$(IMPL)/synth/top/bcy_top.v: $(RTL_FILES) syn/constraints.sdc tools/synth.tcl \
                             $(IMPL)/synth/top/unit_outputs.tsv
	$(call synth_cmd,bcy_top,$(RTL_LIST),$(IMPL)/synth/top,plain)

synth: $(IMPL)/synth/top/bcy_top.v
	@cat $(IMPL)/synth/top/results.txt $(IMPL)/synth/top/failing_by_unit.txt
	@if grep -q "NOT TIMED" $(IMPL)/synth/top/failing_by_unit.txt; then \
	  echo "FAIL synth: a path between units was not timed"; exit 1; fi

# Each unit alone, with the reference and stages for the equivalence check
$(IMPL)/synth/%/done: $(RTL_FILES) syn/constraints.sdc syn/budgets.sdc tools/synth.tcl
	$(call synth_cmd,bcy_$*,$(RTL_LIST),$(IMPL)/synth/$*,proof)
	@touch $@

$(IMPL)/pnr/%/done: $(IMPL)/synth/%/done syn/config.mk $$(wildcard syn/$$*/config.mk)
	rm -rf $(IMPL)/pnr/$*
	mkdir -p $(IMPL)/pnr
	$(call pnr_cmd,$*,$(IMPL)/synth/$*/bcy_$*.v,$(IMPL)/pnr/$*)
	@# Stage databases run to gigabytes; the final layout and reports stay
	cd $(IMPL)/pnr/$*/results/asap7/bcy_$* && \
	  rm -f */[1-5]_*.odb */6_1_*.odb */6_1_merged.gds */6_final.def */route.guide
	@touch $@

# A failed proof still leaves its status for the table
$(IMPL)/equiv/%/status: $(IMPL)/pnr/%/done
	-@$(call equiv_cmd,bcy_$*,$(IMPL)/synth/$*,$(IMPL)/pnr/$*/results/asap7/bcy_$*/base/6_final.v,$(IMPL)/equiv/$*)

pnr: $(foreach u,$(PNR_UNITS),$(IMPL)/pnr/$(u)/done)
	$(PYTHON) syn/pnr_summary.py --pnr $(IMPL)/pnr --equiv $(IMPL)/equiv \
	  --out $(IMPL)/pnr/summary.txt $(PNR_UNITS)

equiv: $(foreach u,$(PNR_UNITS),$(IMPL)/equiv/$(u)/status)
	$(PYTHON) syn/pnr_summary.py --pnr $(IMPL)/pnr --equiv $(IMPL)/equiv \
	  --require-equiv --out $(IMPL)/equiv/summary.txt $(PNR_UNITS)

# Paths between the routed units, on the top synthesized with every unit as
# a black box. Run after pnr; a unit without a finished layout fails it.
BETWEEN_DIR    := $(IMPL)/between
BETWEEN_PNR    ?= $(IMPL)/pnr
TOP_MODULES    := $(foreach unit,fb dacout seq traj regs ttl horner locate junction readout post cam,bcy_$(unit))

$(BETWEEN_DIR)/bcy_top.v: $(RTL_FILES)
	$(call between_top_cmd,$(RTL_LIST),$(TOP_MODULES),$@)

between: $(BETWEEN_DIR)/bcy_top.v
	BETWEEN_TOP=$< BETWEEN_PNR=$(BETWEEN_PNR) BETWEEN_OUT=$(BETWEEN_DIR) \
	  BETWEEN_SDC=syn/constraints.sdc BETWEEN_LIBS_WC='$(SYNTH_LIBS)' \
	  BETWEEN_LIBS_BC='$(subst _SS_,_FF_,$(SYNTH_LIBS))' \
	  $(call between_cmd,syn/between_units.tcl,$(BETWEEN_DIR)/between.log)
	@grep -q '^PASS' $(BETWEEN_DIR)/summary.txt || \
	  { echo "FAIL between: see $(BETWEEN_DIR)/summary.txt"; exit 1; }

# Budgets of the ports between units from the delays of the routed units.
# They rewrite syn/budgets.sdc, after which every unit is laid out again.
BUDGET_DIR     := $(IMPL)/budgets
sdc_value       = $(shell sed -n 's/^set $(1) *//p' syn/constraints.sdc)

$(BUDGET_DIR)/%.tsv: $(IMPL)/pnr/%/done syn/port_delays.tcl
	mkdir -p $(@D)
	$(call port_delays_cmd,bcy_$*,$(IMPL)/pnr/$*/results/asap7/bcy_$*/base,$@)

budgets: $(foreach u,$(PNR_UNITS),$(BUDGET_DIR)/$(u).tsv)
	$(PYTHON) syn/budgets.py --period $(call sdc_value,clock_period) \
	  --margin $(call sdc_value,setup_margin) --external $(call sdc_value,output_max) \
	  --join $(BUDGET_JOIN) --load $(BUDGET_LOAD) \
	  --out syn/budgets.sdc --table $(BUDGET_DIR)/nets.tsv $^

# A change meant to keep behavior is proved by the reference of the current
# RTL of one module against the netlist of the same module synthesized from
# revision EQUIV_BASE (make build/impl/base/ad871ad/equiv/bcy_junction/status)
EQUIV_BASE     ?= ad871ad
BASE_DIR       := $(IMPL)/base/$(EQUIV_BASE)

.PRECIOUS: $(BASE_DIR)/synth/%/done $(BASE_DIR)/current/%/done

$(BASE_DIR)/bcy.f:
	rm -rf $(BASE_DIR)/rtl
	mkdir -p $(BASE_DIR)
	git archive $(EQUIV_BASE) rtl | tar -x -C $(BASE_DIR)
	sed 's|^rtl/|$(BASE_DIR)/rtl/|' $(BASE_DIR)/rtl/bcy.f > $@

$(BASE_DIR)/synth/%/done: $(BASE_DIR)/bcy.f syn/constraints.sdc tools/synth.tcl
	$(call synth_cmd,$*,$(BASE_DIR)/bcy.f,$(BASE_DIR)/synth/$*,proof)
	@touch $@

$(BASE_DIR)/current/%/done: $(RTL_FILES) syn/constraints.sdc tools/synth.tcl
	$(call synth_cmd,$*,$(RTL_LIST),$(BASE_DIR)/current/$*,proof)
	@touch $@

$(BASE_DIR)/equiv/%/status: $(BASE_DIR)/current/%/done $(BASE_DIR)/synth/%/done
	-@$(call equiv_base_cmd,$*,$(BASE_DIR)/current/$*,$(BASE_DIR)/synth/$*,$(BASE_DIR)/equiv/$*)

# Synthesized top from unknown state through reset, then the smoke case on
# it with the testbench checking at the ports only
GL_DIR         := $(BUILD)/gl
GL_CASE        := smoke
GL_SEED        := 1

$(GL_DIR):
	mkdir -p $@

$(GL_DIR)/reset.rc: $(IMPL)/synth/top/bcy_top.v FORCE | $(GL_DIR)
	-$(call gl_cmd,$<,tb_gl_reset,dv/gl/tb_gl_reset.sv) > $(GL_DIR)/reset.log 2>&1; \
	  echo $$? > $@
	@echo "gl reset: $$(grep -E '^(PASS|FAIL)' $(GL_DIR)/reset.log | tail -n 1)"

$(GL_DIR)/$(GL_CASE).rc: $(IMPL)/synth/top/bcy_top.v $(BUILD)/cases/$(GL_CASE)/case.txt \
                         FORCE | $(GL_DIR)
	-@start=$$(date +%s); \
	  $(call gl_tb_cmd,$<,tb,$(GL_SEED),-f $(TB_LIST) $(MODEL_SRC) \
	    +case=$(BUILD)/cases/$(GL_CASE) +seed=$(GL_SEED)) > $(GL_DIR)/$(GL_CASE).log 2>&1; \
	  echo $$? > $@; \
	  echo "wall time: $$(( $$(date +%s) - start )) s" >> $(GL_DIR)/$(GL_CASE).log
	@echo "gl $(GL_CASE): $$(grep -E 'passed, .* failed|^run:|^wall time' \
	  $(GL_DIR)/$(GL_CASE).log | tr '\n' ' ')"

gl: $(GL_DIR)/reset.rc $(GL_DIR)/$(GL_CASE).rc
	@failed=0; for run in reset $(GL_CASE); do \
	  if [ "$$(cat $(GL_DIR)/$$run.rc)" != 0 ]; then echo "FAIL gl $$run"; failed=1; fi; \
	done; [ $$failed = 0 ]

# ============================================================================
# Housekeeping
# ============================================================================

clean:
	rm -rf $(BUILD)
