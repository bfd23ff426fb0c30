// ============================================================================
// bcy_post_pipe.sv : post-processing and electrode state of one pipeline
// ============================================================================

module bcy_post_pipe
  import bcy_pkg::*;
#(
    parameter int unsigned AGE_W = 6
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  htag_t                 i_htag,
    input  logic                  i_nbr_ramp,
    input  logic                  i_nbr_bank,
    input  logic                  i_htag_ramp,
    input  logic                  i_htag_bank,
    input  hslot_t                i_hslot,
    output hval_t                 o_nbr,
    output couple_t [N_TERMS-1:0] o_terms,
    input  wval_t                 i_w,
    input  logic                  i_ramp,
    input  logic                  i_ramp_bank,
    input  logic                  i_cal_ok,
    input  logic                  i_abort,
    input  logic                  i_restart,
    input  logic    [  AGE_W-1:0] i_restart_age,
    input  code_t   [N_SLOTS-1:0] i_applied,
    input  logic                  i_cal_wr_valid,
    input  logic                  i_cal_wr_bank,
    input  logic    [ SLOT_W-1:0] i_cal_wr_slot,
    input  cal_t                  i_cal_wr_data,
    input  logic                  i_clamp_clear,
    input  logic                  i_take,
    input  logic                  i_out_hold,
    input  logic    [ SLOT_W-1:0] i_out_slot,
    output pslot_t                o_pslot,
    output logic                  o_clamp,
    output logic    [N_SLOTS-1:0] o_sticky,
    output logic    [N_SLOTS-1:0] o_settled,
    output logic                  o_cand_valid,
    output logic    [ SLOT_W-1:0] o_cand_slot,
    output logic                  o_cand_step
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // Stages and output width of bcy_post_calc
  localparam int unsigned CALC_LAT = 6;
  localparam int unsigned R_W = GAIN_W + FIR_W + WVAL_W + 3 - FIR_FRAC - GAIN_FRAC - GUARD_BITS;
  localparam int unsigned LIM_W = CODE_W + 1;

  // The neighbor table is read one cycle ahead of the Horner value
  localparam int unsigned NBR_LEAD = 1;
  localparam int unsigned TAG_LINE = NBR_LEAD + MIX_LAT;
  localparam int unsigned AHEAD_AT = NBR_LEAD + MIX_LAT - HIST_LEAD;
  localparam int unsigned REST_LINE = HIST_LEAD;

  // A record is killed when a restart came after its frame's fan-out cycle
  localparam int unsigned KILL_BASE = HORNER_LAT + POST_LAT - 2;

  typedef struct packed {
    code_t             offset;
    logic [GAIN_W-1:0] gain;
  } scale_t;

  typedef struct packed {
    logic [STEP_W-1:0] step;
    code_t             safe;
    code_t             code_max;
    code_t             code_min;
  } limit_t;

  typedef struct packed {
    logic              valid;
    logic              live;
    logic              ramp;
    logic              cal_ok;
    logic              bank;
    logic [SLOT_W-1:0] slot;
  } tag_t;

  // ==========================================================================
  // Electrode state
  // ==========================================================================

  code_t [  N_SLOTS-1:0] last_r;
  code_t [  N_SLOTS-1:0] last_nxt;
  logic  [  N_SLOTS-1:0] settled_r;
  logic  [  N_SLOTS-1:0] settled_nxt;
  logic  [  N_SLOTS-1:0] sticky_r;
  logic  [  N_SLOTS-1:0] sticky_nxt;
  logic  [  N_SLOTS-1:0] pend_r;
  logic  [  N_SLOTS-1:0] pend_nxt;
  logic  [  N_SLOTS-1:0] pend_step_r;
  logic  [  N_SLOTS-1:0] pend_step_nxt;

  // ==========================================================================
  // Tag line
  // ==========================================================================

  // The tag comes NBR_LEAD cycles ahead of the Horner value and follows the
  // slot through the mixing, so that the reads ahead and the input stage
  // see it with the mixed value
  htag_t [ TAG_LINE-1:0] tag_line_r;
  logic  [REST_LINE-1:0] rest_line_r;
  htag_t                 tag_ahead;
  htag_t                 tag_in;
  logic                  rest_ahead;
  logic                  rest_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_line_r  <= '0;
      rest_line_r <= '0;
    end else begin
      tag_line_r  <= {tag_line_r[TAG_LINE-2:0], i_htag};
      rest_line_r <= {rest_line_r[REST_LINE-2:0], rest_ahead};
    end
  end

  assign tag_ahead = tag_line_r[AHEAD_AT-1];
  assign tag_in    = tag_line_r[TAG_LINE-1];
  assign rest_in   = rest_line_r[REST_LINE-1];

  // ==========================================================================
  // Neighbor value and resting decision
  // ==========================================================================

  logic               fill_set;
  logic               fill_clear;
  logic [ SLOT_W-1:0] fill_slot;
  logic [N_SLOTS-1:0] nbr_filled;

  bcy_post_nbr u_nbr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tag          (i_htag),
      .i_tag_ramp     (i_nbr_ramp),
      .i_tag_bank     (i_nbr_bank),
      .i_hslot        (i_hslot),
      .o_nbr          (o_nbr),
      .o_terms        (o_terms),
      .o_rest         (rest_ahead),
      .i_fill_set     (fill_set),
      .i_fill_clear   (fill_clear),
      .i_fill_slot    (fill_slot),
      .i_cal_wr_valid (i_cal_wr_valid),
      .i_cal_wr_bank  (i_cal_wr_bank),
      .i_cal_wr_slot  (i_cal_wr_slot),
      .i_cal_wr_couple(i_cal_wr_data.couple),
      .i_cal_wr_rest  (i_cal_wr_data.rest),
      .o_filled       (nbr_filled)
  );

  // ==========================================================================
  // Input and calibration read
  // ==========================================================================

  // A resting record is live with bank P, the bank of its frame
  tag_t   in_tag;
  scale_t cal_wr_scale;
  limit_t cal_wr_limit;

  tag_t   rd_tag_r;
  scale_t rd_scale;

  always_comb begin
    in_tag        = '0;
    in_tag.valid  = tag_in.valid;
    in_tag.live   = tag_in.valid && (tag_in.eval || rest_in) && !i_ramp;
    in_tag.ramp   = tag_in.valid && i_ramp;
    in_tag.cal_ok = i_cal_ok;
    in_tag.bank   = (tag_in.eval && !i_ramp) ? tag_in.bank : i_ramp_bank;
    in_tag.slot   = tag_in.slot;
  end

  always_comb begin
    cal_wr_scale.offset   = i_cal_wr_data.offset;
    cal_wr_scale.gain     = i_cal_wr_data.gain;
    cal_wr_limit.step     = i_cal_wr_data.step;
    cal_wr_limit.safe     = i_cal_wr_data.safe;
    cal_wr_limit.code_max = i_cal_wr_data.code_max;
    cal_wr_limit.code_min = i_cal_wr_data.code_min;
  end

  logic unused_cal;
  assign unused_cal = i_cal_wr_data.pad;

  // Enables are held off in reset, because the tags are not reset before the
  // first edge and a stray slot above 11 would address past the arrays
  logic scale_re;
  logic limit_re;
  logic cal_we;

  assign scale_re = i_rst_n && in_tag.live;
  assign cal_we   = i_rst_n && i_cal_wr_valid;

  bcy_ram_1r1w #(
      .WIDTH($bits(scale_t)),
      .DEPTH(POST_CAL_DEPTH)
  ) u_scale_ram (
      .i_clk  (i_clk),
      .i_we   (cal_we),
      .i_waddr(post_cal_addr(i_cal_wr_bank, i_cal_wr_slot)),
      .i_wdata(cal_wr_scale),
      .i_re   (scale_re),
      .i_raddr(post_cal_addr(in_tag.bank, in_tag.slot)),
      .o_rdata(rd_scale)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_tag_r <= '0;
    end else begin
      rd_tag_r <= in_tag;
    end
  end

  // ==========================================================================
  // History and taps, read ahead
  // ==========================================================================

  // The taps and history of a slot are read HIST_LEAD cycles before its
  // record reaches the input stage, and the history term is ready with the
  // mixed value w. The history stores w, one cycle after the input stage.
  logic signed [  FIR_SUM_W-1:0] rd_tap;
  logic signed [HIST_TERM_W-1:0] rd_term;
  logic        [    N_SLOTS-1:0] hist_filled;

  assign fill_set   = rd_tag_r.live;
  assign fill_clear = rd_tag_r.ramp;
  assign fill_slot  = rd_tag_r.slot;

  bcy_post_hist u_hist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tag         (tag_ahead),
      .i_tag_ramp    (i_htag_ramp),
      .i_tag_rest    (rest_ahead),
      .i_tag_bank    (i_htag_bank),
      .i_wr_live     (fill_set),
      .i_wr_clear    (fill_clear),
      .i_wr_slot     (fill_slot),
      .i_wr_value    (i_w),
      .i_cal_wr_valid(i_cal_wr_valid),
      .i_cal_wr_bank (i_cal_wr_bank),
      .i_cal_wr_slot (i_cal_wr_slot),
      .i_cal_wr_fir0 (i_cal_wr_data.fir0),
      .i_cal_wr_fir1 (i_cal_wr_data.fir1),
      .i_cal_wr_fir2 (i_cal_wr_data.fir2),
      .o_tap         (rd_tap),
      .o_term        (rd_term),
      .o_filled      (hist_filled)
  );

  // ==========================================================================
  // Pre-emphasis, gain, offset and rounding
  // ==========================================================================

  tag_t        [CALC_LAT-1:0] calc_tag_r;
  tag_t                       r_tag_r;
  logic signed [     R_W-1:0] r_r;

  bcy_post_calc u_calc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_live  (rd_tag_r.live),
      .i_w     (i_w),
      .i_tap   (rd_tap),
      .i_term  (rd_term),
      .i_gain  (rd_scale.gain),
      .i_offset(rd_scale.offset),
      .o_r     (r_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      calc_tag_r <= '0;
    end else begin
      calc_tag_r <= {calc_tag_r[CALC_LAT-2:0], rd_tag_r};
    end
  end

  assign r_tag_r = calc_tag_r[CALC_LAT-1];

  // ==========================================================================
  // Limits and last code
  // ==========================================================================

  code_t  last_sel;
  limit_t r_limit;
  code_t  r_last_r;

  always_comb begin
    last_sel = '0;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (calc_tag_r[CALC_LAT-2].slot == SLOT_W'(s)) begin
        last_sel = last_r[s];
      end
    end
  end

  assign limit_re = i_rst_n && (calc_tag_r[CALC_LAT-2].live || calc_tag_r[CALC_LAT-2].ramp);

  bcy_ram_1r1w #(
      .WIDTH($bits(limit_t)),
      .DEPTH(POST_CAL_DEPTH)
  ) u_limit_ram (
      .i_clk  (i_clk),
      .i_we   (cal_we),
      .i_waddr(post_cal_addr(i_cal_wr_bank, i_cal_wr_slot)),
      .i_wdata(cal_wr_limit),
      .i_re   (limit_re),
      .i_raddr(post_cal_addr(calc_tag_r[CALC_LAT-2].bank, calc_tag_r[CALC_LAT-2].slot)),
      .o_rdata(r_limit)
  );

  always_ff @(posedge i_clk) begin
    r_last_r <= last_sel;
  end

  // ==========================================================================
  // Window clamp and step bounds
  // ==========================================================================

  logic                    below_window;
  logic                    above_window;
  logic                    empty_window;
  code_t                   window_code;
  logic                    window_clamp;
  code_t                   target_code;
  logic signed [LIM_W-1:0] step_signed;

  tag_t                    win_tag_r;
  code_t                   win_target_r;
  logic                    win_window_r;
  logic signed [LIM_W-1:0] win_lo_r;
  logic signed [LIM_W-1:0] win_hi_r;
  code_t                   win_last_r;

  // min(max(r, min), max) with both compares side by side. A minimum above
  // the maximum gives the maximum, as the nested form does.
  assign below_window = r_r < R_W'(r_limit.code_min);
  assign above_window = r_r > R_W'(r_limit.code_max);
  assign empty_window = r_limit.code_min > r_limit.code_max;

  always_comb begin
    window_code  = CODE_W'(r_r);
    window_clamp = below_window || above_window;
    if (empty_window) begin
      window_code  = r_limit.code_max;
      window_clamp = r_r != R_W'(r_limit.code_max);
    end else if (below_window) begin
      window_code = r_limit.code_min;
    end else if (above_window) begin
      window_code = r_limit.code_max;
    end
  end

  // A ramp heads for the safe code, which the step clamp then limits
  assign target_code = r_tag_r.ramp ? r_limit.safe : window_code;
  assign step_signed = LIM_W'($signed({1'b0, r_limit.step}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_tag_r <= '0;
    end else begin
      win_tag_r <= r_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    win_target_r <= target_code;
    win_window_r <= window_clamp;
    win_lo_r     <= LIM_W'(r_last_r) - step_signed;
    win_hi_r     <= LIM_W'(r_last_r) + step_signed;
    win_last_r   <= r_last_r;
  end

  // ==========================================================================
  // Step clamp and code
  // ==========================================================================

  logic                below_step;
  logic                above_step;
  logic                step_clamp;
  logic                hold;
  logic                kill;
  code_t               step_code;
  code_t               code;

  pslot_t              pslot_r;
  logic                flag_clamp_r;
  logic                flag_window_r;
  logic   [SLOT_W-1:0] flag_slot_r;

  assign below_step = LIM_W'(win_target_r) < win_lo_r;
  assign above_step = LIM_W'(win_target_r) > win_hi_r;
  assign step_clamp = below_step || above_step;
  assign hold       = !win_tag_r.live && !(win_tag_r.ramp && win_tag_r.cal_ok);
  assign kill       = i_restart || (i_restart_age < AGE_W'(KILL_BASE + 32'(win_tag_r.slot)));

  always_comb begin
    step_code = win_target_r;
    if (below_step) begin
      step_code = CODE_W'(win_lo_r);
    end else if (above_step) begin
      step_code = CODE_W'(win_hi_r);
    end
    code = hold ? win_last_r : step_code;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pslot_r       <= '0;
      flag_clamp_r  <= 1'b0;
      flag_window_r <= 1'b0;
      flag_slot_r   <= '0;
    end else begin
      pslot_r.valid <= win_tag_r.valid;
      pslot_r.slot  <= win_tag_r.slot;
      pslot_r.code  <= code;
      flag_clamp_r  <= win_tag_r.live && !kill && (win_window_r || step_clamp);
      flag_window_r <= win_window_r;
      flag_slot_r   <= win_tag_r.slot;
    end
  end

  assign o_pslot = pslot_r;

  logic unused_win;
  assign unused_win = win_tag_r.bank;

  // ==========================================================================
  // State update
  // ==========================================================================

  logic [N_SLOTS-1:0] flag_onehot;
  logic [N_SLOTS-1:0] take_onehot;
  logic [N_SLOTS-1:0] out_onehot;
  logic [N_SLOTS-1:0] held;
  logic [N_SLOTS-1:0] sticky_kept;
  logic               raise;
  logic               cand_valid_r;
  logic [ SLOT_W-1:0] cand_slot_r;
  logic               cand_step_r;
  logic               cand_valid_nxt;
  logic [ SLOT_W-1:0] cand_slot_nxt;
  logic               cand_step_nxt;

  always_comb begin
    for (int s = 0; s < N_SLOTS; s++) begin
      flag_onehot[s] = flag_slot_r == SLOT_W'(s);
      take_onehot[s] = i_take && (cand_slot_r == SLOT_W'(s));
      out_onehot[s]  = i_out_hold && (i_out_slot == SLOT_W'(s));
    end
  end

  // A clear keeps the sticky bit of a fault not yet accepted by the fault
  // arbiter, so a second clamp can never merge into it. The clear counts as
  // earlier than a clamp flagged in the same cycle. pend_r is used whole
  // because a fault moving into the output register in this cycle is not
  // yet in out_onehot.
  assign held        = pend_r | out_onehot;
  assign sticky_kept = i_clamp_clear ? held : sticky_r;
  assign raise       = flag_clamp_r && !(|(sticky_kept & flag_onehot));

  always_comb begin
    last_nxt    = last_r;
    settled_nxt = settled_r;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (win_tag_r.slot == SLOT_W'(s) && win_tag_r.valid && !hold && !kill) begin
        last_nxt[s] = code;
      end
      if (i_restart) begin
        last_nxt[s] = i_applied[s];
      end

      if (win_tag_r.slot == SLOT_W'(s) && win_tag_r.ramp && !kill) begin
        settled_nxt[s] = !win_tag_r.cal_ok || !step_clamp;
      end
      if (!i_abort || i_restart) begin
        settled_nxt[s] = 1'b0;
      end
    end
  end

  always_comb begin
    sticky_nxt    = sticky_kept | (flag_clamp_r ? flag_onehot : '0);
    pend_nxt      = (pend_r & ~take_onehot) | (raise ? flag_onehot : '0);
    pend_step_nxt = pend_step_r;
    if (raise) begin
      pend_step_nxt[flag_slot_r] = !flag_window_r;
    end

    // Next fault to offer, lowest electrode first
    cand_valid_nxt = 1'b0;
    cand_slot_nxt  = '0;
    cand_step_nxt  = 1'b0;
    for (int s = N_SLOTS - 1; s >= 0; s--) begin
      if (pend_nxt[s]) begin
        cand_valid_nxt = 1'b1;
        cand_slot_nxt  = SLOT_W'(s);
        cand_step_nxt  = pend_step_nxt[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r       <= '0;
      settled_r    <= '0;
      sticky_r     <= '0;
      pend_r       <= '0;
      pend_step_r  <= '0;
      cand_valid_r <= 1'b0;
      cand_slot_r  <= '0;
      cand_step_r  <= 1'b0;
    end else begin
      last_r       <= last_nxt;
      settled_r    <= settled_nxt;
      sticky_r     <= sticky_nxt;
      pend_r       <= pend_nxt;
      pend_step_r  <= pend_step_nxt;
      cand_valid_r <= cand_valid_nxt;
      cand_slot_r  <= cand_slot_nxt;
      cand_step_r  <= cand_step_nxt;
    end
  end

  assign o_clamp      = flag_clamp_r;
  assign o_sticky     = sticky_r;
  assign o_settled    = settled_r;
  assign o_cand_valid = cand_valid_r;
  assign o_cand_slot  = cand_slot_r;
  assign o_cand_step  = cand_step_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Limits of the record at the step clamp, kept for the checks only
  limit_t win_limit_r;

  always_ff @(posedge i_clk) begin
    win_limit_r <= r_limit;
  end

  // The tag taken ahead names the Horner record that arrives NBR_LEAD
  // cycles later
  property p_htag_matches;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_hslot.valid || tag_line_r[NBR_LEAD-1].valid)
      |-> ({i_hslot.valid, i_hslot.eval, i_hslot.rest, i_hslot.bank, i_hslot.slot}
           == tag_line_r[NBR_LEAD-1]);
  endproperty
  a_htag_matches :
  assert property (p_htag_matches);

  // hl is valid exactly while the pre-emphasis history is not empty
  property p_filled_depth;
    @(posedge i_clk) disable iff (!i_rst_n) nbr_filled == hist_filled;
  endproperty
  a_filled_depth :
  assert property (p_filled_depth);

  // A resting record is owned, not evaluated and never in a ramp frame
  property p_rest_live;
    @(posedge i_clk) disable iff (!i_rst_n)
      rest_in |-> tag_in.valid && tag_in.rest && !tag_in.eval && !i_ramp && in_tag.live;
  endproperty
  a_rest_live :
  assert property (p_rest_live);

  property p_slot_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_hslot.valid |-> (i_hslot.slot < SLOT_W'(N_SLOTS));
  endproperty
  a_slot_in_range :
  assert property (p_slot_in_range);

  property p_code_in_window;
    @(posedge i_clk) disable iff (!i_rst_n)
      (win_tag_r.live && (win_limit_r.code_min <= win_limit_r.code_max)
        && (win_last_r >= win_limit_r.code_min) && (win_last_r <= win_limit_r.code_max))
      |-> ((code >= win_limit_r.code_min) && (code <= win_limit_r.code_max));
  endproperty
  a_code_in_window :
  assert property (p_code_in_window);

  logic signed [LIM_W-1:0] check_step;
  logic signed [LIM_W-1:0] check_delta;

  assign check_step  = LIM_W'($signed({1'b0, win_limit_r.step}));
  assign check_delta = LIM_W'(code) - LIM_W'(win_last_r);

  property p_code_within_step;
    @(posedge i_clk) disable iff (!i_rst_n)
      (win_tag_r.live || win_tag_r.ramp)
      |-> (check_delta <= check_step) && (-check_delta <= check_step);
  endproperty
  a_code_within_step :
  assert property (p_code_within_step);

  property p_ramp_up_to_safe;
    @(posedge i_clk) disable iff (!i_rst_n)
      (win_tag_r.ramp && win_tag_r.cal_ok && (win_last_r <= win_limit_r.safe))
      |-> ((code >= win_last_r) && (code <= win_limit_r.safe));
  endproperty
  a_ramp_up_to_safe :
  assert property (p_ramp_up_to_safe);

  property p_ramp_down_to_safe;
    @(posedge i_clk) disable iff (!i_rst_n)
      (win_tag_r.ramp && win_tag_r.cal_ok && (win_last_r >= win_limit_r.safe))
      |-> ((code <= win_last_r) && (code >= win_limit_r.safe));
  endproperty
  a_ramp_down_to_safe :
  assert property (p_ramp_down_to_safe);

  property p_take_has_candidate;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> cand_valid_r;
  endproperty
  a_take_has_candidate :
  assert property (p_take_has_candidate);

  property p_pending_sticky;
    @(posedge i_clk) disable iff (!i_rst_n) (pend_r & ~sticky_r) == '0;
  endproperty
  a_pending_sticky :
  assert property (p_pending_sticky);

  property p_out_sticky;
    @(posedge i_clk) disable iff (!i_rst_n) i_out_hold |-> sticky_r[i_out_slot];
  endproperty
  a_out_sticky :
  assert property (p_out_sticky);

  property p_raise_unmerged;
    @(posedge i_clk) disable iff (!i_rst_n) raise |-> !(|(held & flag_onehot));
  endproperty
  a_raise_unmerged :
  assert property (p_raise_unmerged);

  property p_candidate_pending;
    @(posedge i_clk) disable iff (!i_rst_n) cand_valid_r |-> pend_r[cand_slot_r];
  endproperty
  a_candidate_pending :
  assert property (p_candidate_pending);
`endif

endmodule
