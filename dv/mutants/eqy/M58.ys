# ============================================================================
# M58.ys : pass-on loop bound mutant of the carry-save tree
# ============================================================================

# Run from the repository root. The extra iteration writes level[N_OUT], an
# index outside the array, which assigns nothing. The tree is proved in each
# module that instantiates it. The gate tree is the original with the row's
# line changed, written under build/ and checked to differ before reading.

# Gate tree
!mkdir -p build/survivors && sed "s/for (int i = 2 \* N_GROUPS; i < N_OUT; i++) begin/for (int i = 2 \* N_GROUPS; i <= N_OUT; i++) begin/" rtl/bcy_csa_tree.sv > build/survivors/M58_bcy_csa_tree.sv
!grep -q "for (int i = 2 \* N_GROUPS; i <= N_OUT; i++) begin" build/survivors/M58_bcy_csa_tree.sv

# bcy_post_mix_sum
design -reset
read_slang -D SYNTHESIS --top bcy_post_mix_sum rtl/bcy_pkg.sv rtl/bcy_csa_tree.sv rtl/bcy_post_mix_sum.sv
prep -flatten -top bcy_post_mix_sum
memory_map
opt_clean
rename bcy_post_mix_sum gold
design -stash gold
read_slang -D SYNTHESIS --top bcy_post_mix_sum rtl/bcy_pkg.sv build/survivors/M58_bcy_csa_tree.sv rtl/bcy_post_mix_sum.sv
prep -flatten -top bcy_post_mix_sum
memory_map
opt_clean
rename bcy_post_mix_sum gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert

# bcy_post_calc
design -reset
read_slang -D SYNTHESIS --top bcy_post_calc rtl/bcy_pkg.sv rtl/bcy_csa_tree.sv rtl/bcy_post_calc.sv
prep -flatten -top bcy_post_calc
memory_map
opt_clean
rename bcy_post_calc gold
design -stash gold
read_slang -D SYNTHESIS --top bcy_post_calc rtl/bcy_pkg.sv build/survivors/M58_bcy_csa_tree.sv rtl/bcy_post_calc.sv
prep -flatten -top bcy_post_calc
memory_map
opt_clean
rename bcy_post_calc gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert

# bcy_post_hist
design -reset
read_slang -D SYNTHESIS --top bcy_post_hist rtl/bcy_pkg.sv rtl/bcy_ram_1r1w.sv rtl/bcy_csa_tree.sv rtl/bcy_post_hist.sv
prep -flatten -top bcy_post_hist
memory_map
opt_clean
rename bcy_post_hist gold
design -stash gold
read_slang -D SYNTHESIS --top bcy_post_hist rtl/bcy_pkg.sv rtl/bcy_ram_1r1w.sv build/survivors/M58_bcy_csa_tree.sv rtl/bcy_post_hist.sv
prep -flatten -top bcy_post_hist
memory_map
opt_clean
rename bcy_post_hist gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
