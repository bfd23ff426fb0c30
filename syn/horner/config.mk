# ============================================================================
# config.mk : layout settings of bcy_horner
# ============================================================================

# The 16 pipelines read their coefficient macros with short paths into the
# first multiply stage, and the hold repair before routing left a few ps of
# hold violation at the fast corner after extraction (2.5 ps with a margin
# of 5 ps, 4.3 ps with 20 ps once the slot tag output was added). A wider
# margin at repair covers the difference between the two.
export HOLD_SLACK_MARGIN = 30
