# ============================================================================
# config.mk : layout settings of bcy_traj
# ============================================================================

# With the default margin of 5 ps the hold repair before routing left 0.7 ps
# of hold violation at the fast corner after extraction, on the release 1.3
# RTL. A wider margin at repair covers the difference between the two.
export HOLD_SLACK_MARGIN = 20
