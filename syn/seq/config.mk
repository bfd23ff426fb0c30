# ============================================================================
# config.mk : layout settings of bcy_seq
# ============================================================================

# The unit is nearly all instruction memory, with few cells between 32
# macros. With 2 um halos the clock and the macro pins are reached only by
# detours (230 ps slew and 400 ps of extra latency at the macros), and at
# the default density the cells pile up beside the macro pins, where the
# router cannot clear the shorts. Wider halos leave routing channels and
# the lower density spreads the cells.
export MACRO_PLACE_HALO = 10 10
export PLACE_DENSITY    = 0.30
