// ============================================================================
// bcy_ttl_env.sv : TTL unit with events on one channel
// ============================================================================

module bcy_ttl_env
  import bcy_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input frame_time_t             i_time,
    input tick_t                   i_tick_ahead,
    input logic                    i_evt_valid,
    input ttl_evt_t                i_evt,
    input ttl_cfg_t    [N_TTL-1:0] i_ttl_cfg,
    input logic                    i_abort,
    input logic                    i_fault_ready
);

  // Channels do not share queues, so one channel stands for all. Tying the
  // channel lets the other 63 queues drop out of the proof.
  localparam int unsigned WATCH = `BCY_TTL_WATCH;

  // The lead tick is free, so it can jump as a tick load does, and the tick
  // follows it TICK_AHEAD cycles later as the timebase's does
  tick_t       [TICK_AHEAD-1:0] ahead_r;
  frame_time_t                  time_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < TICK_AHEAD; k++) begin
        ahead_r[k] <= tick_t'(TICK_AHEAD - 1 - k);
      end
    end else begin
      ahead_r <= {ahead_r[TICK_AHEAD-2:0], i_tick_ahead};
    end
  end

  always_comb begin
    time_now      = i_time;
    time_now.tick = ahead_r[TICK_AHEAD-1];
  end

  ttl_evt_t evt;

  always_comb begin
    evt         = i_evt;
    evt.channel = TTL_W'(WATCH);
  end

  bcy_ttl u_ttl (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_time       (time_now),
      .i_tick_ahead (i_tick_ahead),
      .i_evt_valid  (i_evt_valid),
      .i_evt        (evt),
      .o_evt_ready  (),
      .i_ttl_cfg    (i_ttl_cfg),
      .i_abort      (i_abort),
      .o_ttl        (),
      .o_late_count (),
      .o_fault_valid(),
      .o_fault      (),
      .i_fault_ready(i_fault_ready)
  );

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

endmodule
