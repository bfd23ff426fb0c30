// ============================================================================
// bcy_dacout.sv : DAC frame buffers, beat streams and update strobe
// ============================================================================

module bcy_dacout
  import bcy_pkg::*;
#(
    parameter  int unsigned STREAMS = N_STREAMS,
    parameter  int unsigned BEATS   = N_BEATS,
    parameter  int unsigned PIPES   = N_PIPES,
    localparam int unsigned ELECS   = 2 * STREAMS * BEATS,
    localparam int unsigned PAIR_W  = $clog2(BEATS),
    localparam int unsigned DATA_W  = 2 * CODE_W
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Only the phase, fan-out flag and low tick bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_time_t                           i_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  i_cal_valid,
    input  pslot_t      [  PIPES-1:0]             i_pslot,
    output logic        [STREAMS-1:0]             o_dac_valid,
    input  logic        [STREAMS-1:0]             i_dac_ready,
    output logic        [STREAMS-1:0][DATA_W-1:0] o_dac_data,
    output logic        [STREAMS-1:0][PAIR_W-1:0] o_dac_pair,
    output logic                                  o_dac_update,
    output logic                                  o_underrun,
    output logic                                  o_restart,
    output code_t       [  ELECS-1:0]             o_applied,
    output logic                                  o_fault_valid,
    output fault_t                                o_fault,
    input  logic                                  i_fault_ready
);

  // ==========================================================================
  // Schedule
  // ==========================================================================

  // Slot s of frame F arrives at tick 16F + ARRIVE_TICK + s
  localparam int unsigned ARRIVE_TICK = PH_FANOUT + HORNER_LAT + POST_LAT;
  localparam int unsigned STROBE_TICK = PH_FANOUT + STROBE_OFFSET;
  localparam int unsigned STROBE_PHASE = STROBE_TICK % FRAME_CYCLES;
  localparam int unsigned CHECK_PHASE = (STROBE_TICK - 1) % FRAME_CYCLES;
  // First cycle in which frame F is the output frame, 16F + WINDOW_TICK
  localparam int unsigned WINDOW_TICK = STROBE_TICK - FRAME_CYCLES;
  localparam int unsigned BEAT_ELEC = 2 * STREAMS;
  localparam int unsigned SLOTS = ELECS / PIPES;
  localparam int unsigned BEAT_COUNT_W = PAIR_W + 1;
  localparam int unsigned STREAM_W = $clog2(STREAMS);

  // First output cycle of a frame in which every code of a beat is readable
  function automatic logic [PHASE_W-1:0] beat_ready_cycle(int unsigned stream, int unsigned beat);
    int unsigned last_slot;
    int unsigned readable;
    last_slot = (BEAT_ELEC * beat + STREAMS + stream) / PIPES;
    readable  = ARRIVE_TICK + last_slot + 1;
    return (readable > WINDOW_TICK) ? PHASE_W'(readable - WINDOW_TICK) : '0;
  endfunction

  logic [PHASE_W-1:0] out_cycle;
  logic               check_edge;
  logic               load_window;

  assign out_cycle   = i_time.phase - PHASE_W'(STROBE_PHASE);
  assign check_edge  = (i_time.phase == PHASE_W'(CHECK_PHASE));
  assign load_window = !check_edge;

  // ==========================================================================
  // Frame buffers
  // ==========================================================================

  // Flops rather than a RAM, because every slot writes 16 codes and every
  // stream reads its pair in the same cycle
  code_t [      1:0][ELECS-1:0] buffer_r;
  logic  [PIPES-1:0]            write_parity;
  logic  [PHASE_W:0]            frame_base;

  // Frame parity of an arriving slot, from 16F = tick - ARRIVE_TICK - slot
  always_comb begin
    frame_base = '0;
    for (int p = 0; p < PIPES; p++) begin
      frame_base = i_time.tick[PHASE_W:0] - (PHASE_W + 1)'(ARRIVE_TICK) -
          (PHASE_W + 1)'(i_pslot[p].slot);
      write_parity[p] = frame_base[PHASE_W];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PIPES; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (i_pslot[p].valid && (i_pslot[p].slot == SLOT_W'(s))) begin
          buffer_r[write_parity[p]][PIPES*s+p] <= i_pslot[p].code;
        end
      end
    end
  end

  // ==========================================================================
  // Frame control
  // ==========================================================================

  logic                send_new_r;
  logic                send_old_r;
  logic                sending_r;
  logic                out_parity_r;
  logic                strobe_parity_r;
  logic                update_r;
  logic                underrun_r;
  logic [ STREAMS-1:0] complete;
  logic                all_complete;
  logic [STREAM_W-1:0] first_incomplete;

  // Send flags of the two frames fanned out and not yet on the streams. An
  // underrun drops the older one as it takes the streams and clears the
  // newer, so every frame computed before the restart pulse is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_new_r      <= 1'b0;
      send_old_r      <= 1'b0;
      sending_r       <= 1'b0;
      out_parity_r    <= 1'b0;
      strobe_parity_r <= 1'b0;
      update_r        <= 1'b0;
      underrun_r      <= 1'b0;
    end else begin
      update_r   <= 1'b0;
      underrun_r <= 1'b0;

      if (i_time.fanout) begin
        send_new_r <= i_cal_valid;
        send_old_r <= send_new_r;
      end

      if (check_edge) begin
        strobe_parity_r <= out_parity_r;
        out_parity_r    <= !i_time.tick[PHASE_W];
        update_r        <= sending_r && all_complete;
        underrun_r      <= sending_r && !all_complete;
        if (sending_r && !all_complete) begin
          sending_r  <= 1'b0;
          send_new_r <= 1'b0;
        end else begin
          sending_r <= send_old_r;
        end
      end
    end
  end

  assign all_complete = &complete;

  always_comb begin
    first_incomplete = '0;
    for (int t = STREAMS - 1; t >= 0; t--) begin
      if (!complete[t]) begin
        first_incomplete = STREAM_W'(t);
      end
    end
  end

  assign o_dac_update = update_r;
  assign o_underrun   = underrun_r;
  assign o_restart    = underrun_r;

  // ==========================================================================
  // Streams
  // ==========================================================================

  logic [STREAMS-1:0]                   valid_r;
  logic [STREAMS-1:0][      DATA_W-1:0] data_r;
  logic [STREAMS-1:0][      PAIR_W-1:0] pair_r;
  logic [STREAMS-1:0][BEAT_COUNT_W-1:0] beat_count_r;
  logic [STREAMS-1:0]                   load;
  logic [STREAMS-1:0]                   codes_ready;
  logic [STREAMS-1:0][      DATA_W-1:0] beat_data;

  // Beat words of the output frame, gathered by pair
  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      beat_data[t]   = '0;
      codes_ready[t] = 1'b0;
      for (int b = 0; b < BEATS; b++) begin
        if (beat_count_r[t] == BEAT_COUNT_W'(b)) begin
          beat_data[t] = {
            buffer_r[out_parity_r][BEAT_ELEC*b+STREAMS+t], buffer_r[out_parity_r][BEAT_ELEC*b+t]
          };
          codes_ready[t] = (out_cycle >= beat_ready_cycle(t, b));
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < STREAMS; t++) begin
      load[t] = sending_r && load_window && codes_ready[t] && (!valid_r[t] || i_dac_ready[t]);
      complete[t] = (beat_count_r[t] == BEAT_COUNT_W'(BEATS)) && (!valid_r[t] || i_dac_ready[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      beat_count_r <= '0;
    end else begin
      for (int t = 0; t < STREAMS; t++) begin
        if (load[t]) begin
          valid_r[t] <= 1'b1;
        end else if (i_dac_ready[t]) begin
          valid_r[t] <= 1'b0;
        end

        if (check_edge) begin
          beat_count_r[t] <= '0;
        end else if (load[t]) begin
          beat_count_r[t] <= beat_count_r[t] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < STREAMS; t++) begin
      if (load[t]) begin
        data_r[t] <= beat_data[t];
        pair_r[t] <= PAIR_W'(beat_count_r[t]);
      end
    end
  end

  assign o_dac_valid = valid_r;
  assign o_dac_data  = data_r;
  assign o_dac_pair  = pair_r;

  // ==========================================================================
  // Applied codes
  // ==========================================================================

  code_t [ELECS-1:0] applied_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      applied_r <= '0;
    end else if (update_r) begin
      applied_r <= buffer_r[strobe_parity_r];
    end
  end

  assign o_applied = applied_r;

  // ==========================================================================
  // Underrun fault
  // ==========================================================================

  logic                fault_valid_r;
  logic [STREAM_W-1:0] fault_stream_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r  <= 1'b0;
      fault_stream_r <= '0;
    end else begin
      if (check_edge && sending_r && !all_complete) begin
        fault_valid_r  <= 1'b1;
        fault_stream_r <= first_incomplete;
      end else if (i_fault_ready) begin
        fault_valid_r <= 1'b0;
      end
    end
  end

  assign o_fault_valid = fault_valid_r;
  assign o_fault.code  = FLT_UNDERRUN;
  assign o_fault.index = FAULT_INDEX_W'(fault_stream_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n

  localparam int unsigned SEQ_W = 32;

  // Frame sequence and tags of the beats on the streams
  logic [  SEQ_W-1:0]                   seq_r;
  logic [STREAMS-1:0]                   leftover_r;
  logic [STREAMS-1:0][       SEQ_W-1:0] tag_r;
  logic [STREAMS-1:0][BEAT_COUNT_W-1:0] accepted_r;
  logic [STREAMS-1:0]                   accept;
  logic [STREAMS-1:0]                   accept_own;
  logic                                 strobe_counts_ok;

  always_comb begin
    strobe_counts_ok = 1'b1;
    for (int t = 0; t < STREAMS; t++) begin
      accept[t]     = valid_r[t] && i_dac_ready[t];
      accept_own[t] = accept[t] && (tag_r[t] == seq_r);
      if ((32'(accepted_r[t]) + 32'(accept_own[t])) != BEATS) begin
        strobe_counts_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r      <= '0;
      leftover_r <= '0;
      tag_r      <= '0;
      accepted_r <= '0;
    end else begin
      for (int t = 0; t < STREAMS; t++) begin
        if (load[t]) begin
          tag_r[t] <= seq_r;
        end
        if (check_edge && valid_r[t] && !i_dac_ready[t]) begin
          leftover_r[t] <= 1'b1;
        end else if (accept[t]) begin
          leftover_r[t] <= 1'b0;
        end
      end
      if (check_edge) begin
        seq_r      <= seq_r + 1;
        accepted_r <= '0;
      end else begin
        for (int t = 0; t < STREAMS; t++) begin
          accepted_r[t] <= accepted_r[t] + BEAT_COUNT_W'(accept_own[t]);
        end
      end
    end
  end

  for (genvar t = 0; t < STREAMS; t++) begin : g_stream_checks
    property p_beat_held;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && valid_r[t] && !i_dac_ready[t] |=>
          valid_r[t] && $stable(
          data_r[t]
      ) && $stable(
          pair_r[t]
      );
    endproperty
    a_beat_held :
    assert property (p_beat_held);

    // A beat of an earlier frame is one left offered by an underrun
    property p_beat_in_window;
      @(posedge i_clk) disable iff (!i_rst_n) accept[t] |-> (tag_r[t] == seq_r) || leftover_r[t];
    endproperty
    a_beat_in_window :
    assert property (p_beat_in_window);

    property p_pair_order;
      @(posedge i_clk) disable iff (!i_rst_n)
        accept_own[t] |-> (BEAT_COUNT_W'(pair_r[t]) == accepted_r[t]);
    endproperty
    a_pair_order :
    assert property (p_pair_order);

    property p_beats_per_frame;
      @(posedge i_clk) disable iff (!i_rst_n) 32'(accepted_r[t]) <= BEATS;
    endproperty
    a_beats_per_frame :
    assert property (p_beats_per_frame);
  end

  property p_strobe_after_eight;
    @(posedge i_clk) disable iff (!i_rst_n)
      check_edge && sending_r && all_complete |-> strobe_counts_ok;
  endproperty
  a_strobe_after_eight :
  assert property (p_strobe_after_eight);

  property p_strobe_phase;
    @(posedge i_clk) disable iff (!i_rst_n)
      update_r || underrun_r |-> (i_time.phase == PHASE_W'(STROBE_PHASE));
  endproperty
  a_strobe_phase :
  assert property (p_strobe_phase);

  property p_strobe_period;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && update_r && i_cal_valid |-> ##FRAME_CYCLES (update_r || underrun_r);
  endproperty
  a_strobe_period :
  assert property (p_strobe_period);

  // Calibration-valid flag as seen by the fan-out cycle of the frame
  logic [STROBE_OFFSET-1:0] cal_history_r;

  always_ff @(posedge i_clk) begin
    cal_history_r <= {cal_history_r[STROBE_OFFSET-2:0], i_cal_valid};
  end

  property p_strobe_needs_cal;
    @(posedge i_clk) disable iff (!i_rst_n)
      update_r || underrun_r |-> cal_history_r[STROBE_OFFSET-1];
  endproperty
  a_strobe_needs_cal :
  assert property (p_strobe_needs_cal);

  property p_fault_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && fault_valid_r && !i_fault_ready |=> fault_valid_r && $stable(
        fault_stream_r
    );
  endproperty
  a_fault_held :
  assert property (p_fault_held);

  property p_fault_not_overwritten;
    @(posedge i_clk) disable iff (!i_rst_n)
      check_edge && sending_r && !all_complete |-> !fault_valid_r || i_fault_ready;
  endproperty
  a_fault_not_overwritten :
  assert property (p_fault_not_overwritten);

  for (genvar p = 0; p < PIPES; p++) begin : g_pslot_checks
    property p_pslot_schedule;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_pslot[p].valid |->
          (i_pslot[p].slot == SLOT_W'(i_time.phase - PHASE_W'(ARRIVE_TICK))) &&
          (32'(i_pslot[p].slot) < SLOTS);
    endproperty
    a_pslot_schedule :
    assert property (p_pslot_schedule);
  end
`endif

endmodule
