// ============================================================================
// bcy_fb.sv : result file, result and fault queues, abort
// ============================================================================

module bcy_fb
  import bcy_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    // Only the sample flag and the frame number bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_time_t                                           i_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [        N_DET-1:0]                       i_dec_valid,
    input  result_t     [        N_DET-1:0]                       i_dec,
    input  logic                                                  i_pend_valid,
    input  logic        [        DET_W-1:0]                       i_pend_channel,
    input  win_num_t                                              i_pend_window,
    output result_t     [        N_DET-1:0][  N_RESULT_SLOTS-1:0] o_results,
    output logic        [        N_DET-1:0]                       o_bcast_valid,
    output result_t     [        N_DET-1:0]                       o_bcast,
    input  logic                                                  i_result_pop,
    output logic                                                  o_result_head_valid,
    output result_rec_t                                           o_result_head,
    output logic        [QUEUE_COUNT_W-1:0]                       o_result_count,
    output logic        [QUEUE_COUNT_W-1:0]                       o_result_drops,
    input  logic        [  N_FAULT_SRC-1:0]                       i_fault_valid,
    input  fault_t      [  N_FAULT_SRC-1:0]                       i_fault,
    output logic        [  N_FAULT_SRC-1:0]                       o_fault_ready,
    input  logic        [  N_FAULT_SRC-1:0][FAULT_SRC_DROP_W-1:0] i_fault_src_drops,

    // Camera correction lanes
    input  logic                                           i_cam_pend_valid,
    input  lane_t                                          i_cam_pend_lane,
    input  win_num_t                                       i_cam_pend_window,
    input  logic                                           i_cam_result_valid,
    input  cam_result_t                                    i_cam_result,
    output win_num_t     [N_LANES-1:0][N_RESULT_SLOTS-1:0] o_cam_windows,
    output cam_outcome_e [N_LANES-1:0][N_RESULT_SLOTS-1:0] o_cam_outcomes,
    output logic                                           o_result_head_source,
    input  logic                                           i_cam_fault_valid,
    input  fault_t                                         i_cam_fault,
    output logic                                           o_cam_fault_ready,

    input  logic                            i_fault_pop,
    output logic                            o_fault_head_valid,
    output fault_rec_t                      o_fault_head,
    output logic       [ EVENT_COUNT_W-1:0] o_fault_drops,
    output logic       [ QUEUE_COUNT_W-1:0] o_fault_count,
    input  logic       [ABORT_ENABLE_W-1:0] i_abort_enable,
    input  logic                            i_abort_req_reg,
    input  logic                            i_abort_req_seq,
    input  logic                            i_underrun,
    input  logic                            i_ramp_done,
    input  logic                            i_abort_clear_req,
    output logic                            o_abort,
    output logic                            o_abort_done,
    output logic                            o_abort_clear
);

  localparam int unsigned SLOT_SEL_W = $clog2(N_RESULT_SLOTS);
  localparam int unsigned FAULT_DEPTH = 32;
  localparam int unsigned FAULT_COUNT_W = $clog2(FAULT_DEPTH + 1);
  localparam int unsigned FAULT_DROP_W = EVENT_COUNT_W;
  localparam int unsigned SRC_DROPS_W = $clog2(N_FAULT_SRC * (2 ** FAULT_SRC_DROP_W - 1) + 1);
  localparam int unsigned FRAME_LSB = PHASE_W;
  // The camera source follows the nine sources of release 1.3
  localparam int unsigned N_ARB_SRC = N_FAULT_SRC + 1;
  localparam int unsigned ARB_CAM = N_FAULT_SRC;

  // ==========================================================================
  // Result register file and broadcast
  // ==========================================================================

  result_t  [N_DET-1:0][N_RESULT_SLOTS-1:0] results_r;
  result_t  [N_DET-1:0][N_RESULT_SLOTS-1:0] results_shown;
  logic     [N_DET-1:0]                     bcast_valid_r;
  result_t  [N_DET-1:0]                     bcast_r;

  // Pending mark register
  // The mark arrives late in the cycle, behind the fault arbiter's ready, the
  // readout's window ready and the sequencer's accept, so it is registered
  // here and laid over its entry for the one cycle before the entry takes it.
  logic                                     pend_valid_r;
  logic     [DET_W-1:0]                     pend_channel_r;
  win_num_t                                 pend_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else begin
      pend_valid_r <= i_pend_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pend_valid) begin
      pend_channel_r <= i_pend_channel;
      pend_window_r  <= i_pend_window;
    end
  end

  // A pending mark wins over a decision on the same entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < N_DET; c++) begin
        for (int s = 0; s < N_RESULT_SLOTS; s++) begin
          results_r[c][s] <= '{window: '0, result: RES_NONE};
        end
      end
    end else begin
      for (int c = 0; c < N_DET; c++) begin
        for (int s = 0; s < N_RESULT_SLOTS; s++) begin
          if (pend_valid_r && (pend_channel_r == DET_W'(c)) &&
              (pend_window_r[SLOT_SEL_W-1:0] == SLOT_SEL_W'(s))) begin
            results_r[c][s] <= '{window: pend_window_r, result: RES_PENDING};
          end else if (i_dec_valid[c] &&
                       (i_dec[c].window[SLOT_SEL_W-1:0] == SLOT_SEL_W'(s)) &&
                       (results_shown[c][s].window == i_dec[c].window)) begin
            results_r[c][s] <= i_dec[c];
          end
        end
      end
    end
  end

  always_comb begin
    results_shown = results_r;
    if (pend_valid_r) begin
      results_shown[pend_channel_r][pend_window_r[SLOT_SEL_W-1:0]] = '{
          window: pend_window_r,
          result: RES_PENDING
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_valid_r <= '0;
    end else begin
      bcast_valid_r <= i_dec_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_DET; c++) begin
      if (i_dec_valid[c]) begin
        bcast_r[c] <= i_dec[c];
      end
    end
  end

  assign o_results     = results_shown;
  assign o_bcast_valid = bcast_valid_r;
  assign o_bcast       = bcast_r;

  // ==========================================================================
  // Lane result entries
  // ==========================================================================

  // Lane results feed only the sequencer, which reads the entries, so they
  // have no broadcast register
  win_num_t     [N_LANES-1:0][N_RESULT_SLOTS-1:0] cam_windows_r;
  cam_outcome_e [N_LANES-1:0][N_RESULT_SLOTS-1:0] cam_outcomes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cam_windows_r  <= '0;
      cam_outcomes_r <= '{default: '{default: CAM_NONE}};
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        for (int s = 0; s < N_RESULT_SLOTS; s++) begin
          if (i_cam_pend_valid && (i_cam_pend_lane == LANE_W'(l)) &&
              (i_cam_pend_window[SLOT_SEL_W-1:0] == SLOT_SEL_W'(s))) begin
            cam_windows_r[l][s]  <= i_cam_pend_window;
            cam_outcomes_r[l][s] <= CAM_PENDING;
          end else if (i_cam_result_valid && (i_cam_result.lane == LANE_W'(l)) &&
                       (i_cam_result.window[SLOT_SEL_W-1:0] == SLOT_SEL_W'(s)) &&
                       (cam_windows_r[l][s] == i_cam_result.window)) begin
            cam_outcomes_r[l][s] <= i_cam_result.outcome;
          end
        end
      end
    end
  end

  assign o_cam_windows  = cam_windows_r;
  assign o_cam_outcomes = cam_outcomes_r;

  // ==========================================================================
  // Result queue
  // ==========================================================================

  bcy_fb_result u_result (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dec_valid  (i_dec_valid),
      .i_dec        (i_dec),
      .i_cam_valid  (i_cam_result_valid),
      .i_cam        (i_cam_result),
      .i_pop        (i_result_pop),
      .o_head_valid (o_result_head_valid),
      .o_head       (o_result_head),
      .o_head_source(o_result_head_source),
      .o_count      (o_result_count),
      .o_drops      (o_result_drops)
  );

  // ==========================================================================
  // Fault arbiter and queue
  // ==========================================================================

  logic   [N_ARB_SRC-1:0] arb_valid;
  fault_t [N_ARB_SRC-1:0] arb_fault;
  logic   [N_ARB_SRC-1:0] fault_above_r;
  logic   [N_ARB_SRC-1:0] fault_upper;
  logic   [N_ARB_SRC-1:0] fault_grant;
  logic   [N_ARB_SRC-1:0] fault_enabled;
  logic                   fault_accept;
  fault_t                 fault_granted;
  logic                   fault_abort_req;

  assign arb_valid = {i_cam_fault_valid, i_fault_valid};
  assign arb_fault = {i_cam_fault, i_fault};

  // Round robin from above the last grant
  always_comb begin
    fault_upper = arb_valid & fault_above_r;
    fault_grant = '0;
    for (int s = N_ARB_SRC - 1; s >= 0; s--) begin
      if (arb_valid[s]) begin
        fault_grant = N_ARB_SRC'(1) << s;
      end
    end
    for (int s = N_ARB_SRC - 1; s >= 0; s--) begin
      if (fault_upper[s]) begin
        fault_grant = N_ARB_SRC'(1) << s;
      end
    end
  end

  always_comb begin
    fault_granted = '0;
    for (int s = 0; s < N_ARB_SRC; s++) begin
      fault_enabled[s] = i_abort_enable[arb_fault[s].code];
      if (fault_grant[s]) begin
        fault_granted = fault_granted | arb_fault[s];
      end
    end
  end

  assign fault_accept      = |arb_valid;
  assign fault_abort_req   = |(fault_grant & fault_enabled);
  assign o_fault_ready     = fault_grant[N_FAULT_SRC-1:0];
  assign o_cam_fault_ready = fault_grant[ARB_CAM];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_above_r <= '1;
    end else if (fault_accept) begin
      // Sources strictly above the granted one
      fault_above_r <= ~((fault_grant << 1) - N_ARB_SRC'(1));
    end
  end

  logic                           accepted_valid_r;
  fault_rec_t                     accepted_r;
  logic                           fault_push;
  logic                           fault_pop;
  logic       [FAULT_COUNT_W-1:0] fault_count;
  logic       [ FAULT_DROP_W-1:0] fault_drops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_valid_r <= 1'b0;
    end else begin
      accepted_valid_r <= fault_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fault_accept) begin
      accepted_r.code  <= fault_granted.code;
      accepted_r.index <= fault_granted.index;
      accepted_r.frame <= i_time.tick[FRAME_LSB+:FRAME_TAG_W];
    end
  end

  assign fault_pop = i_fault_pop && o_fault_head_valid;
  assign fault_push = accepted_valid_r && ((fault_count < FAULT_COUNT_W'(FAULT_DEPTH)) || fault_pop);

  bcy_fifo #(
      .WIDTH($bits(fault_rec_t)),
      .DEPTH(FAULT_DEPTH)
  ) u_fault_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (fault_push),
      .i_push_data (accepted_r),
      .i_pop       (fault_pop),
      .o_head_valid(o_fault_head_valid),
      .o_head      (o_fault_head),
      .o_count     (fault_count)
  );

  // Drop count
  // The drops at the sources are summed into a register first, which keeps
  // the sum of nine terms out of the counter's carry path; the queue's own
  // drop is counted in the cycle after it, as ever
  logic                   queue_drop;
  logic [SRC_DROPS_W-1:0] src_drops;
  logic [SRC_DROPS_W-1:0] src_drops_r;
  logic [ FAULT_DROP_W:0] drops_total;

  assign queue_drop = accepted_valid_r && !fault_push;

  always_comb begin
    src_drops = '0;
    for (int s = 0; s < N_FAULT_SRC; s++) begin
      src_drops = src_drops + SRC_DROPS_W'(i_fault_src_drops[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_drops_r <= '0;
    end else begin
      src_drops_r <= src_drops;
    end
  end

  assign drops_total = {1'b0, fault_drops_r} + (FAULT_DROP_W + 1)'(src_drops_r)
                     + (FAULT_DROP_W + 1)'(queue_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_drops_r <= '0;
    end else if (drops_total[FAULT_DROP_W]) begin
      fault_drops_r <= '1;
    end else begin
      fault_drops_r <= drops_total[FAULT_DROP_W-1:0];
    end
  end

  assign o_fault_drops = fault_drops_r;
  assign o_fault_count = QUEUE_COUNT_W'(fault_count);

  // ==========================================================================
  // Abort controller
  // ==========================================================================

  // The first ramp frame's last slot leaves bcy_post N_SLOTS - 1 + HORNER_LAT
  // + POST_LAT cycles after the abort rises, and its done flag is registered
  // once more. Done is held off until then, so no clear can overtake the
  // abort in any unit whatever the ramp flag shows.
  localparam int unsigned AGE_W = $clog2(RAMP_AGE + 1);

  logic             abort_req;
  logic             abort_pending_r;
  logic             abort_r;
  logic             abort_clear_r;
  logic [AGE_W-1:0] abort_age_r;
  logic             ramp_ran;
  logic             clear_accept;

  assign abort_req    = i_abort_req_reg || i_abort_req_seq || i_underrun || fault_abort_req;
  assign ramp_ran     = (abort_age_r == AGE_W'(RAMP_AGE));
  assign clear_accept = i_abort_clear_req && o_abort_done;

  // A request made while the abort is high joins that abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_pending_r <= 1'b0;
      abort_r         <= 1'b0;
      abort_clear_r   <= 1'b0;
    end else begin
      abort_clear_r <= clear_accept;
      if (abort_r) begin
        abort_pending_r <= 1'b0;
        if (clear_accept) begin
          abort_r <= 1'b0;
        end
      end else if (abort_pending_r && i_time.sample) begin
        abort_pending_r <= 1'b0;
        abort_r         <= 1'b1;
      end else if (abort_req) begin
        abort_pending_r <= 1'b1;
      end
    end
  end

  // Cycles since the abort rose, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !abort_r) begin
      abort_age_r <= '0;
    end else if (!ramp_ran) begin
      abort_age_r <= abort_age_r + AGE_W'(1);
    end
  end

  // Done may rise only where a ramp frame has just left bcy_post, every
  // FRAME_CYCLES after the first. The settled flags of the early slots can
  // already hold while the late slots of the same frame are still in the
  // pipelines, and sampling the ramp flag at any other cycle sets done early.
  logic [PHASE_W-1:0] frame_phase_r;
  logic               abort_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !ramp_ran) begin
      frame_phase_r <= '0;
    end else begin
      frame_phase_r <= frame_phase_r + PHASE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_done_r <= 1'b0;
    end else begin
      abort_done_r <= o_abort_done;
    end
  end

  assign o_abort       = abort_r;
  assign o_abort_done  = abort_r && ramp_ran && i_ramp_done && (abort_done_r || (frame_phase_r == '0));
  assign o_abort_clear = abort_clear_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reset history
  // Look-back checks are held off while reset_began_r is set, because their
  // past values still hold the state from before the reset. disable iff sees
  // the reset released on its last edge, so checks that span edges are also
  // gated by the sampled i_rst_n.
  logic rst_n_q;
  logic reset_began_r;

  always_ff @(posedge i_clk) begin
    rst_n_q       <= i_rst_n;
    reset_began_r <= !i_rst_n && rst_n_q;
  end

  property p_one_fault_accept;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        fault_grant
    ) && ((fault_grant & ~arb_valid) == '0);
  endproperty
  a_one_fault_accept :
  assert property (p_one_fault_accept);

  property p_fault_always_accepted;
    @(posedge i_clk) disable iff (!i_rst_n) (|arb_valid) |-> (|fault_grant);
  endproperty
  a_fault_always_accepted :
  assert property (p_fault_always_accepted);

  property p_abort_rises_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !abort_r ##1 abort_r |-> $past(
        i_time.sample
    );
  endproperty
  a_abort_rises_at_sample :
  assert property (p_abort_rises_at_sample);

  property p_clear_after_done;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && abort_clear_r |-> !abort_r && $past(
        o_abort_done && i_abort_clear_req
    );
  endproperty
  a_clear_after_done :
  assert property (p_clear_after_done);

  // The abort has been high in each of the RAMP_AGE cycles before a clear
  logic [RAMP_AGE-1:0] abort_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_history_r <= '0;
    end else begin
      abort_history_r <= {abort_history_r[RAMP_AGE-2:0], abort_r};
    end
  end

  // The age counts a run of cycles that the history holds
  logic [RAMP_AGE-1:0] age_mask;

  always_comb begin
    for (int k = 0; k < RAMP_AGE; k++) begin
      age_mask[k] = (32'(abort_age_r) > k);
    end
  end

  property p_age_in_history;
    @(posedge i_clk) disable iff (!i_rst_n) (age_mask & ~abort_history_r) == '0;
  endproperty
  a_age_in_history :
  assert property (p_age_in_history);

  property p_clear_after_ramp_frame;
    @(posedge i_clk) disable iff (!i_rst_n) clear_accept |-> abort_r && (&abort_history_r);
  endproperty
  a_clear_after_ramp_frame :
  assert property (p_clear_after_ramp_frame);

  // A lane entry changes its window only for a pending mark on it, and
  // never returns to empty
  for (genvar l = 0; l < N_LANES; l++) begin : g_cam_entry_checks
    for (genvar s = 0; s < N_RESULT_SLOTS; s++) begin : g_slot
      property p_cam_entry_window;
        @(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && !(i_cam_pend_valid && (i_cam_pend_lane == LANE_W'(l)) &&
            (i_cam_pend_window[SLOT_SEL_W-1:0] == SLOT_SEL_W'(s))) |=> $stable(
            cam_windows_r[l][s]
        );
      endproperty
      a_cam_entry_window :
      assert property (p_cam_entry_window);

      property p_cam_entry_kept;
        @(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && (cam_outcomes_r[l][s] != CAM_NONE) |=> (cam_outcomes_r[l][s] != CAM_NONE);
      endproperty
      a_cam_entry_kept :
      assert property (p_cam_entry_kept);
    end
  end

  property p_cam_window_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_cam_pend_valid |=> (cam_windows_r[$past(
        i_cam_pend_lane
    )][$past(
        i_cam_pend_window[SLOT_SEL_W-1:0]
    )] == $past(
        i_cam_pend_window
    ));
  endproperty
  a_cam_window_slot :
  assert property (p_cam_window_slot);
`endif

endmodule
