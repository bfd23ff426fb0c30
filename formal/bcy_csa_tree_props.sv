// ============================================================================
// bcy_csa_tree_props.sv : carry-save tree sum check
// ============================================================================

module bcy_csa_tree_props #(
    parameter int unsigned W    = 8,
    parameter int unsigned N_IN = 3
) (
    input logic [N_IN-1:0][W-1:0] i_ops,
    input logic [   W-1:0]        i_sum,
    input logic [   W-1:0]        i_carry
);

  // ==========================================================================
  // Reference sum
  // ==========================================================================

  logic [W-1:0] op_total;

  always_comb begin
    op_total = '0;
    for (int i = 0; i < N_IN; i++) begin
      op_total = op_total + i_ops[i];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // The tree has no clock. The proof checks the immediate form in every
  // step, and simulation defers it to the end of the time step to avoid
  // firing on a partly settled input.
`ifdef FORMAL
  always_comb begin
    a_sum_equal : assert (W'(i_sum + i_carry) == op_total);
  end
`else
  always_comb begin
    a_sum_equal : assert final (W'(i_sum + i_carry) == op_total);
  end
`endif

endmodule

bind bcy_csa_tree bcy_csa_tree_props #(
    .W   (W),
    .N_IN(N_IN)
) u_csa_tree_props (
    .i_ops  (i_ops),
    .i_sum  (o_sum),
    .i_carry(o_carry)
);
