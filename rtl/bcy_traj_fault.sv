// ============================================================================
// bcy_traj_fault.sv : endpoint and short-segment faults onto one port
// ============================================================================

module bcy_traj_fault
  import bcy_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic   [         N_LANES-1:0] i_endpoint,
    input  logic   [         N_LANES-1:0] i_short,
    output logic                          o_fault_valid,
    output fault_t                        o_fault,
    input  logic                          i_fault_ready,
    output logic   [FAULT_SRC_DROP_W-1:0] o_fault_drops
);

  localparam int unsigned N_KINDS = 2;
  localparam int unsigned KIND_ENDPOINT = 0;
  localparam int unsigned KIND_SHORT = 1;

  logic [N_KINDS-1:0][N_LANES-1:0] post;

  assign post[KIND_ENDPOINT] = i_endpoint;
  assign post[KIND_SHORT]    = i_short;

  // Waiting ENDPOINT faults go ahead of waiting SHORT_SEGMENT faults
  bcy_lane_fault #(
      .N_KINDS(N_KINDS),
      .CODES  ({FLT_SHORT_SEGMENT, FLT_ENDPOINT})
  ) u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_post       (post),
      .o_fault_valid(o_fault_valid),
      .o_fault      (o_fault),
      .i_fault_ready(i_fault_ready),
      .o_drops      (o_fault_drops)
  );

endmodule
