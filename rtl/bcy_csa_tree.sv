// ============================================================================
// bcy_csa_tree.sv : carry-save reduction to a sum and a carry
// ============================================================================

// Each level adds the operands three at a time in 3:2 counters, in order,
// and passes the one or two left over on to the next level unchanged. A
// level of N operands leaves 2 * (N / 3) + N % 3, and the levels repeat until
// two are left, so o_sum + o_carry equals the sum of i_ops modulo 2^W. The
// carry of each counter is shifted up one column and its top bit dropped.
// The tree holds no register, and N_IN must be at least 2.
module bcy_csa_tree #(
    parameter int unsigned W    = 8,
    parameter int unsigned N_IN = 3
) (
    input  logic [N_IN-1:0][W-1:0] i_ops,
    output logic [   W-1:0]        o_sum,
    output logic [   W-1:0]        o_carry
);

  localparam int unsigned N_GROUPS = N_IN / 3;
  localparam int unsigned N_OUT = 2 * N_GROUPS + N_IN % 3;

  if (N_IN <= 2) begin : g_last
    assign o_sum   = i_ops[0];
    assign o_carry = i_ops[N_IN-1];
  end else begin : g_level
    logic [N_OUT-1:0][W-1:0] level;

    always_comb begin
      for (int i = 0; i < N_GROUPS; i++) begin
        level[2*i] = i_ops[3*i] ^ i_ops[3*i+1] ^ i_ops[3*i+2];
        level[2*i+1] = ((i_ops[3*i] & i_ops[3*i+1]) | (i_ops[3*i] & i_ops[3*i+2]) |
                        (i_ops[3*i+1] & i_ops[3*i+2])) << 1;
      end
      for (int i = 2 * N_GROUPS; i < N_OUT; i++) begin
        level[i] = i_ops[i+N_GROUPS];
      end
    end

    bcy_csa_tree #(
        .W   (W),
        .N_IN(N_OUT)
    ) u_next (
        .i_ops  (level),
        .o_sum  (o_sum),
        .o_carry(o_carry)
    );
  end

endmodule
