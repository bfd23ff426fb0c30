# ============================================================================
# M32.sby : decision reset mutant against the original lane
# ============================================================================

# Run from the repository root. The gate is the original lane with the
# row's line changed and the module renamed, written into the job's own copy
# of the sources and checked to differ before reading. This row is not an
# eqy job, because dec_cand_r itself differs after reset and a partition
# cannot carry the invariant that ties it to dec_valid_r.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
!sed -e "s/dec_cand_r    <= 1'b0;/dec_cand_r    <= 1'b1;/" -e "s/^module bcy_junction_lane$/module bcy_junction_lane_m32/" rtl/bcy_junction_lane.sv > rtl/bcy_junction_lane_m32.sv
!grep -q "dec_cand_r    <= 1'b1;" rtl/bcy_junction_lane_m32.sv
!grep -q "^module bcy_junction_lane_m32$" rtl/bcy_junction_lane_m32.sv
read_slang -D SYNTHESIS --top bcy_m32_miter rtl/bcy_pkg.sv rtl/bcy_junction_pkg.sv rtl/bcy_junction_queue.sv rtl/bcy_junction_stamp.sv rtl/bcy_junction_arm.sv rtl/bcy_junction_play.sv rtl/bcy_junction_correct.sv rtl/bcy_junction_lane.sv rtl/bcy_junction_lane_m32.sv dv/mutants/eqy/bcy_m32_miter.sv
prep -flatten -top bcy_m32_miter

[files]
rtl/bcy_pkg.sv                  rtl/bcy_pkg.sv
rtl/bcy_junction_pkg.sv         rtl/bcy_junction_pkg.sv
rtl/bcy_junction_queue.sv       rtl/bcy_junction_queue.sv
rtl/bcy_junction_stamp.sv       rtl/bcy_junction_stamp.sv
rtl/bcy_junction_arm.sv         rtl/bcy_junction_arm.sv
rtl/bcy_junction_play.sv        rtl/bcy_junction_play.sv
rtl/bcy_junction_correct.sv     rtl/bcy_junction_correct.sv
rtl/bcy_junction_lane.sv        rtl/bcy_junction_lane.sv
dv/mutants/eqy/bcy_m32_miter.sv dv/mutants/eqy/bcy_m32_miter.sv
