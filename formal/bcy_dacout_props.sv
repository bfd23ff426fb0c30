// ============================================================================
// bcy_dacout_props.sv : DAC frame rule, beats and strobes
// ============================================================================

module bcy_dacout_props
  import bcy_pkg::*;
#(
    parameter  int unsigned STREAMS = N_STREAMS,
    parameter  int unsigned BEATS   = N_BEATS,
    parameter  int unsigned PIPES   = N_PIPES,
    localparam int unsigned ELECS   = 2 * STREAMS * BEATS,
    localparam int unsigned PAIR_W  = $clog2(BEATS)
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input frame_time_t                           i_time,
    input pslot_t      [  PIPES-1:0]             i_pslot,
    input logic        [STREAMS-1:0]             i_dac_valid,
    input logic        [STREAMS-1:0]             i_dac_ready,
    input logic        [STREAMS-1:0][      31:0] i_dac_data,
    input logic        [STREAMS-1:0][PAIR_W-1:0] i_dac_pair,
    input logic                                  i_dac_update,
    input logic                                  i_underrun,
    // Unit state named by the helper invariants
    input code_t       [        1:0][ ELECS-1:0] i_buffer,
    input logic        [STREAMS-1:0][  PAIR_W:0] i_beat_count,
    input logic                                  i_sending,
    input logic                                  i_out_parity
);

  // Slot s of frame F arrives at tick 16F + ARRIVE_TICK + s. Beats of frame
  // F are offered from tick 16F + FIRST_BEAT_TICK, and its strobe is at
  // 16F + STROBE_TICK.
  localparam int unsigned ARRIVE_TICK = PH_FANOUT + HORNER_LAT + POST_LAT;
  localparam int unsigned STROBE_TICK = PH_FANOUT + STROBE_OFFSET;
  localparam int unsigned FIRST_BEAT_TICK = STROBE_TICK - FRAME_CYCLES + 1;
  localparam int unsigned WINDOW_TICK = STROBE_TICK - FRAME_CYCLES;
  localparam int unsigned STROBE_PHASE = STROBE_TICK % FRAME_CYCLES;
  localparam int unsigned BEAT_ELEC = 2 * STREAMS;
  localparam int unsigned TICK_W = PHASE_W + 1;
  localparam int unsigned COUNT_W = PAIR_W + 1;

  logic strobe_cycle;

  assign strobe_cycle = (i_time.phase == PHASE_W'(STROBE_PHASE));

  // ==========================================================================
  // Codes of the last two frames
  // ==========================================================================

  // Frames alternate between two copies by the low bit of the frame number
  code_t [      1:0][ELECS-1:0] frame_code_r;
  logic  [PIPES-1:0]            arrive_parity;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      logic [TICK_W-1:0] base;
      base = i_time.tick[TICK_W-1:0] - TICK_W'(ARRIVE_TICK) - TICK_W'(i_pslot[p].slot);
      arrive_parity[p] = base[PHASE_W];
    end
  end

  for (genvar e = 0; e < ELECS; e++) begin : g_frame_code
    for (genvar q = 0; q < 2; q++) begin : g_parity
      always_ff @(posedge i_clk) begin
        if (i_pslot[e%PIPES].valid && (i_pslot[e%PIPES].slot == SLOT_W'(e / PIPES))
            && (arrive_parity[e%PIPES] == 1'(q))) begin
          frame_code_r[q][e] <= i_pslot[e%PIPES].code;
        end
      end
    end
  end

  function automatic logic [31:0] beat_word(logic parity, int unsigned stream, int unsigned pair);
    return {
      frame_code_r[parity][BEAT_ELEC*pair+STREAMS+stream],
      frame_code_r[parity][BEAT_ELEC*pair+stream]
    };
  endfunction

  // ==========================================================================
  // Input registers of the DAC arrays
  // ==========================================================================

  logic [STREAMS-1:0][BEATS-1:0][31:0] dac_reg_r;
  logic [STREAMS-1:0]                  accept;

  assign accept = i_dac_valid & i_dac_ready;

  for (genvar t = 0; t < STREAMS; t++) begin : g_dac
    for (genvar b = 0; b < BEATS; b++) begin : g_pair
      always_ff @(posedge i_clk) begin
        if (accept[t] && (i_dac_pair[t] == PAIR_W'(b))) begin
          dac_reg_r[t][b] <= i_dac_data[t];
        end
      end
    end
  end

  // ==========================================================================
  // Beats of the current frame
  // ==========================================================================

  // A frame's beats are counted from the cycle after the previous strobe
  // cycle up to its own. A beat still offered when its frame's strobe cycle
  // ends is left over from a withheld strobe, and only its hold is checked.
  // A stream restarts after a withheld strobe until its next own beat.
  logic [ TICK_W-1:0]              beat_base;
  logic                            beat_parity;
  logic [STREAMS-1:0][COUNT_W-1:0] accepted_r;
  logic [STREAMS-1:0]              leftover_r;
  logic [STREAMS-1:0]              restart_r;
  logic [STREAMS-1:0]              held_r;
  logic [STREAMS-1:0][       31:0] held_data_r;
  logic [STREAMS-1:0][ PAIR_W-1:0] held_pair_r;

  assign beat_base   = i_time.tick[TICK_W-1:0] - TICK_W'(FIRST_BEAT_TICK);
  assign beat_parity = beat_base[PHASE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      leftover_r <= '0;
      restart_r  <= '0;
      held_r     <= '0;
    end else begin
      for (int t = 0; t < STREAMS; t++) begin
        if (strobe_cycle) begin
          accepted_r[t] <= '0;
        end else if (accept[t] && !leftover_r[t]) begin
          accepted_r[t] <= accepted_r[t] + 1'b1;
        end

        if (strobe_cycle && i_dac_valid[t] && !accept[t]) begin
          leftover_r[t] <= 1'b1;
        end else if (accept[t]) begin
          leftover_r[t] <= 1'b0;
        end

        if (i_underrun) begin
          restart_r[t] <= 1'b1;
        end else if (accept[t] && !leftover_r[t]) begin
          restart_r[t] <= 1'b0;
        end

        held_r[t] <= i_dac_valid[t] && !i_dac_ready[t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    held_data_r <= i_dac_data;
    held_pair_r <= i_dac_pair;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic [ TICK_W-1:0] strobe_base;
  logic               strobe_parity;
  logic               mixed;
  logic [STREAMS-1:0] own;
  logic [STREAMS-1:0] early;
  logic [STREAMS-1:0] out_of_order;
  logic [STREAMS-1:0] wrong_data;
  logic [STREAMS-1:0] changed;
  logic [STREAMS-1:0] late_restart;

  assign strobe_base   = i_time.tick[TICK_W-1:0] - TICK_W'(STROBE_TICK);
  assign strobe_parity = strobe_base[PHASE_W];

  always_comb begin
    mixed = 1'b0;
    for (int t = 0; t < STREAMS; t++) begin
      for (int b = 0; b < BEATS; b++) begin
        if (dac_reg_r[t][b] != beat_word(strobe_parity, t, b)) begin
          mixed = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      own[t] = i_dac_valid[t] && !leftover_r[t];
      early[t] = own[t] && (32'(accepted_r[t]) >= BEATS);
      out_of_order[t] = own[t] && (COUNT_W'(i_dac_pair[t]) != accepted_r[t]);
      wrong_data[t] = own[t] && (i_dac_data[t] != beat_word(beat_parity, t, 32'(i_dac_pair[t])));
      changed[t]      = held_r[t] && (!i_dac_valid[t] || (i_dac_data[t] != held_data_r[t])
                                   || (i_dac_pair[t] != held_pair_r[t]));
      late_restart[t] = own[t] && restart_r[t] && (i_dac_pair[t] != '0);
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  // A stream's beat count is its accepted beats plus the one offered, and
  // every accepted beat of the frame sits in its input register. The output
  // frame parity follows the tick while frames are sent.
  logic [TICK_W-1:0] window_base;
  logic              stream_bad;
  logic              reg_bad;
  logic              parity_bad;
  logic              strobe_bad;

  assign window_base = i_time.tick[TICK_W-1:0] - TICK_W'(WINDOW_TICK);

  always_comb begin
    stream_bad = 1'b0;
    reg_bad    = 1'b0;
    strobe_bad = 1'b0;
    for (int t = 0; t < STREAMS; t++) begin
      if (leftover_r[t] && (!i_dac_valid[t] || (i_beat_count[t] != '0) || (accepted_r[t] != '0))) begin
        stream_bad = 1'b1;
      end
      if (restart_r[t] && (accepted_r[t] != '0)) begin
        stream_bad = 1'b1;
      end
      if ((32'(i_beat_count[t]) > BEATS) || (!i_sending && (i_beat_count[t] != '0))) begin
        stream_bad = 1'b1;
      end
      if (strobe_cycle && (i_beat_count[t] != '0)) begin
        stream_bad = 1'b1;
      end
      if (!strobe_cycle && !leftover_r[t]
          && ((accepted_r[t] + COUNT_W'(i_dac_valid[t])) != i_beat_count[t])) begin
        stream_bad = 1'b1;
      end
      for (int b = 0; b < BEATS; b++) begin
        if ((b < 32'(accepted_r[t])) && (dac_reg_r[t][b] != beat_word(beat_parity, t, b))) begin
          reg_bad = 1'b1;
        end
      end
      if (i_dac_update && (32'(accepted_r[t]) != BEATS)) begin
        strobe_bad = 1'b1;
      end
    end
    parity_bad = i_sending && (i_out_parity != window_base[PHASE_W]);
  end

  // Case equality, so that entries not yet written compare equal in
  // simulation
  h_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_buffer === frame_code_r);


  h_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stream_bad);

  h_input_regs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !reg_bad);

  h_out_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !parity_bad);

  h_strobe_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !strobe_bad);

  // Every strobe applies the codes of the frame it closes
`ifdef FORMAL
  a_strobe_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dac_update || !mixed);

  a_no_early_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) early == '0);

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_of_order == '0);

  a_beat_codes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wrong_data == '0);

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && changed == '0);

  a_restart_pair0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_restart == '0);
`else
  a_strobe_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dac_update |-> !mixed);

  for (genvar t = 0; t < STREAMS; t++) begin : g_stream_checks
    a_no_early_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dac_valid[t] && !leftover_r[t] |-> 32'(accepted_r[t]) < BEATS);

    a_pair_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dac_valid[t] && !leftover_r[t] |-> COUNT_W'(i_dac_pair[t]) == accepted_r[t]);

    a_beat_codes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dac_valid[t] && !leftover_r[t] |->
        i_dac_data[t] == beat_word(
        beat_parity, t, 32'(i_dac_pair[t])
    ));

    // disable iff sees the reset released on its last edge, so the check is
    // also gated by the sampled i_rst_n
    a_beat_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dac_valid[t] && !i_dac_ready[t] |=>
        i_dac_valid[t] && $stable(
        i_dac_data[t]
    ) && $stable(
        i_dac_pair[t]
    ));

    a_restart_pair0 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dac_valid[t] && !leftover_r[t] && restart_r[t] |-> i_dac_pair[t] == '0);
  end
`endif

endmodule

bind bcy_dacout bcy_dacout_props #(
    .STREAMS(STREAMS),
    .BEATS  (BEATS),
    .PIPES  (PIPES)
) u_dacout_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_time),
    .i_pslot     (i_pslot),
    .i_dac_valid (o_dac_valid),
    .i_dac_ready (i_dac_ready),
    .i_dac_data  (o_dac_data),
    .i_dac_pair  (o_dac_pair),
    .i_dac_update(o_dac_update),
    .i_underrun  (o_underrun),
    .i_buffer    (buffer_r),
    .i_beat_count(beat_count_r),
    .i_sending   (sending_r),
    .i_out_parity(out_parity_r)
);
