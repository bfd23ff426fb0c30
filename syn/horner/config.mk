# ============================================================================
# config.mk : layout settings of bcy_horner
# ============================================================================

# The coefficient macros take their write data from registers over short
# paths, and the clock reaches the macros later than the registers. With
# the default margin of 5 ps the hold repair before routing left 10.9 ps of
# hold violation on these paths at the fast corner after extraction, and
# with 30 ps the unit meets hold there by 10.4 ps.
export HOLD_SLACK_MARGIN = 30
