// ============================================================================
// bcy_readout_env.sv : one detector channel with free inputs
// ============================================================================

module bcy_readout_env
  import bcy_pkg::*;
#(
    parameter  int unsigned LANES   = 2,
    parameter  int unsigned DELAY_W = 8,
    parameter  int unsigned LEN_W   = 2,
    localparam int unsigned LEN_MAX = (1 << LEN_W) - 1
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_edge,
    input zone_cfg_t             i_zone,
    input pos_t      [LANES-1:0] i_pos,
    input pos_t      [LANES-1:0] i_vel,
    input logic                  i_cmd_valid,
    input win_cmd_t              i_cmd,
    input logic                  i_abort
);

  // ==========================================================================
  // Timebase
  // ==========================================================================

  logic        [PHASE_W-1:0] phase_r;
  frame_time_t               time_now;
  logic                      free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  always_comb begin
    time_now        = '0;
    time_now.tick   = tick_t'(phase_r);
    time_now.phase  = phase_r;
    time_now.sample = (phase_r == PHASE_W'(PH_SAMPLE));
    time_now.fanout = (phase_r == PHASE_W'(PH_FANOUT));
  end

  bcy_readout_chan #(
      .LANES  (LANES),
      .DELAY_W(DELAY_W),
      .LEN_W  (LEN_W)
  ) u_chan (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_time     (time_now),
      .i_frame    ('0),
      .i_edge     (i_edge),
      .i_zone     (i_zone),
      .i_pos      (i_pos),
      .i_vel      (i_vel),
      .i_cmd_valid(i_cmd_valid),
      .i_cmd      (i_cmd),
      .o_free     (free),
      .o_idle     (),
      .i_abort    (i_abort),
      .o_dec_valid(),
      .o_dec      (),
      .o_timeout  (),
      .o_count_inc()
  );

  // ==========================================================================
  // Reset and commands
  // ==========================================================================

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Reset is applied once, at the start. A command is offered only to a
  // free channel outside an abort, as the readout unit does, and windows are
  // at most LEN_MAX frames long. The abort is free.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    if (i_cmd_valid) begin
      assume (free && !i_abort);
      assume (32'(i_cmd.length) <= LEN_MAX);
    end
  end

endmodule
