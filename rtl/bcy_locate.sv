// ============================================================================
// bcy_locate.sv : knot and fraction of every lane position
// ============================================================================

module bcy_locate
  import bcy_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  frame_time_t                        i_time,
    input  logic        [         N_LANES-1:0] i_pos_next_valid,
    input  pos_t        [         N_LANES-1:0] i_pos_next,
    input  pos_t        [         N_LANES-1:0] i_pos,
    input  pos_t        [         N_LANES-1:0] i_trim,
    input  logic        [         N_LANES-1:0] i_correcting,
    input  logic        [         N_LANES-1:0] i_stage_valid,
    input  logic        [         N_LANES-1:0] i_stage_cand,
    input  grid_t       [         N_LANES-1:0] i_stage_grid,
    input  pos_t        [         N_LANES-1:0] i_stage_pos,
    output logic        [         N_LANES-1:0] o_stage_done,
    output logic        [         N_LANES-1:0] o_stage_outside,
    input  logic        [         N_LANES-1:0] i_go,
    input  logic        [         N_LANES-1:0] i_go_cand,
    output loc_t        [         N_LANES-1:0] o_loc,
    output logic                               o_fault_valid,
    output fault_t                             o_fault,
    input  logic                               i_fault_ready,
    output logic        [FAULT_SRC_DROP_W-1:0] o_fault_drops
);

  logic [N_LANES-1:0] outside;

  // ==========================================================================
  // Lane pipelines
  // ==========================================================================

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    bcy_locate_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_time          (i_time),
        .i_pos_next_valid(i_pos_next_valid[l]),
        .i_pos_next      (i_pos_next[l]),
        .i_pos           (i_pos[l]),
        .i_trim          (i_trim[l]),
        .i_correcting    (i_correcting[l]),
        .i_stage_valid   (i_stage_valid[l]),
        .i_stage_cand    (i_stage_cand[l]),
        .i_stage_grid    (i_stage_grid[l]),
        .i_stage_pos     (i_stage_pos[l]),
        .o_stage_done    (o_stage_done[l]),
        .o_stage_outside (o_stage_outside[l]),
        .i_go            (i_go[l]),
        .i_go_cand       (i_go_cand[l]),
        .o_loc           (o_loc[l]),
        .o_outside       (outside[l])
    );
  end

  // ==========================================================================
  // Outside-grid faults
  // ==========================================================================

  bcy_lane_fault #(
      .CODES(FLT_OUTSIDE_GRID)
  ) u_fault (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_post       (outside),
      .o_fault_valid(o_fault_valid),
      .o_fault      (o_fault),
      .i_fault_ready(i_fault_ready),
      .o_drops      (o_fault_drops)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_go_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) i_go != '0 |-> i_time.sample;
  endproperty
  a_go_at_sample :
  assert property (p_go_at_sample);
`endif

endmodule
