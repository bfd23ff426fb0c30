// ============================================================================
// bcy_dacout_env.sv : DAC output unit on the frame schedule
// ============================================================================

module bcy_dacout_env
  import bcy_pkg::*;
#(
    parameter  int unsigned STREAMS = 2,
    parameter  int unsigned BEATS   = 2,
    parameter  int unsigned PIPES   = 2,
    localparam int unsigned ELECS   = 2 * STREAMS * BEATS
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_cal_valid,
    input code_t [  PIPES-1:0] i_code,
    input logic  [STREAMS-1:0] i_dac_ready,
    input logic                i_fault_ready
);

  // ==========================================================================
  // Timebase and slot schedule
  // ==========================================================================

  localparam int unsigned ARRIVE_TICK = PH_FANOUT + HORNER_LAT + POST_LAT;
  localparam int unsigned TICK_W = PHASE_W + 1;
  localparam int unsigned SLOTS = ELECS / PIPES;

  logic        [ TICK_W-1:0] tick_r;
  frame_time_t               time_now;
  logic        [PHASE_W-1:0] slot;
  pslot_t      [  PIPES-1:0] pslot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= '0;
    end else begin
      tick_r <= tick_r + 1'b1;
    end
  end

  always_comb begin
    time_now        = '0;
    time_now.tick   = tick_t'(tick_r);
    time_now.phase  = tick_r[PHASE_W-1:0];
    time_now.sample = (tick_r[PHASE_W-1:0] == PHASE_W'(PH_SAMPLE));
    time_now.fanout = (tick_r[PHASE_W-1:0] == PHASE_W'(PH_FANOUT));
  end

  // Post-processing delivers every slot of every frame from the first
  // arrival after reset on
  logic started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (tick_r == TICK_W'(ARRIVE_TICK - 1)) begin
      started_r <= 1'b1;
    end
  end

  assign slot = tick_r[PHASE_W-1:0] - PHASE_W'(ARRIVE_TICK);

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      pslot[p].valid = started_r && (32'(slot) < SLOTS);
      pslot[p].slot  = SLOT_W'(slot);
      pslot[p].code  = i_code[p];
    end
  end

  bcy_dacout #(
      .STREAMS(STREAMS),
      .BEATS  (BEATS),
      .PIPES  (PIPES)
  ) u_dacout (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time       (time_now),
      .i_cal_valid  (i_cal_valid),
      .i_pslot      (pslot),
      .o_dac_valid  (),
      .i_dac_ready  (i_dac_ready),
      .o_dac_data   (),
      .o_dac_pair   (),
      .o_dac_update (),
      .o_underrun   (),
      .o_restart    (),
      .o_applied    (),
      .o_fault_valid(),
      .o_fault      (),
      .i_fault_ready(i_fault_ready)
  );

  // ==========================================================================
  // Reset and calibration flag
  // ==========================================================================

  logic init_r = 1'b1;
  logic cal_prev_r;
  logic rst_prev_r;

  always_ff @(posedge i_clk) begin
    init_r     <= 1'b0;
    cal_prev_r <= i_cal_valid;
    rst_prev_r <= i_rst_n;
  end

  // The frame buffer starts as the checker's copy of it. Both hold any
  // value until written.
  always_comb begin
    if (init_r) begin
      assume (u_dacout.buffer_r == u_dacout.u_dacout_props.frame_code_r);
    end
  end

  // Reset is applied once, at the start. The calibration flag is cleared by
  // reset and then only set.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    if (i_rst_n && !rst_prev_r) begin
      assume (!i_cal_valid);
    end
    if (i_rst_n && rst_prev_r && cal_prev_r) begin
      assume (i_cal_valid);
    end
  end

endmodule
