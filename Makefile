# ============================================================================
# Makefile : lint, elaboration, tests and implementation runs
# ============================================================================

include tools/tools.mk

BUILD          ?= build
PYTHON         ?= python3
SEED           ?= 1
JOBS           ?= $(shell nproc)

RTL_LIST       := rtl/bcy.f
SIM_LIST       := rtl/bcy_sim.f
TB_LIST        := dv/tb/tb.f
MODEL_SRC      := dv/model/bcy_model.c

# ----------------------------------------------------------------------------
# Test lists
# ----------------------------------------------------------------------------

# Unit testbenches in dv/unit/<name>/ with top tb_bcy_<name>
UNIT_TESTS     := locate horner

# Top-level cases generated into $(BUILD)/cases/<name>; name:seed:plusargs
TOP_TESTS      := smoke:1: \
                  lanes8:2: \
                  knots:3: \
                  accuracy:4: \
                  throughput:5: \
                  smoke:6:+reset_mid=1 \
                  smoke:7:+dac_stress=1

# Tests that fail today and are listed in the README's known issues; they
# run and are reported, but do not fail the suite
KNOWN_FAIL     :=

.PHONY: all lint elab test unit top cases verilate clean help

all: lint elab test

help:
	@echo "make lint | elab | test | unit | top | synth | pnr | clean"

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

# ============================================================================
# Tests
# ============================================================================

$(BUILD)/test:
	mkdir -p $@

cases:
	@for t in $(sort $(foreach t,$(TOP_TESTS),$(word 1,$(subst :, ,$(t))))); do \
	  $(PYTHON) dv/gen/bcy_gen.py --case $$t --out $(BUILD)/cases/$$t --seed $(SEED) || exit 1; \
	done

unit: | $(BUILD)/test
	@for u in $(UNIT_TESTS); do \
	  echo "== unit $$u"; \
	  $(call sim_cmd,tb_bcy_$$u,$(SEED),-f dv/unit/$$u/files.f $(MODEL_SRC)) \
	    > $(BUILD)/test/unit_$$u.log 2>&1; \
	  echo $$? > $(BUILD)/test/unit_$$u.rc; \
	  tail -n 3 $(BUILD)/test/unit_$$u.log; \
	done

top: cases | $(BUILD)/test
	@for spec in $(TOP_TESTS); do \
	  name=$$(echo $$spec | cut -d: -f1); seed=$$(echo $$spec | cut -d: -f2); \
	  args=$$(echo $$spec | cut -d: -f3- | tr ':' ' '); \
	  tag=$$name.$$seed; \
	  echo "== top $$tag $$args"; \
	  $(call sim_cmd,tb,$$seed,-f $(SIM_LIST) -f $(TB_LIST) $(MODEL_SRC) +case=$(BUILD)/cases/$$name $$args) \
	    > $(BUILD)/test/top_$$tag.log 2>&1; \
	  echo $$? > $(BUILD)/test/top_$$tag.rc; \
	  tail -n 3 $(BUILD)/test/top_$$tag.log; \
	done

verilate: cases | $(BUILD)/test
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb -Mdir $(BUILD)/verilator -o vtb \
	  -f $(SIM_LIST) -f $(TB_LIST) $(MODEL_SRC) -CFLAGS -O1 \
	  > $(BUILD)/test/verilate.log 2>&1; echo $$? > $(BUILD)/test/verilate.rc
	$(BUILD)/verilator/vtb +case=$(BUILD)/cases/smoke +seed=$(SEED) \
	  > $(BUILD)/test/verilator_smoke.log 2>&1; echo $$? > $(BUILD)/test/verilator_smoke.rc
	@tail -n 3 $(BUILD)/test/verilator_smoke.log

test: unit top verilate
	@$(PYTHON) dv/summarize.py $(BUILD)/test $(KNOWN_FAIL)

# ============================================================================
# Housekeeping
# ============================================================================

clean:
	rm -rf $(BUILD)
