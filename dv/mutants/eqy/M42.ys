# ============================================================================
# M42.ys : staging busy-flag mutant against the original stage
# ============================================================================

# Run from the repository root. cand_busy_r feeds only assertions, which
# synthesis leaves out, so both sides are read as synthesis reads them. The
# gate is the original with the row's line changed, written under build/
# and checked to differ before reading.

# Gold
read_slang -D SYNTHESIS --top bcy_traj_stage rtl/bcy_pkg.sv rtl/bcy_traj_plan.sv rtl/bcy_traj_stage.sv
prep -flatten -top bcy_traj_stage
memory_map
opt_clean
rename bcy_traj_stage gold
design -stash gold

# Gate
!mkdir -p build/survivors && sed "s/cand_busy_nxt = cand_busy_r \& ~(i_cand_load \& ~cand_fast_r);/cand_busy_nxt = cand_busy_r \& (i_cand_load \& ~cand_fast_r);/" rtl/bcy_traj_stage.sv > build/survivors/M42_bcy_traj_stage.sv
!grep -q "cand_busy_nxt = cand_busy_r & (i_cand_load & ~cand_fast_r);" build/survivors/M42_bcy_traj_stage.sv
read_slang -D SYNTHESIS --top bcy_traj_stage rtl/bcy_pkg.sv rtl/bcy_traj_plan.sv build/survivors/M42_bcy_traj_stage.sv
prep -flatten -top bcy_traj_stage
memory_map
opt_clean
rename bcy_traj_stage gate
design -stash gate

# Every signal of one name is proved equal by induction over all of them.
# The blacklist leaves out the mutated flags and o_go_busy, whose only
# reader is the assertion a_go_staged of bcy_traj_lane.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/eqy/M42.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
