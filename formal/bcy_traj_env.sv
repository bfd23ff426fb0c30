// ============================================================================
// bcy_traj_env.sv : segment port with the lanes cut away
// ============================================================================

module bcy_traj_env
  import bcy_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input frame_time_t               i_time,
    input tbl_wr_t                   i_tbl_wr,
    input logic        [N_LANES-1:0] i_stage_valid,
    input logic        [N_LANES-1:0] i_stage_cand,
    input traj_start_t [N_LANES-1:0] i_stage,
    input logic        [N_LANES-1:0] i_go,
    input logic        [N_LANES-1:0] i_go_cand,
    input logic        [N_LANES-1:0] i_set_valid,
    input pos_t        [N_LANES-1:0] i_set_pos,
    input logic                      i_abort,
    input logic                      i_fault_ready
);

  // The lanes, the banks and the fault unit are black boxes, whose outputs
  // the job script turns into free inputs
  bcy_traj u_traj (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_time          (i_time),
      .i_tbl_wr        (i_tbl_wr),
      .i_stage_valid   (i_stage_valid),
      .i_stage_cand    (i_stage_cand),
      .i_stage         (i_stage),
      .o_stage_done    (),
      .i_go            (i_go),
      .i_go_cand       (i_go_cand),
      .i_set_valid     (i_set_valid),
      .i_set_pos       (i_set_pos),
      .i_abort         (i_abort),
      .o_pos_next_valid(),
      .o_pos_next      (),
      .o_pos           (),
      .o_vel           (),
      .o_done          (),
      .o_fault_valid   (),
      .o_fault         (),
      .i_fault_ready   (i_fault_ready),
      .o_fault_drops   ()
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
