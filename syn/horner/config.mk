# ============================================================================
# config.mk : layout settings of bcy_horner
# ============================================================================

# The 16 pipelines read their coefficient macros with short paths into the
# first multiply stage, and the hold repair before routing left 2.5 ps of
# hold violation at the fast corner after extraction. A wider margin at
# repair covers the difference between the two.
export HOLD_SLACK_MARGIN = 20
