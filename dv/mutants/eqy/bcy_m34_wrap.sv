// ============================================================================
// bcy_m34_wrap.sv : post pipeline with its fault kind read as bcy_post does
// ============================================================================

module bcy_m34_wrap
  import bcy_pkg::*;
#(
    parameter int unsigned AGE_W = 6
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  htag_t                i_htag,
    input  logic                 i_htag_ramp,
    input  hslot_t               i_hslot,
    input  logic                 i_ramp,
    input  logic                 i_ramp_bank,
    input  logic                 i_cal_ok,
    input  logic                 i_abort,
    input  logic                 i_restart,
    input  logic   [  AGE_W-1:0] i_restart_age,
    input  code_t  [N_SLOTS-1:0] i_applied,
    input  logic                 i_cal_wr_valid,
    input  logic                 i_cal_wr_bank,
    input  logic   [ SLOT_W-1:0] i_cal_wr_slot,
    input  cal_t                 i_cal_wr_data,
    input  logic                 i_clamp_clear,
    input  logic                 i_take,
    input  logic                 i_out_hold,
    input  logic   [ SLOT_W-1:0] i_out_slot,
    output pslot_t               o_pslot,
    output logic                 o_clamp,
    output logic   [N_SLOTS-1:0] o_sticky,
    output logic   [N_SLOTS-1:0] o_settled,
    output logic                 o_cand_valid,
    output logic   [ SLOT_W-1:0] o_cand_slot,
    output logic                 o_cand_step
);

  logic cand_valid;
  logic cand_step;

  bcy_post_pipe #(
      .AGE_W(AGE_W)
  ) u_pipe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_htag        (i_htag),
      .i_htag_ramp   (i_htag_ramp),
      .i_hslot       (i_hslot),
      .i_ramp        (i_ramp),
      .i_ramp_bank   (i_ramp_bank),
      .i_cal_ok      (i_cal_ok),
      .i_abort       (i_abort),
      .i_restart     (i_restart),
      .i_restart_age (i_restart_age),
      .i_applied     (i_applied),
      .i_cal_wr_valid(i_cal_wr_valid),
      .i_cal_wr_bank (i_cal_wr_bank),
      .i_cal_wr_slot (i_cal_wr_slot),
      .i_cal_wr_data (i_cal_wr_data),
      .i_clamp_clear (i_clamp_clear),
      .i_take        (i_take),
      .i_out_hold    (i_out_hold),
      .i_out_slot    (i_out_slot),
      .o_pslot       (o_pslot),
      .o_clamp       (o_clamp),
      .o_sticky      (o_sticky),
      .o_settled     (o_settled),
      .o_cand_valid  (cand_valid),
      .o_cand_slot   (o_cand_slot),
      .o_cand_step   (cand_step)
  );

  // The fault kind is read only with a valid candidate
  assign o_cand_valid = cand_valid;
  assign o_cand_step  = cand_valid && cand_step;

endmodule
