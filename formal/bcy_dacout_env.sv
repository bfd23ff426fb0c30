// ============================================================================
// bcy_dacout_env.sv : DAC output unit on the frame schedule
// ============================================================================

module bcy_dacout_env
  import bcy_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_cal_valid,
    input logic  [  N_PIPES-1:0] i_pslot_valid,
    input code_t [  N_PIPES-1:0] i_code,
    input logic  [N_STREAMS-1:0] i_dac_ready,
    input logic                  i_fault_ready
);

  // ==========================================================================
  // Timebase and slot schedule
  // ==========================================================================

  localparam int unsigned ARRIVE_TICK = PH_FANOUT + HORNER_LAT + POST_LAT;
  localparam int unsigned TICK_W = PHASE_W + 1;

  logic        [ TICK_W-1:0] tick_r;
  frame_time_t               time_now;
  logic        [PHASE_W-1:0] slot;
  pslot_t      [N_PIPES-1:0] pslot;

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

  assign slot = tick_r[PHASE_W-1:0] - PHASE_W'(ARRIVE_TICK);

  always_comb begin
    for (int p = 0; p < N_PIPES; p++) begin
      pslot[p].valid = i_pslot_valid[p] && (32'(slot) < N_SLOTS);
      pslot[p].slot  = SLOT_W'(slot);
      pslot[p].code  = code_t'(i_code[p]);
    end
  end

  bcy_dacout u_dacout (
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

  // The frame buffer's write path is cut out of the proof, because the
  // frontend expands it into several million bits of logic. The buffer is
  // taken to hold the codes as they arrived by the slot schedule, which the
  // checker keeps for both frame parities.
  always_comb begin
    assume (u_dacout.buffer_r == u_dacout.u_dacout_props.frame_code_r);
  end

  // The calibration flag is cleared by reset and then only set
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n && !rst_prev_r) begin
      assume (!i_cal_valid);
    end
    if (i_rst_n && rst_prev_r && cal_prev_r) begin
      assume (i_cal_valid);
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  // Within the window of a frame, every beat loaded so far carries that
  // frame's codes, every accepted one sits in its DAC input register, and
  // every loaded beat's codes arrived before the current output cycle
  localparam int unsigned WINDOW_TICK = PH_FANOUT + STROBE_OFFSET - FRAME_CYCLES;
  localparam int unsigned BEAT_ELEC = 2 * N_STREAMS;
  localparam int unsigned BEAT_COUNT_W = BEAT_W + 1;

  function automatic int unsigned ready_cycle(int unsigned stream, int unsigned beat);
    int unsigned last_slot;
    last_slot = (BEAT_ELEC * beat + N_STREAMS + stream) / N_PIPES;
    return (ARRIVE_TICK + last_slot + 1 > WINDOW_TICK) ? ARRIVE_TICK + last_slot + 1 - WINDOW_TICK : 0;
  endfunction

  logic [ TICK_W-1:0] window_base;
  logic [PHASE_W-1:0] out_cycle;
  logic               window_ok;

  assign window_base = tick_r - TICK_W'(WINDOW_TICK);
  assign out_cycle   = window_base[PHASE_W-1:0];

  always_comb begin
    window_ok = 1'b1;
    if (u_dacout.sending_r && (u_dacout.out_parity_r != window_base[PHASE_W])) begin
      window_ok = 1'b0;
    end
    for (int t = 0; t < N_STREAMS; t++) begin
      automatic logic [BEAT_COUNT_W-1:0] count = u_dacout.beat_count_r[t];
      automatic logic                    fresh = u_dacout.valid_r[t] && (count != '0);
      automatic logic [BEAT_COUNT_W-1:0] taken = count - BEAT_COUNT_W'(fresh);
      automatic logic                    parity = u_dacout.out_parity_r;
      if (u_dacout.sending_r) begin
        if (fresh && ((BEAT_COUNT_W'(u_dacout.pair_r[t]) != count - 1'b1)
            || (u_dacout.data_r[t] != {
                u_dacout.u_dacout_props.frame_code_r[parity][BEAT_ELEC*u_dacout.pair_r[t]+N_STREAMS+t],
                u_dacout.u_dacout_props.frame_code_r[parity][BEAT_ELEC*u_dacout.pair_r[t]+t]}))) begin
          window_ok = 1'b0;
        end
        for (int b = 0; b < N_BEATS; b++) begin
          if ((BEAT_COUNT_W'(b) < taken) && (u_dacout.u_dacout_props.dac_reg_r[t][b] != {
              u_dacout.u_dacout_props.frame_code_r[parity][BEAT_ELEC*b+N_STREAMS+t],
              u_dacout.u_dacout_props.frame_code_r[parity][BEAT_ELEC*b+t]})) begin
            window_ok = 1'b0;
          end
          if ((BEAT_COUNT_W'(b) < count) && (32'(out_cycle) < ready_cycle(t, b) + 1)) begin
            window_ok = 1'b0;
          end
        end
      end
    end
  end

  h_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_ok);

endmodule
