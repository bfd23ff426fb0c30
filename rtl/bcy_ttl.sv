// ============================================================================
// bcy_ttl.sv : timed TTL event queues and outputs
// ============================================================================

module bcy_ttl
  import bcy_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Only the tick is used, by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_time_t                     i_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tick_t                           i_tick_ahead,
    input  logic                            i_evt_valid,
    input  ttl_evt_t                        i_evt,
    output logic                            o_evt_ready,
    input  ttl_cfg_t    [        N_TTL-1:0] i_ttl_cfg,
    input  logic                            i_abort,
    output logic        [        N_TTL-1:0] o_ttl,
    output logic        [EVENT_COUNT_W-1:0] o_late_count,
    output logic                            o_fault_valid,
    output fault_t                          o_fault,
    input  logic                            i_fault_ready
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned OCCUPANCY_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned HALF_W = 32;
  // A due tick is compared with tick + LEAD, one cycle for the compare and
  // one for the output register
  localparam int unsigned LEAD = 2;
  localparam int unsigned LEAD_COPIES = TICK_AHEAD - LEAD;
  localparam int unsigned FAULT_DEPTH = 8;
  localparam int unsigned FAULT_COUNT_W = $clog2(FAULT_DEPTH + 1);
  localparam int unsigned LATE_W = EVENT_COUNT_W;
  localparam int unsigned N_STAGES = 4;
  localparam int unsigned STAGES_W = $clog2(N_STAGES + 1);
  // Stamp bits between the delay's width and the upper half
  localparam int unsigned MID_W = HALF_W - TTL_DELAY_W;

  // ==========================================================================
  // Lead tick
  // ==========================================================================

  // Copies of the timebase's lead tick down to tick + LEAD, so a tick load
  // reaches the due compare in the cycle that the tick shows it
  tick_t [LEAD_COPIES-1:0] lead_line_r;
  tick_t                   tick_lead;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < LEAD_COPIES; k++) begin
        lead_line_r[k] <= {HALF_W'(0), HALF_W'(TICK_AHEAD - 1 - k)};
      end
    end else begin
      lead_line_r[0] <= i_tick_ahead;
      for (int k = 1; k < LEAD_COPIES; k++) begin
        lead_line_r[k] <= lead_line_r[k-1];
      end
    end
  end

  assign tick_lead = lead_line_r[LEAD_COPIES-1];

  // ==========================================================================
  // Enqueue pipeline
  // ==========================================================================

  logic  [      N_TTL-1:0][OCCUPANCY_W-1:0] occupancy_r;
  logic                                     fault_room;
  logic                                     accept;

  logic                                     stage1_valid_r;
  logic  [      TTL_W-1:0]                  stage1_channel_r;
  logic                                     stage1_level_r;
  tick_t                                    stage1_stamp_r;
  logic  [TTL_DELAY_W-1:0]                  stage1_delay_r;

  logic                                     stage2_valid_r;
  logic  [      TTL_W-1:0]                  stage2_channel_r;
  logic                                     stage2_level_r;
  logic  [  TTL_DELAY_W:0]                  stage2_sum_lo_r;
  logic  [      MID_W-1:0]                  stage2_mid_r;
  logic  [      MID_W-1:0]                  stage2_mid_inc_r;
  logic                                     stage2_mid_ones_r;
  logic  [     HALF_W-1:0]                  stage2_stamp_hi_r;
  logic  [      MID_W-1:0]                  stage2_mid;
  logic                                     stage2_carry_hi;
  tick_t                                    stage2_due;

  logic                                     stage3_valid_r;
  logic  [      TTL_W-1:0]                  stage3_channel_r;
  tick_t                                    stage3_due_r;

  logic                                     stage4_valid_r;
  logic  [      TTL_W-1:0]                  stage4_channel_r;
  logic                                     stage4_hi_lt_r;
  logic                                     stage4_hi_eq_r;
  logic                                     stage4_lo_lt_r;
  logic                                     late;

  // Events offered during an abort are taken and dropped
  assign o_evt_ready = i_abort ||
                       ((occupancy_r[i_evt.channel] < OCCUPANCY_W'(QUEUE_DEPTH)) && fault_room);
  assign accept = i_evt_valid && o_evt_ready && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
      stage3_valid_r <= 1'b0;
      stage4_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= accept;
      stage2_valid_r <= stage1_valid_r && !i_abort;
      stage3_valid_r <= stage2_valid_r && !i_abort;
      stage4_valid_r <= stage3_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_channel_r  <= i_evt.channel;
    stage1_level_r    <= i_evt.level;
    stage1_stamp_r    <= i_evt.time_stamp;
    stage1_delay_r    <= i_ttl_cfg[i_evt.channel].delay;

    stage2_channel_r  <= stage1_channel_r;
    stage2_level_r    <= stage1_level_r;
    stage2_sum_lo_r   <= {1'b0, stage1_stamp_r[TTL_DELAY_W-1:0]} + {1'b0, stage1_delay_r};
    stage2_mid_r      <= stage1_stamp_r[HALF_W-1:TTL_DELAY_W];
    stage2_mid_inc_r  <= stage1_stamp_r[HALF_W-1:TTL_DELAY_W] + 1'b1;
    stage2_mid_ones_r <= &stage1_stamp_r[HALF_W-1:TTL_DELAY_W];
    stage2_stamp_hi_r <= stage1_stamp_r[63:HALF_W];

    stage3_channel_r  <= stage2_channel_r;
    stage3_due_r      <= stage2_due;

    stage4_channel_r  <= stage3_channel_r;
    stage4_hi_lt_r    <= stage3_due_r[63:HALF_W] < tick_lead[63:HALF_W];
    stage4_hi_eq_r    <= stage3_due_r[63:HALF_W] == tick_lead[63:HALF_W];
    stage4_lo_lt_r    <= stage3_due_r[HALF_W-1:0] < tick_lead[HALF_W-1:0];
  end

  // The delay is added to the low bits only, and the carry selects the
  // incremented middle bits, so no add spans the stamp in one stage
  assign stage2_mid = stage2_sum_lo_r[TTL_DELAY_W] ? stage2_mid_inc_r : stage2_mid_r;
  assign stage2_carry_hi = stage2_sum_lo_r[TTL_DELAY_W] && stage2_mid_ones_r;
  assign stage2_due = {
    stage2_stamp_hi_r + HALF_W'(stage2_carry_hi), stage2_mid, stage2_sum_lo_r[TTL_DELAY_W-1:0]
  };

  // An event is late when it is due before the first tick at which the pin
  // can show it, five cycles after the event was taken
  assign late = stage4_valid_r && !i_abort &&
                (stage4_hi_lt_r || (stage4_hi_eq_r && stage4_lo_lt_r));

  // ==========================================================================
  // Event queues
  // ==========================================================================

  // Every entry is compared every cycle, so the queues are flops, not a RAM
  tick_t [N_TTL-1:0][QUEUE_DEPTH-1:0] due_r;
  logic  [N_TTL-1:0][QUEUE_DEPTH-1:0] level_r;
  logic  [N_TTL-1:0][QUEUE_DEPTH-1:0] valid_r;
  logic  [N_TTL-1:0][    ENTRY_W-1:0] head_r;
  logic  [N_TTL-1:0][    ENTRY_W-1:0] tail_r;
  logic  [N_TTL-1:0][QUEUE_DEPTH-1:0] hi_lt_r;
  logic  [N_TTL-1:0][QUEUE_DEPTH-1:0] hi_eq_r;
  logic  [N_TTL-1:0][QUEUE_DEPTH-1:0] lo_le_r;
  logic  [N_TTL-1:0][QUEUE_DEPTH-1:0] compared_r;
  logic  [N_TTL-1:0][QUEUE_DEPTH-1:0] pop;
  logic  [N_TTL-1:0]                  apply;
  logic  [N_TTL-1:0]                  apply_level;
  logic  [N_TTL-1:0]                  write;
  logic  [N_TTL-1:0][QUEUE_DEPTH-1:0] run;
  logic  [N_TTL-1:0][  QUEUE_DEPTH:0] run_length;
  logic  [N_TTL-1:0][    ENTRY_W-1:0] head_nxt;
  logic  [N_TTL-1:0][OCCUPANCY_W-1:0] occupancy_nxt;
  logic  [N_TTL-1:0]                  take_event;

  always_comb begin
    for (int c = 0; c < N_TTL; c++) begin
      write[c] = stage2_valid_r && !i_abort && (stage2_channel_r == TTL_W'(c));
    end
  end

  // Apply the run of due entries from the head, in issue order
  always_comb begin
    for (int c = 0; c < N_TTL; c++) begin
      logic [ENTRY_W-1:0] slot;
      pop[c]         = '0;
      apply[c]       = 1'b0;
      apply_level[c] = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        slot = head_r[c] + ENTRY_W'(i);
        run[c][i] = compared_r[c][slot] &&
                    (hi_lt_r[c][slot] || (hi_eq_r[c][slot] && lo_le_r[c][slot]));
        if (i > 0) begin
          run[c][i] = run[c][i] && run[c][i-1];
        end
        if (run[c][i]) begin
          pop[c][slot]   = 1'b1;
          apply[c]       = 1'b1;
          apply_level[c] = level_r[c][slot];
        end
      end
    end
  end

  // Head and occupancy after the run, selected by its one-hot length from
  // values formed off the registers, so no adder follows the compare
  always_comb begin
    for (int c = 0; c < N_TTL; c++) begin
      take_event[c]    = accept && (i_evt.channel == TTL_W'(c));
      run_length[c][0] = !run[c][0];
      for (int k = 1; k < QUEUE_DEPTH; k++) begin
        run_length[c][k] = run[c][k-1] && !run[c][k];
      end
      run_length[c][QUEUE_DEPTH] = run[c][QUEUE_DEPTH-1];

      head_nxt[c]                = '0;
      occupancy_nxt[c]           = '0;
      for (int k = 0; k <= QUEUE_DEPTH; k++) begin
        if (run_length[c][k]) begin
          head_nxt[c] = head_nxt[c] | (head_r[c] + ENTRY_W'(k));
          occupancy_nxt[c] = occupancy_nxt[c] |
                             (occupancy_r[c] - OCCUPANCY_W'(k) + OCCUPANCY_W'(take_event[c]));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      head_r      <= '0;
      tail_r      <= '0;
      occupancy_r <= '0;
      compared_r  <= '0;
    end else if (i_abort) begin
      valid_r     <= '0;
      head_r      <= '0;
      tail_r      <= '0;
      occupancy_r <= '0;
      compared_r  <= '0;
    end else begin
      for (int c = 0; c < N_TTL; c++) begin
        valid_r[c]    <= (valid_r[c] & ~pop[c]) | (write[c] ? (QUEUE_DEPTH'(1) << tail_r[c]) : '0);
        compared_r[c] <= valid_r[c] & ~pop[c];
        head_r[c]     <= head_nxt[c];
        if (write[c]) begin
          tail_r[c] <= tail_r[c] + 1'b1;
        end
        occupancy_r[c] <= occupancy_nxt[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_TTL; c++) begin
      if (write[c]) begin
        due_r[c][tail_r[c]]   <= stage2_due;
        level_r[c][tail_r[c]] <= stage2_level_r;
      end
    end
  end

  // Due compare, first stage
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_TTL; c++) begin
      for (int s = 0; s < QUEUE_DEPTH; s++) begin
        hi_lt_r[c][s] <= due_r[c][s][63:HALF_W] < tick_lead[63:HALF_W];
        hi_eq_r[c][s] <= due_r[c][s][63:HALF_W] == tick_lead[63:HALF_W];
        lo_le_r[c][s] <= due_r[c][s][HALF_W-1:0] <= tick_lead[HALF_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic [N_TTL-1:0] ttl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ttl_r <= '0;
    end else begin
      for (int c = 0; c < N_TTL; c++) begin
        if (i_abort) begin
          ttl_r[c] <= i_ttl_cfg[c].safe_level;
        end else if (apply[c]) begin
          ttl_r[c] <= apply_level[c];
        end
      end
    end
  end

  assign o_ttl = ttl_r;

  // ==========================================================================
  // Late count and fault queue
  // ==========================================================================

  logic   [       LATE_W-1:0] late_count_r;
  logic                       fault_pop;
  logic   [FAULT_COUNT_W-1:0] fault_count;
  logic   [     STAGES_W-1:0] in_flight;
  fault_t                     late_fault;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_count_r <= '0;
    end else if (late && (late_count_r != '1)) begin
      late_count_r <= late_count_r + 1'b1;
    end
  end

  assign o_late_count = late_count_r;

  // Room is kept for a fault from every event still in the pipeline
  assign in_flight  = STAGES_W'(stage1_valid_r) + STAGES_W'(stage2_valid_r) +
                      STAGES_W'(stage3_valid_r) + STAGES_W'(stage4_valid_r);
  assign fault_room = (32'(fault_count) + 32'(in_flight)) < FAULT_DEPTH;
  assign fault_pop = i_fault_ready && o_fault_valid;

  assign late_fault.code = FLT_LATE_TTL;
  assign late_fault.index = FAULT_INDEX_W'(stage4_channel_r);

  bcy_fifo #(
      .WIDTH($bits(fault_t)),
      .DEPTH(FAULT_DEPTH)
  ) u_fault_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (late),
      .i_push_data (late_fault),
      .i_pop       (fault_pop),
      .o_head_valid(o_fault_valid),
      .o_head      (o_fault),
      .o_count     (fault_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n

  for (genvar c = 0; c < N_TTL; c++) begin : g_channel_checks
    logic [OCCUPANCY_W-1:0] pending;

    always_comb begin
      pending = OCCUPANCY_W'($countones(valid_r[c]));
      pending = pending + OCCUPANCY_W'(stage1_valid_r && (stage1_channel_r == TTL_W'(c)));
      pending = pending + OCCUPANCY_W'(stage2_valid_r && (stage2_channel_r == TTL_W'(c)));
    end

    property p_occupancy_bound;
      @(posedge i_clk) disable iff (!i_rst_n) 32'(occupancy_r[c]) <= QUEUE_DEPTH;
    endproperty
    a_occupancy_bound :
    assert property (p_occupancy_bound);

    property p_occupancy_agrees;
      @(posedge i_clk) disable iff (!i_rst_n) occupancy_r[c] == pending;
    endproperty
    a_occupancy_agrees :
    assert property (p_occupancy_agrees);

    property p_write_free_slot;
      @(posedge i_clk) disable iff (!i_rst_n) write[c] |-> !valid_r[c][tail_r[c]];
    endproperty
    a_write_free_slot :
    assert property (p_write_free_slot);

    property p_safe_while_abort;
      @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_abort |=> (ttl_r[c] == $past(
          i_ttl_cfg[c].safe_level
      ));
    endproperty
    a_safe_while_abort :
    assert property (p_safe_while_abort);
  end

  // The lead tick is the tick that shows LEAD cycles later, through a load
  // as well
  localparam int unsigned WARM_W = $clog2(LEAD + 1);

  logic [WARM_W-1:0] warm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r <= '0;
    end else if (32'(warm_r) < LEAD) begin
      warm_r <= warm_r + WARM_W'(1);
    end
  end

  property p_lead_tick;
    @(posedge i_clk) i_rst_n && (32'(warm_r) == LEAD) |-> ($past(
        tick_lead, LEAD
    ) == i_time.tick);
  endproperty
  a_lead_tick :
  assert property (p_lead_tick);

  property p_accept_has_room;
    @(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (32'(occupancy_r[i_evt.channel]) < QUEUE_DEPTH) && fault_room;
  endproperty
  a_accept_has_room :
  assert property (p_accept_has_room);

  property p_fault_room;
    @(posedge i_clk) disable iff (!i_rst_n) late |-> (32'(fault_count) < FAULT_DEPTH);
  endproperty
  a_fault_room :
  assert property (p_fault_room);
`endif

endmodule
