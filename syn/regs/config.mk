# ============================================================================
# config.mk : layout settings of bcy_regs
# ============================================================================

# The camera registers bring the unit to 13,871 port bits, more than the die
# edge of the default utilization holds even with a pin on every track, so
# the core is made larger to lengthen the edge.
export CORE_UTILIZATION = 40
