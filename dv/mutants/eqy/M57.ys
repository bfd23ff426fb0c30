# ============================================================================
# M57.ys : loop bound mutant of the pre-emphasis pieces
# ============================================================================

# Run from the repository root. The extra iteration writes the top piece,
# which the statement after the loop writes again. The gate is the original
# with the row's line changed, written under build/ and checked to differ
# before reading.

# Gold
read_slang -D SYNTHESIS --top bcy_post_calc rtl/bcy_pkg.sv rtl/bcy_csa_tree.sv rtl/bcy_post_calc.sv
prep -flatten -top bcy_post_calc
memory_map
opt_clean
rename bcy_post_calc gold
design -stash gold

# Gate
!mkdir -p build/survivors && sed "s/for (int i = 0; i < N_W_PIECES - 1; i++) begin/for (int i = 0; i <= N_W_PIECES - 1; i++) begin/" rtl/bcy_post_calc.sv > build/survivors/M57_bcy_post_calc.sv
!grep -q "for (int i = 0; i <= N_W_PIECES - 1; i++) begin" build/survivors/M57_bcy_post_calc.sv
read_slang -D SYNTHESIS --top bcy_post_calc rtl/bcy_pkg.sv rtl/bcy_csa_tree.sv build/survivors/M57_bcy_post_calc.sv
prep -flatten -top bcy_post_calc
memory_map
opt_clean
rename bcy_post_calc gate
design -stash gate

# Every signal of one name is proved equal by induction over all of them
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
