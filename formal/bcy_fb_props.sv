// ============================================================================
// bcy_fb_props.sv : fault and result queue order checks
// ============================================================================

module bcy_fb_props
  import bcy_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input frame_time_t                   i_time,
    input logic        [      N_DET-1:0] i_dec_valid,
    input result_t     [      N_DET-1:0] i_dec,
    input logic                          i_result_pop,
    input logic                          i_result_head_valid,
    input result_rec_t                   i_result_head,
    input logic        [N_FAULT_SRC-1:0] i_fault_valid,
    input fault_t      [N_FAULT_SRC-1:0] i_fault,
    input logic        [N_FAULT_SRC-1:0] i_fault_ready,
    input logic                          i_fault_pop,
    input logic                          i_fault_head_valid,
    input fault_rec_t                    i_fault_head,
    input logic                          i_accepted_valid,
    input fault_rec_t                    i_accepted,
    input logic                          i_abort,
    input logic                          i_abort_done,
    input logic                          i_abort_clear,
    input logic        [            5:0] i_abort_age
);

  localparam int unsigned FAULT_DEPTH = 32;
  localparam int unsigned RESULT_DEPTH = 32;
  localparam int unsigned COUNT_W = 6;
  // A record whose predecessors have all been popped is at the head two
  // cycles after it was accepted or decided
  localparam int unsigned FAULT_LATENCY = 2;
  localparam int unsigned RESULT_LATENCY = 2;
  localparam int unsigned AGE_W = 6;

  // ==========================================================================
  // Watch choice
  // ==========================================================================

  // The proof watches any one record, chosen freely by inputs of its
  // wrapper. In simulation the choice is random. A new record is watched
  // once the last one has left.
  logic             fault_pick;
  logic             result_pick;
  logic [DET_W-1:0] result_pick_channel;

`ifdef FORMAL
  assign fault_pick          = bcy_fb_env.i_fault_pick;
  assign result_pick         = bcy_fb_env.i_result_pick;
  assign result_pick_channel = bcy_fb_env.i_result_pick_channel;
`else
  logic [15:0] lfsr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= 16'hace1;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
    end
  end

  assign fault_pick          = lfsr_r[0];
  assign result_pick         = lfsr_r[1];
  assign result_pick_channel = lfsr_r[2+:DET_W];
