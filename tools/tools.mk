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
