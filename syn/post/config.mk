# ============================================================================
# config.mk : layout settings of bcy_post
# ============================================================================

# With the default margin of 5 ps the unit missed hold at the slow corner by
# 0.7 ps after extraction, on a path between its own registers, so the hold
# repair gets a wider margin here.
export HOLD_SLACK_MARGIN = 15
