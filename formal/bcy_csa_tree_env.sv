// ============================================================================
// bcy_csa_tree_env.sv : carry-save trees at several sizes
// ============================================================================

module bcy_csa_tree_env #(
    parameter int unsigned N_POINTS = 9,
    parameter int unsigned POINT_W[N_POINTS] = '{8, 8, 8, 8, 8, 62, 62, 8, 4},
    parameter int unsigned POINT_N[N_POINTS] = '{2, 3, 4, 5, 7, 4, 7, 18, 36},
    parameter int unsigned POINT_FIRST = 0,
    parameter int unsigned POINT_LAST = N_POINTS - 1,
    localparam int unsigned TOTAL_W = bits_before(POINT_W, POINT_N, N_POINTS)
) (
    input logic [TOTAL_W-1:0] i_ops
);

  // ==========================================================================
  // Operand layout
  // ==========================================================================

  // Operand bits of the points before point last
  function automatic int unsigned bits_before(input int unsigned widths[N_POINTS],
                                              input int unsigned counts[N_POINTS],
                                              input int unsigned last);
    int unsigned bits = 0;
    for (int p = 0; p < last; p++) begin
      bits += widths[p] * counts[p];
    end
    return bits;
  endfunction

  // ==========================================================================
  // Trees
  // ==========================================================================

  for (genvar p = POINT_FIRST; p <= POINT_LAST; p++) begin : g_point
    localparam int unsigned W = POINT_W[p];
    localparam int unsigned N_IN = POINT_N[p];
    localparam int unsigned OFFSET = bits_before(POINT_W, POINT_N, p);

    logic [N_IN-1:0][W-1:0] ops;

    assign ops = i_ops[OFFSET+:N_IN*W];

    bcy_csa_tree #(
        .W   (W),
        .N_IN(N_IN)
    ) u_csa_tree (
        .i_ops  (ops),
        .o_sum  (),
        .o_carry()
    );
  end

endmodule