`endif

  // ==========================================================================
  // Fault path
  // ==========================================================================

  logic                     fault_take;
  fault_rec_t               fault_taken;
  logic                     fault_pop;
  logic       [COUNT_W-1:0] fault_outstanding_r;

  logic                     fault_watch_r;
  logic       [COUNT_W-1:0] fault_ahead_r;
  fault_rec_t               fault_record_r;
  logic       [        1:0] fault_age_r;
  logic                     fault_due;

  always_comb begin
    fault_take  = |(i_fault_ready & i_fault_valid);
    fault_taken = '0;
    for (int s = 0; s < N_FAULT_SRC; s++) begin
      if (i_fault_ready[s] && i_fault_valid[s]) begin
        fault_taken.code  = i_fault[s].code;
        fault_taken.index = i_fault[s].index;
      end
    end
    fault_taken.frame = i_time.tick[PHASE_W+:FRAME_TAG_W];
  end

  assign fault_pop = i_fault_pop && i_fault_head_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_outstanding_r <= '0;
    end else begin
      fault_outstanding_r <= fault_outstanding_r + COUNT_W'(fault_take) - COUNT_W'(fault_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_watch_r <= 1'b0;
      fault_ahead_r <= '0;
      fault_age_r   <= '0;
    end else if (!fault_watch_r) begin
      if (fault_take && fault_pick) begin
        fault_watch_r  <= 1'b1;
        fault_ahead_r  <= fault_outstanding_r - COUNT_W'(fault_pop);
        fault_record_r <= fault_taken;
        fault_age_r    <= '0;
      end
    end else begin
      if (fault_pop) begin
        if (fault_ahead_r == '0) begin
          fault_watch_r <= 1'b0;
        end else begin
          fault_ahead_r <= fault_ahead_r - 1'b1;
        end
      end
      if (fault_age_r != '1) begin
        fault_age_r <= fault_age_r + 1'b1;
      end
    end
  end

  assign fault_due = fault_watch_r && (fault_ahead_r == '0);

  // ==========================================================================
  // Result path
  // ==========================================================================

  logic                      result_take;
  logic        [COUNT_W-1:0] result_take_count;
  logic        [COUNT_W-1:0] result_below;
  logic                      result_pop;
  logic        [COUNT_W-1:0] result_outstanding_r;

  logic                      result_watch_r;
  logic        [COUNT_W-1:0] result_ahead_r;
  result_rec_t               result_record_r;
  logic        [  AGE_W-1:0] result_age_r;
  logic                      result_due;

  always_comb begin
    result_take_count = '0;
    result_below      = '0;
    for (int c = 0; c < N_DET; c++) begin
      result_take_count = result_take_count + COUNT_W'(i_dec_valid[c]);
      if (DET_W'(c) < result_pick_channel) begin
        result_below = result_below + COUNT_W'(i_dec_valid[c]);
      end
    end
  end

  assign result_take = result_pick && i_dec_valid[result_pick_channel];
  assign result_pop  = i_result_pop && i_result_head_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_outstanding_r <= '0;
    end else begin
      result_outstanding_r <= result_outstanding_r + result_take_count - COUNT_W'(result_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_watch_r <= 1'b0;
      result_ahead_r <= '0;
      result_age_r   <= '0;
    end else if (!result_watch_r) begin
      if (result_take) begin
        result_watch_r          <= 1'b1;
        result_ahead_r          <= result_outstanding_r + result_below - COUNT_W'(result_pop);
        result_record_r.channel <= result_pick_channel;
        result_record_r.window  <= i_dec[result_pick_channel].window;
        result_record_r.result  <= i_dec[result_pick_channel].result;
        result_age_r            <= '0;
      end
    end else begin
      if (result_pop) begin
        if (result_ahead_r == '0) begin
          result_watch_r <= 1'b0;
        end else begin
          result_ahead_r <= result_ahead_r - 1'b1;
        end
      end
      if (result_age_r != '1) begin
        result_age_r <= result_age_r + 1'b1;
      end
    end
  end

  assign result_due = result_watch_r && (result_ahead_r == '0);

  // ==========================================================================
  // Environment of the proof
  // ==========================================================================

`ifdef FORMAL
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Neither queue fills, and a channel decides at most twice in 32 cycles
  logic [N_DET-1:0][AGE_W-1:0] last_age_r;
  logic [N_DET-1:0][AGE_W-1:0] prev_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_age_r <= '1;
      prev_age_r <= '1;
    end else begin
      for (int c = 0; c < N_DET; c++) begin
        if (i_dec_valid[c]) begin
          last_age_r[c] <= '0;
          prev_age_r[c] <= (last_age_r[c] == '1) ? last_age_r[c] : last_age_r[c] + 1'b1;
        end else begin
          if (last_age_r[c] != '1) begin
            last_age_r[c] <= last_age_r[c] + 1'b1;
          end
          if (prev_age_r[c] != '1) begin
            prev_age_r[c] <= prev_age_r[c] + 1'b1;
          end
        end
      end
    end
  end

  logic rate_ok;

  always_comb begin
    rate_ok = 1'b1;
    for (int c = 0; c < N_DET; c++) begin
      if (i_dec_valid[c] && (32'(prev_age_r[c]) < 31)) begin
        rate_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      m_fault_room : assume (!(|i_fault_valid) || (32'(fault_outstanding_r) < FAULT_DEPTH));
      m_result_room : assume (32'(result_outstanding_r) + 32'(result_take_count) <= RESULT_DEPTH);
      m_result_rate : assume (rate_ok);
    end
  end
`endif

  // ==========================================================================
  // Queue overflow
  // ==========================================================================

  // A record that a full queue drops is not tracked, so the checks of that
  // queue stop until the next reset. The proof assumes that neither fills.
  logic fault_full_r;
  logic result_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_full_r  <= 1'b0;
      result_full_r <= 1'b0;
    end else begin
      if (fault_take && (32'(fault_outstanding_r) >= FAULT_DEPTH)) begin
        fault_full_r <= 1'b1;
      end
      if ((32'(result_outstanding_r) + 32'(result_take_count)) > RESULT_DEPTH) begin
        result_full_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Helper invariants of the fault proof
  // ==========================================================================

`ifdef FORMAL
  // The queue's storage is named through the packed view bound into the
  // register file wrapper
  logic [4:0] fault_slot;
  logic       fault_in_queue;
  logic       fault_helpers_ok;

  assign fault_slot     = u_fault_fifo.rptr_r + fault_ahead_r[4:0];
  assign fault_in_queue = 32'(fault_ahead_r) < 32'(u_fault_fifo.count_r);

  always_comb begin
    fault_helpers_ok = (32'(u_fault_fifo.count_r) <= FAULT_DEPTH)
        && ((u_fault_fifo.wptr_r - u_fault_fifo.rptr_r) == u_fault_fifo.count_r[4:0])
        && (fault_outstanding_r == COUNT_W'(u_fault_fifo.count_r) + COUNT_W'(i_accepted_valid))
        && ((u_fault_fifo.count_r == '0)
            || (i_fault_head == u_fault_fifo.u_ram.u_ram_view.words[u_fault_fifo.rptr_r]));
    if (fault_watch_r) begin
      if (fault_age_r == '0) begin
        fault_helpers_ok = fault_helpers_ok && i_accepted_valid && (i_accepted == fault_record_r)
                        && (32'(fault_ahead_r) == 32'(u_fault_fifo.count_r));
      end else begin
        fault_helpers_ok = fault_helpers_ok && fault_in_queue
                        && (u_fault_fifo.u_ram.u_ram_view.words[fault_slot] == fault_record_r);
      end
    end
  end

  h_fault_helpers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fault_helpers_ok);
`endif

  // ==========================================================================
  // Abort length
  // ==========================================================================

  // Cycles in a row that the abort has been high before this one, held at
  // one more than the first ramp frame needs
  localparam int unsigned RAMP_AGE = N_SLOTS + HORNER_LAT + POST_LAT;
  localparam int unsigned RUN_W = $clog2(RAMP_AGE + 2);

  logic [RUN_W-1:0] abort_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_abort) begin
      abort_run_r <= '0;
    end else if (32'(abort_run_r) <= RAMP_AGE) begin
      abort_run_r <= abort_run_r + RUN_W'(1);
    end
  end

  a_abort_done_after_ramp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_abort_done || (32'(abort_run_r) >= RAMP_AGE));

  a_abort_clear_after_ramp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_abort_clear || (32'(abort_run_r) > RAMP_AGE));

`ifdef FORMAL
  h_abort_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(i_abort_age) == ((32'(abort_run_r) > RAMP_AGE) ? RAMP_AGE : 32'(abort_run_r))));
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  a_fault_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_full_r)
      !(fault_due && i_fault_head_valid) || (i_fault_head == fault_record_r));

  a_fault_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_full_r)
      !(fault_due && (32'(fault_age_r) >= FAULT_LATENCY)) || i_fault_head_valid);

  a_fault_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_full_r)
      !i_fault_head_valid || (fault_outstanding_r != '0));

  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || result_full_r)
      !(result_due && i_result_head_valid) || (i_result_head == result_record_r));

  a_result_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || result_full_r)
      !(result_due && (32'(result_age_r) >= RESULT_LATENCY)) || i_result_head_valid);

  a_result_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || result_full_r)
      !i_result_head_valid || (result_outstanding_r != '0));
`else
  a_fault_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_full_r)
      fault_due && i_fault_head_valid |-> i_fault_head == fault_record_r);

  a_fault_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_full_r)
      fault_due && (32'(fault_age_r) >= FAULT_LATENCY) |-> i_fault_head_valid);

  a_fault_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_full_r)
      i_fault_head_valid |-> fault_outstanding_r != '0);

  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || result_full_r)
      result_due && i_result_head_valid |-> i_result_head == result_record_r);

  a_result_arrives :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || result_full_r)
      result_due && (32'(result_age_r) >= RESULT_LATENCY) |-> i_result_head_valid);

  a_result_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || result_full_r)
      i_result_head_valid |-> result_outstanding_r != '0);
`endif

endmodule

bind bcy_fb bcy_fb_props u_fb_props (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_time             (i_time),
    .i_dec_valid        (i_dec_valid),
    .i_dec              (i_dec),
    .i_result_pop       (i_result_pop),
    .i_result_head_valid(o_result_head_valid),
    .i_result_head      (o_result_head),
    .i_fault_valid      (i_fault_valid),
    .i_fault            (i_fault),
    .i_fault_ready      (o_fault_ready),
    .i_fault_pop        (i_fault_pop),
    .i_fault_head_valid (o_fault_head_valid),
    .i_fault_head       (o_fault_head),
    .i_accepted_valid   (accepted_valid_r),
    .i_accepted         (accepted_r),
    .i_abort            (o_abort),
    .i_abort_done       (o_abort_done),
    .i_abort_clear      (o_abort_clear),
    .i_abort_age        (6'(abort_age_r))
);
