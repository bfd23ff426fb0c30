# ============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# ============================================================================

SIM            ?= poppy
SYNTH          ?= gatesyn
EQUIV          ?= eqcheck
ROUTER         ?= laypnr

# Simulate FILES with top TOP and seed SEED; extra arguments in SIM_ARGS
sim_cmd = $(SIM) sim --top $(1) --seed $(2) $(3)

# Elaboration check with chip rules, macros' models trusted
ELAB_CMD = $(SYNTH) lint --top bcy_top --rules chip --no-latches \
           --ours rtl/sim/fakeram7_256x256.sv -f rtl/bcy.f

# Compile without running, for the mutant build check
MUTANT_BUILD = {command} --lint-only

# ----------------------------------------------------------------------------
# Implementation
# ----------------------------------------------------------------------------

ASAP7_DIR      ?= $(FLOW_HOME)/platforms/asap7
ASAP7_NLDM      = $(ASAP7_DIR)/lib/NLDM
ASAP7_MODELS    = $(ASAP7_DIR)/verilog/stdcell

# Slow corner, RVT, macros last
SYNTH_LIBS      = $(ASAP7_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(ASAP7_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(ASAP7_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_NLDM)/fakeram7_256x256.lib
SYNTH_DONT_USE  = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS  ?= 4
PNR_CORES      ?= 2
EQUIV_BUDGET   ?= 3600
ROUTER_EXE      = $(shell command -v $(ROUTER))
GL_MODELS       = $(wildcard $(ASAP7_MODELS)/*_RVT_*.v) $(ASAP7_MODELS)/empty.v

# Synthesize module $(1) from list $(2) into folder $(3); $(4) = proof adds
# the reference and stages for the equivalence check. A constraint that
# gatesyn could not run is only a warning there (SDC-002), so it fails here.
synth_cmd = mkdir -p $(3) && \
            SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
            SYNTH_THREADS=$(SYNTH_THREADS) \
            $(SYNTH) tools/synth.tcl $(1) $(2) syn/constraints.sdc $(3) $(4) \
            > $(3)/synth.log 2>&1 && \
            { grep -h "FLOW-040" $(3)/synth.log || true; } && \
            { ! grep -h "SDC-002" $(3)/synth.log; }

# Lay out unit $(1) from netlist $(2) in folder $(3) with the stock flow,
# whose steps must run one at a time
pnr_cmd = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
          DESIGN_CONFIG=$(abspath syn/config.mk) UNIT=$(1) \
          NETLIST=$(abspath $(2)) WORK_HOME=$(abspath $(3)) \
          OPENROAD_EXE=$(ROUTER_EXE) \
          NUM_CORES=$(PNR_CORES) finish \
          > $(3).log 2>&1

# Units whose reference keeps an x that no register can take, proved with
# the x free all the same
EQUIV_X_FREE   ?= bcy_dacout bcy_traj

# Settings of an equivalence run of module $(1)
equiv_env = EQUIV=$(EQUIV) SYNTH_LIBS='$(SYNTH_LIBS)' EQCHECK_BUDGET=$(EQUIV_BUDGET) \
            EQCHECK_GOLDEN_X=$(if $(filter $(1),$(EQUIV_X_FREE)),free)

# Prove netlist $(3) of module $(1) against the reference in synthesis
# folder $(2), working in folder $(4)
equiv_cmd = $(call equiv_env,$(1)) tools/eqcheck.sh routed $(1) $(2) $(3) $(4)

# Simulate netlist $(1) from unknown state under testbench $(2) of file $(3)
gl_cmd = $(SIM) sim --top $(2) -nospecify --threads 2 rtl/bcy_pkg.sv \
         $(GL_MODELS) rtl/sim/fakeram7_256x256.sv $(1) $(3)

# Run the top-level testbench $(2) with seed $(3) on netlist $(1), checking
# at the ports only; $(4) holds the testbench files and plusargs
gl_tb_cmd = $(SIM) sim --top $(2) --seed $(3) -nospecify --threads 2 \
            +define+TB_PORTS_ONLY rtl/bcy_pkg.sv $(GL_MODELS) \
            rtl/sim/fakeram7_256x256.sv $(1) $(4)

# Start every register of bcy_top from a random value
sim_random_init = --two-state=random:$(1) --two-state-module bcy_top

# Prove the reference in synthesis folder $(2) of module $(1) against the
# netlist of an earlier RTL in synthesis folder $(3), working in folder $(4)
equiv_base_cmd = $(call equiv_env,$(1)) tools/eqcheck.sh base $(1) $(2) $(3) $(4)

# ----------------------------------------------------------------------------
# Timing between units
# ----------------------------------------------------------------------------

# Top level alone from list $(1), every module of $(2) left as a black box,
# into netlist $(3)
between_top_cmd = mkdir -p $(dir $(3)) && \
                  $(SYNTH) --top bcy_top $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
                  $(foreach module,$(2),--blackbox $(module)) -o $(3) -f $(1) \
                  > $(basename $(3)).log 2>&1

# Run timing script $(1) on the assembled top, log to $(2)
between_cmd = $(ROUTER) -exit $(1) > $(2) 2>&1

# Delays behind the ports of module $(1), laid out in results folder $(2),
# into table $(3)
port_delays_cmd = PORT_DELAYS_MODULE=$(1) PORT_DELAYS_RESULTS=$(2) PORT_DELAYS_OUT=$(3) \
                  PORT_DELAYS_LIBS='$(SYNTH_LIBS)' \
                  $(ROUTER) -exit syn/port_delays.tcl > $(basename $(3)).log 2>&1
