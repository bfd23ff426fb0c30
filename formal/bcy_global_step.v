// ============================================================================
// bcy_global_step.v : value of the last global step
// ============================================================================

// Read with read_verilog -formal, because read_slang has no global clock.
// The formal models take it as a black box of fixed width.
module bcy_global_step (
    input      [7:0] i_value,
    output reg [7:0] o_last,
    output reg       o_first
);

  initial o_first = 1'b1;

  always @($global_clock) begin
    o_last  <= i_value;
    o_first <= 1'b0;
  end

endmodule
