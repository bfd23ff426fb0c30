// ============================================================================
// bcy_fb_env.sv : feedback unit with free watch choices
// ============================================================================

module bcy_fb_env
  import bcy_pkg::*;
(
    input logic                                                i_clk,
    input logic                                                i_rst_n,
    input frame_time_t                                         i_time,
    input logic        [      N_DET-1:0]                       i_dec_valid,
    input result_t     [      N_DET-1:0]                       i_dec,
    input logic                                                i_pend_valid,
    input logic        [      DET_W-1:0]                       i_pend_channel,
    input win_num_t                                            i_pend_window,
    input logic                                                i_result_pop,
    input logic        [N_FAULT_SRC-1:0]                       i_fault_valid,
    input fault_t      [N_FAULT_SRC-1:0]                       i_fault,
    input logic        [N_FAULT_SRC-1:0][FAULT_SRC_DROP_W-1:0] i_fault_src_drops,
    input logic                                                i_fault_pop,
    input logic        [           31:0]                       i_abort_enable,
    input logic                                                i_abort_req_reg,
    input logic                                                i_abort_req_seq,
    input logic                                                i_underrun,
    input logic                                                i_ramp_done,
    input logic                                                i_abort_clear_req,
    // free choices of the checker
    input logic                                                i_fault_pick,
    input logic                                                i_result_pick,
    input logic        [      DET_W-1:0]                       i_result_pick_channel
);

  // Decisions come from four channels at both ends of the mask, which keeps
  // the result proof small and still lets records from several channels and
  // cycles queue together
  localparam logic [N_DET-1:0] LIVE_CHANNELS = 32'hc000_0003;

  // The camera lanes and the camera fault source are held quiet, so the
  // proof covers the sources of release 1.3 only

  bcy_fb u_fb (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_time              (i_time),
      .i_dec_valid         (i_dec_valid & LIVE_CHANNELS),
      .i_dec               (i_dec),
      .i_pend_valid        (i_pend_valid),
      .i_pend_channel      (i_pend_channel),
      .i_pend_window       (i_pend_window),
      .o_results           (),
      .o_bcast_valid       (),
      .o_bcast             (),
      .i_result_pop        (i_result_pop),
      .o_result_head_valid (),
      .o_result_head       (),
      .o_result_count      (),
      .o_result_drops      (),
      .i_fault_valid       (i_fault_valid),
      .i_fault             (i_fault),
      .o_fault_ready       (),
      .i_fault_src_drops   (i_fault_src_drops),
      .i_cam_pend_valid    (1'b0),
      .i_cam_pend_lane     ('0),
      .i_cam_pend_window   ('0),
      .i_cam_result_valid  (1'b0),
      .i_cam_result        ('0),
      .o_cam_windows       (),
      .o_cam_outcomes      (),
      .o_result_head_source(),
      .i_cam_fault_valid   (1'b0),
      .i_cam_fault         ('0),
      .o_cam_fault_ready   (),
      .i_fault_pop         (i_fault_pop),
      .o_fault_head_valid  (),
      .o_fault_head        (),
      .o_fault_drops       (),
      .o_fault_count       (),
      .i_abort_enable      (i_abort_enable),
      .i_abort_req_reg     (i_abort_req_reg),
      .i_abort_req_seq     (i_abort_req_seq),
      .i_underrun          (i_underrun),
      .i_ramp_done         (i_ramp_done),
      .i_abort_clear_req   (i_abort_clear_req),
      .o_abort             (),
      .o_abort_done        (),
      .o_abort_clear       ()
  );

endmodule
