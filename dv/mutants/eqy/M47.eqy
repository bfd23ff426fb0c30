# ============================================================================
# M47.eqy : stage timer reset mutant against the original lane
# ============================================================================

# Run from the repository root. The gate is the original with the row's
# line changed, written under build/ and checked to differ before reading.
# The queue, stamp, arm, play and correction blocks are the same files in
# both and are taken as black boxes.

[gold]
read_slang -D SYNTHESIS --blackboxed-module bcy_junction_queue --blackboxed-module bcy_junction_stamp --blackboxed-module bcy_junction_arm --blackboxed-module bcy_junction_play --blackboxed-module bcy_junction_correct --top bcy_junction_lane rtl/bcy_pkg.sv rtl/bcy_junction_pkg.sv rtl/bcy_junction_queue.sv rtl/bcy_junction_stamp.sv rtl/bcy_junction_arm.sv rtl/bcy_junction_play.sv rtl/bcy_junction_correct.sv rtl/bcy_junction_lane.sv
prep -top bcy_junction_lane

[gate]
!mkdir -p build/survivors/eqy && sed "s/      jump_wait_r  <= 1'b0;/      jump_wait_r  <= 1'b1;/" rtl/bcy_junction_lane.sv > build/survivors/eqy/M47_bcy_junction_lane.sv
!grep -q "jump_wait_r  <= 1'b1;" build/survivors/eqy/M47_bcy_junction_lane.sv
read_slang -D SYNTHESIS --blackboxed-module bcy_junction_queue --blackboxed-module bcy_junction_stamp --blackboxed-module bcy_junction_arm --blackboxed-module bcy_junction_play --blackboxed-module bcy_junction_correct --top bcy_junction_lane rtl/bcy_pkg.sv rtl/bcy_junction_pkg.sv rtl/bcy_junction_queue.sv rtl/bcy_junction_stamp.sv rtl/bcy_junction_arm.sv rtl/bcy_junction_play.sv rtl/bcy_junction_correct.sv build/survivors/eqy/M47_bcy_junction_lane.sv
prep -top bcy_junction_lane

# Not the sat strategy, which passes every partition that holds a flop
[strategy sby]
use sby
depth 10
