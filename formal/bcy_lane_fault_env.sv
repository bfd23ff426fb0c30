// ============================================================================
// bcy_lane_fault_env.sv : trajectory fault picker with free posts
// ============================================================================

module bcy_lane_fault_env
  import bcy_pkg::*;
#(
    localparam int unsigned N_KINDS = 2
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [N_KINDS-1:0][N_LANES-1:0] i_post,
    input logic                            i_fault_ready
);

  // Kinds and codes as bcy_traj_fault sets them
  bcy_lane_fault #(
      .N_KINDS(N_KINDS),
      .CODES  ({FLT_SHORT_SEGMENT, FLT_ENDPOINT})
  ) u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_post       (i_post),
      .o_fault_valid(),
      .o_fault      (),
      .i_fault_ready(i_fault_ready),
      .o_drops      ()
  );

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Reset is applied once, at the start
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
  end

endmodule
