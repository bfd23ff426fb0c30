# ============================================================================
# M34.ys : fault-kind reset mutant against the original pipeline
# ============================================================================

# Run from the repository root. Both sides are the pipeline inside
# bcy_m34_wrap, which reads the fault kind only with a valid candidate, as
# the fault pick of bcy_post does. The gate is the original with the row's
# line changed, written under build/ and checked to differ before reading.

# Gold
read_slang -D SYNTHESIS --top bcy_m34_wrap rtl/bcy_pkg.sv rtl/bcy_ram_1r1w.sv rtl/bcy_csa_tree.sv rtl/bcy_post_nbr.sv rtl/bcy_post_hist.sv rtl/bcy_post_calc.sv rtl/bcy_post_pipe.sv dv/mutants/eqy/bcy_m34_wrap.sv
prep -flatten -top bcy_m34_wrap
memory_map
opt_clean
rename bcy_m34_wrap gold
design -stash gold

# Gate
!mkdir -p build/survivors && sed "s/cand_step_r  <= 1'b0;/cand_step_r  <= 1'b1;/" rtl/bcy_post_pipe.sv > build/survivors/M34_bcy_post_pipe.sv
!grep -q "cand_step_r  <= 1'b1;" build/survivors/M34_bcy_post_pipe.sv
read_slang -D SYNTHESIS --top bcy_m34_wrap rtl/bcy_pkg.sv rtl/bcy_ram_1r1w.sv rtl/bcy_csa_tree.sv rtl/bcy_post_nbr.sv rtl/bcy_post_hist.sv rtl/bcy_post_calc.sv build/survivors/M34_bcy_post_pipe.sv dv/mutants/eqy/bcy_m34_wrap.sv
prep -flatten -top bcy_m34_wrap
memory_map
opt_clean
rename bcy_m34_wrap gate
design -stash gate

# Every signal of one name is proved equal by induction over all of them.
# The blacklist leaves out the mutated register and the unmasked fault
# kind, which differ in the cycle after a reset.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist dv/mutants/eqy/M34.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
