// ============================================================================
// bcy_post.sv : calibration, clamps, abort ramp and clamp faults
// ============================================================================

module bcy_post
  import bcy_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  frame_time_t                     i_time,
    input  tbl_wr_t                         i_tbl_wr,
    input  logic                            i_bank,
    input  logic                            i_cal_valid,
    input  htag_t       [      N_PIPES-1:0] i_htag,
    input  hslot_t      [      N_PIPES-1:0] i_hslot,
    output pslot_t      [      N_PIPES-1:0] o_pslot,
    input  logic                            i_abort,
    output logic                            o_ramp_done,
    input  logic                            i_restart,
    input  code_t       [       N_ELEC-1:0] i_applied,
    input  logic                            i_clamp_clear,
    output logic        [       N_ELEC-1:0] o_clamp_sticky,
    output logic        [EVENT_COUNT_W-1:0] o_clamp_count,
    output logic                            o_fault_valid,
    output fault_t                          o_fault,
    input  logic                            i_fault_ready
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned CAL_BITS = $bits(cal_t);
  localparam int unsigned CAL_WORD_W = $clog2(CAL_WORDS);
  // The restart age spans every record still in flight
  localparam int unsigned AGE_W = $clog2(RAMP_AGE + 1);
  localparam int unsigned CLAMP_COUNT_W = EVENT_COUNT_W;
  localparam int unsigned CLAMPS_W = PIPE_W + 1;
  localparam int unsigned FIRST_OUT = PH_FANOUT + HORNER_LAT + POST_LAT;

  // The neighbor table is read one cycle ahead of the Horner value. Tags
  // wait here until then, and the frame flags are tapped for that read, the
  // history read and the input stage after the mixing.
  localparam int unsigned NBR_LEAD = 1;
  localparam int unsigned TAG_STAGES = HORNER_LAT - HTAG_LAT - NBR_LEAD;
  localparam int unsigned FLAG_NBR = HORNER_LAT - NBR_LEAD;
  localparam int unsigned FLAG_LEAD = HORNER_LAT + MIX_LAT - HIST_LEAD;
  localparam int unsigned FLAG_STAGES = HORNER_LAT + MIX_LAT;

  typedef struct packed {
    logic ramp;
    logic bank;
    logic cal_ok;
  } frame_flags_t;

  // ==========================================================================
  // Frame flags and schedule
  // ==========================================================================

  // Each frame's abort, bank and calibration-valid state, sampled at its
  // fan-out cycle and delayed to meet the frame's Horner records
  frame_flags_t                   frame_cur;
  frame_flags_t                   frame_r;
  frame_flags_t [FLAG_STAGES-1:0] frame_line_r;
  frame_flags_t                   frame_in;
  frame_flags_t                   frame_ahead;
  frame_flags_t                   frame_nbr;

  always_comb begin
    frame_cur = frame_r;
    if (i_time.fanout) begin
      frame_cur = '{ramp: i_abort, bank: i_bank, cal_ok: i_cal_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r      <= '0;
      frame_line_r <= '0;
    end else begin
      frame_r      <= frame_cur;
      frame_line_r <= {frame_line_r[FLAG_STAGES-2:0], frame_cur};
    end
  end

  assign frame_in    = frame_line_r[FLAG_STAGES-1];
  assign frame_ahead = frame_line_r[FLAG_LEAD-1];
  assign frame_nbr   = frame_line_r[FLAG_NBR-1];

  logic unused_time;
  assign unused_time = ^{i_time.sample, i_time.tick, frame_ahead.cal_ok, frame_nbr.cal_ok};

  // ==========================================================================
  // Horner tags
  // ==========================================================================

  htag_t [TAG_STAGES-1:0][N_PIPES-1:0] htag_line_r;
  htag_t [   N_PIPES-1:0]              htag_nbr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      htag_line_r <= '0;
    end else begin
      htag_line_r <= {htag_line_r[TAG_STAGES-2:0], i_htag};
    end
  end

  assign htag_nbr = htag_line_r[TAG_STAGES-1];

  // ==========================================================================
  // Crosstalk mixing
  // ==========================================================================

  // Every pipeline offers the neighbor value and terms of its electrode as
  // the Horner value arrives, and takes w back MIX_LAT + 1 cycles later, in
  // its calibration read stage
  hval_t   [N_PIPES-1:0]              mix_nbr;
  couple_t [N_PIPES-1:0][N_TERMS-1:0] mix_terms;
  wval_t   [N_PIPES-1:0]              mix_w;
  logic                               mix_valid;
  logic    [ SLOT_W-1:0]              mix_slot;

  bcy_post_mix u_mix (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_hslot[0].valid),
      .i_slot (i_hslot[0].slot),
      .i_nbr  (mix_nbr),
      .i_terms(mix_terms),
      .o_valid(mix_valid),
      .o_slot (mix_slot),
      .o_w    (mix_w)
  );

  // ==========================================================================
  // Restart age
  // ==========================================================================

  // Cycles since the last restart, saturating. Records of frames that fanned
  // out before the restart leave no state behind.
  logic [AGE_W-1:0] restart_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_age_r <= '1;
    end else if (i_restart) begin
      restart_age_r <= '0;
    end else if (restart_age_r != '1) begin
      restart_age_r <= restart_age_r + AGE_W'(1);
    end
  end

  // ==========================================================================
  // Calibration table write
  // ==========================================================================

  logic                  cal_wr_valid_r;
  logic                  cal_wr_bank_r;
  logic [CAL_WORD_W-1:0] cal_wr_word_r;
  logic [    WORD_W-1:0] cal_wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_wr_valid_r <= 1'b0;
    end else begin
      cal_wr_valid_r <= i_tbl_wr.valid && (i_tbl_wr.table_id == TBL_CAL)
                     && (i_tbl_wr.addr < TBL_ADDR_W'(CAL_WORDS));
    end
  end

  always_ff @(posedge i_clk) begin
    cal_wr_bank_r <= i_tbl_wr.bank;
    cal_wr_word_r <= i_tbl_wr.addr[CAL_WORD_W-1:0];
    cal_wr_data_r <= i_tbl_wr.data;
  end

  // ==========================================================================
  // Pipelines
  // ==========================================================================

  logic [N_PIPES-1:0]              pipe_clamp;
  logic [N_PIPES-1:0][N_SLOTS-1:0] pipe_sticky;
  logic [N_PIPES-1:0][N_SLOTS-1:0] pipe_settled;
  logic [N_PIPES-1:0]              cand_valid;
  logic [N_PIPES-1:0][ SLOT_W-1:0] cand_slot;
  logic [N_PIPES-1:0]              cand_step;
  logic [N_PIPES-1:0]              take;
  logic [N_PIPES-1:0]              out_hold;
  logic [ SLOT_W-1:0]              out_slot;

  // Word e holds electrode e, which is pipe e % 16 and slot e / 16
  for (genvar p = 0; p < N_PIPES; p++) begin : g_pipe
    code_t [N_SLOTS-1:0] pipe_applied;

    for (genvar s = 0; s < N_SLOTS; s++) begin : g_elec
      assign pipe_applied[s]             = i_applied[s*N_PIPES+p];
      assign o_clamp_sticky[s*N_PIPES+p] = pipe_sticky[p][s];
    end

    bcy_post_pipe #(
        .AGE_W(AGE_W)
    ) u_pipe (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_htag        (htag_nbr[p]),
        .i_nbr_ramp    (frame_nbr.ramp),
        .i_nbr_bank    (frame_nbr.bank),
        .i_htag_ramp   (frame_ahead.ramp),
        .i_htag_bank   (frame_ahead.bank),
        .i_hslot       (i_hslot[p]),
        .o_nbr         (mix_nbr[p]),
        .o_terms       (mix_terms[p]),
        .i_w           (mix_w[p]),
        .i_ramp        (frame_in.ramp),
        .i_ramp_bank   (frame_in.bank),
        .i_cal_ok      (frame_in.cal_ok),
        .i_abort       (i_abort),
        .i_restart     (i_restart),
        .i_restart_age (restart_age_r),
        .i_applied     (pipe_applied),
        .i_cal_wr_valid(cal_wr_valid_r && (cal_wr_word_r[PIPE_W-1:0] == PIPE_W'(p))),
        .i_cal_wr_bank (cal_wr_bank_r),
        .i_cal_wr_slot (SLOT_W'(cal_wr_word_r >> PIPE_W)),
        .i_cal_wr_data (cal_t'(cal_wr_data_r[CAL_BITS-1:0])),
        .i_clamp_clear (i_clamp_clear),
        .i_take        (take[p]),
        .i_out_hold    (out_hold[p]),
        .i_out_slot    (out_slot),
        .o_pslot       (o_pslot[p]),
        .o_clamp       (pipe_clamp[p]),
        .o_sticky      (pipe_sticky[p]),
        .o_settled     (pipe_settled[p]),
        .o_cand_valid  (cand_valid[p]),
        .o_cand_slot   (cand_slot[p]),
        .o_cand_step   (cand_step[p])
    );
  end

  // ==========================================================================
  // Clamp faults
  // ==========================================================================

  // Every pipeline offers its lowest pending electrode. The lowest pipeline
  // with an offer moves its electrode into the output register.
  logic                load;
  logic                pick_valid;
  logic   [PIPE_W-1:0] pick_pipe;
  fault_t              pick;
  logic                fault_valid_r;
  fault_t              fault_r;

  assign load = !fault_valid_r || i_fault_ready;

  always_comb begin
    pick_pipe = '0;
    for (int p = N_PIPES - 1; p >= 0; p--) begin
      if (cand_valid[p]) begin
        pick_pipe = PIPE_W'(p);
      end
    end
    pick_valid      = |cand_valid;
    pick.code       = cand_step[pick_pipe] ? FLT_STEP_CLAMP : FLT_WINDOW_CLAMP;
    pick.index      = {cand_slot[pick_pipe], pick_pipe};
    take            = '0;
    take[pick_pipe] = load && pick_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r <= 1'b0;
      fault_r       <= '{code: FLT_WINDOW_CLAMP, index: '0};
    end else if (load) begin
      fault_valid_r <= pick_valid;
      fault_r       <= pick;
    end
  end

  assign o_fault_valid = fault_valid_r;
  assign o_fault       = fault_r;

  // The electrode of a fault still offered keeps its sticky bit
  assign out_slot      = fault_r.index[PIPE_W+:SLOT_W];

  always_comb begin
    for (int p = 0; p < N_PIPES; p++) begin
      out_hold[p] = fault_valid_r && !i_fault_ready && (fault_r.index[PIPE_W-1:0] == PIPE_W'(p));
    end
  end

  // ==========================================================================
  // Clamp count
  // ==========================================================================

  logic [     CLAMPS_W-1:0] clamps_nxt;
  logic [     CLAMPS_W-1:0] clamps_r;
  logic [  CLAMP_COUNT_W:0] count_sum;
  logic [CLAMP_COUNT_W-1:0] count_r;

  always_comb begin
    clamps_nxt = '0;
    for (int p = 0; p < N_PIPES; p++) begin
      clamps_nxt = clamps_nxt + CLAMPS_W'(pipe_clamp[p]);
    end
  end

  assign count_sum = {1'b0, count_r} + (CLAMP_COUNT_W + 1)'(clamps_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clamps_r <= '0;
      count_r  <= '0;
    end else begin
      clamps_r <= clamps_nxt;
      count_r  <= count_sum[CLAMP_COUNT_W] ? '1 : count_sum[CLAMP_COUNT_W-1:0];
    end
  end

  assign o_clamp_count = count_r;

  // ==========================================================================
  // Ramp done
  // ==========================================================================

  // Ramp slots of a frame fanned out before this abort began can still set
  // the settled flags, so done also waits until a whole ramp frame of this
  // abort has left the pipelines.
  logic             ramp_done_r;
  logic [AGE_W-1:0] abort_age_r;
  logic             abort_aged;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ramp_done_r <= 1'b0;
    end else begin
      ramp_done_r <= &pipe_settled && !i_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_abort) begin
      abort_age_r <= '0;
    end else if (!abort_aged) begin
      abort_age_r <= abort_age_r + AGE_W'(1);
    end
  end

  assign abort_aged  = (abort_age_r == AGE_W'(RAMP_AGE));

  // A restart moves every last code, so the flag drops in its own cycle
  assign o_ramp_done = ramp_done_r && abort_aged && i_abort && !i_restart;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned WARM_W = $clog2(FIRST_OUT + 1);
  // Reads of a record run from the neighbor table read to the limit read
  localparam int unsigned READ_SPAN = NBR_LEAD + MIX_LAT + 7;

  // Cycles since reset, saturating, so that a tick loaded below FIRST_OUT
  // does not switch the schedule check off
  logic [WARM_W-1:0] warm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r <= '0;
    end else if (warm_r != WARM_W'(FIRST_OUT)) begin
      warm_r <= warm_r + WARM_W'(1);
    end
  end

  // Done needs a whole ramp frame of this abort. Its last slot leaves
  // FIRST_OUT + N_SLOTS - 1 cycles after the fan-out cycle, and the flag is
  // registered once more.
  logic [RAMP_AGE-1:0] abort_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_history_r <= '0;
    end else begin
      abort_history_r <= {abort_history_r[RAMP_AGE-2:0], i_abort};
    end
  end

  property p_done_after_ramp_frame;
    @(posedge i_clk) disable iff (!i_rst_n) o_ramp_done |-> &abort_history_r;
  endproperty
  a_done_after_ramp_frame :
  assert property (p_done_after_ramp_frame);

  logic              pslot_due;
  logic [SLOT_W-1:0] pslot_due_slot;

  assign pslot_due_slot = SLOT_W'(i_time.phase - PHASE_W'(FIRST_OUT));
  assign pslot_due      = (warm_r == WARM_W'(FIRST_OUT)) && (pslot_due_slot < SLOT_W'(N_SLOTS));

  for (genvar p = 0; p < N_PIPES; p++) begin : g_check
    property p_pslot_schedule;
      @(posedge i_clk) disable iff (!i_rst_n) o_pslot[p].valid == pslot_due;
    endproperty
    a_pslot_schedule :
    assert property (p_pslot_schedule);

    property p_pslot_slot;
      @(posedge i_clk) disable iff (!i_rst_n)
        o_pslot[p].valid |-> (o_pslot[p].slot == pslot_due_slot);
    endproperty
    a_pslot_slot :
    assert property (p_pslot_slot);
  end

  logic                       fault_held_r;
  fault_t                     fault_last_r;
  logic   [CLAMP_COUNT_W-1:0] count_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_held_r <= 1'b0;
      count_last_r <= '0;
    end else begin
      fault_held_r <= o_fault_valid && !i_fault_ready;
      count_last_r <= o_clamp_count;
    end
    fault_last_r <= o_fault;
  end

  property p_fault_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      fault_held_r |-> o_fault_valid && (o_fault == fault_last_r);
  endproperty
  a_fault_stable :
  assert property (p_fault_stable);

  property p_fault_code;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_fault_valid |-> (o_fault.code inside {FLT_WINDOW_CLAMP, FLT_STEP_CLAMP})
        && (o_fault.index < ELEC_W'(N_ELEC));
  endproperty
  a_fault_code :
  assert property (p_fault_code);

  // A saturating count never wraps
  property p_count_monotonic;
    @(posedge i_clk) disable iff (!i_rst_n) o_clamp_count >= count_last_r;
  endproperty
  a_count_monotonic :
  assert property (p_count_monotonic);

  // Banks read by the records in flight, from the neighbor table read to the
  // limit read READ_SPAN - 1 cycles later. A ramp or resting record reads
  // bank P. The rest values that held slots offer their neighbors are left
  // out, because bank P is the playing bank, which takes no load.
  logic [N_TABLE_BANKS-1:0]                    bank_read;
  logic [    READ_SPAN-2:0][N_TABLE_BANKS-1:0] bank_read_r;
  logic [N_TABLE_BANKS-1:0]                    bank_in_flight;

  always_comb begin
    bank_read = '0;
    for (int p = 0; p < N_PIPES; p++) begin
      if (htag_nbr[p].valid && (frame_nbr.ramp || htag_nbr[p].rest)) begin
        bank_read[frame_nbr.bank] = 1'b1;
      end else if (htag_nbr[p].valid && htag_nbr[p].eval) begin
        bank_read[htag_nbr[p].bank] = 1'b1;
      end
    end
    bank_in_flight = bank_read;
    for (int k = 0; k < READ_SPAN - 1; k++) begin
      bank_in_flight = bank_in_flight | bank_read_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_read_r <= '0;
    end else begin
      bank_read_r <= {bank_read_r[READ_SPAN-3:0], bank_read};
    end
  end

  // The mixing returns each slot in the calibration read stage
  logic [MIX_LAT:0]             mix_in_valid_r;
  logic [MIX_LAT:0][SLOT_W-1:0] mix_in_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mix_in_valid_r <= '0;
      mix_in_slot_r  <= '0;
    end else begin
      mix_in_valid_r <= {mix_in_valid_r[MIX_LAT-1:0], i_hslot[0].valid};
      mix_in_slot_r  <= {mix_in_slot_r[MIX_LAT-1:0], i_hslot[0].slot};
    end
  end

  property p_mix_aligned;
    @(posedge i_clk) disable iff (!i_rst_n)
      (mix_valid == mix_in_valid_r[MIX_LAT])
      && (!mix_valid || (mix_slot == mix_in_slot_r[MIX_LAT]));
  endproperty
  a_mix_aligned :
  assert property (p_mix_aligned);

  // Every pipeline carries the same slot in the same cycle
  logic hslot_apart;

  always_comb begin
    hslot_apart = 1'b0;
    for (int p = 1; p < N_PIPES; p++) begin
      if ((i_hslot[p].valid != i_hslot[0].valid)
          || (i_hslot[0].valid && (i_hslot[p].slot != i_hslot[0].slot))) begin
        hslot_apart = 1'b1;
      end
    end
  end

  property p_hslot_together;
    @(posedge i_clk) disable iff (!i_rst_n) !hslot_apart;
  endproperty
  a_hslot_together :
  assert property (p_hslot_together);

  // Old and new calibration never meet in one frame of a lane
  property p_cal_write_unread;
    @(posedge i_clk) disable iff (!i_rst_n) cal_wr_valid_r |-> !bank_in_flight[cal_wr_bank_r];
  endproperty
  a_cal_write_unread :
  assert property (p_cal_write_unread);
`endif

endmodule
