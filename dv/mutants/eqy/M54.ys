# ============================================================================
# M54.ys : segment allowance clamp mutant against the original buffer
# ============================================================================

# Run from the repository root. The clamp differs only where the sum equals
# N_BUF, and there both arms give N_BUF. The gate is the original with the
# row's line changed, written under build/ and checked to differ before
# reading.

# Gold
read_slang -D SYNTHESIS --top bcy_traj_ahead rtl/bcy_pkg.sv rtl/bcy_traj_ahead.sv
prep -flatten -top bcy_traj_ahead
memory_map
opt_clean
rename bcy_traj_ahead gold
design -stash gold

# Gate
!mkdir -p build/survivors && sed "s/allow_r <= allow_sum > 3'(N_BUF) ? 2'(N_BUF) : allow_sum\[1:0\];/allow_r <= allow_sum >= 3'(N_BUF) ? 2'(N_BUF) : allow_sum[1:0];/" rtl/bcy_traj_ahead.sv > build/survivors/M54_bcy_traj_ahead.sv
!grep -q "allow_r <= allow_sum >= 3'(N_BUF) ? 2'(N_BUF) : allow_sum\[1:0\];" build/survivors/M54_bcy_traj_ahead.sv
read_slang -D SYNTHESIS --top bcy_traj_ahead rtl/bcy_pkg.sv build/survivors/M54_bcy_traj_ahead.sv
prep -flatten -top bcy_traj_ahead
memory_map
opt_clean
rename bcy_traj_ahead gate
design -stash gate

# Every signal of one name is proved equal by induction over all of them
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
