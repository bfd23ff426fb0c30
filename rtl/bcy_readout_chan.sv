// ============================================================================
// bcy_readout_chan.sv : one detector channel, gate, windows and counts
// ============================================================================

module bcy_readout_chan
  import bcy_pkg::*;
#(
    parameter  int unsigned LANES   = N_LANES,
    parameter  int unsigned DELAY_W = GATE_DELAY_W,
    parameter  int unsigned LEN_W   = WIN_LEN_W,
    localparam int unsigned FRAME_W = $bits(tick_t) - PHASE_W
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  frame_time_t               i_time,
    input  logic        [FRAME_W-1:0] i_frame,
    input  logic                      i_edge,
    input  zone_cfg_t                 i_zone,
    input  pos_t        [  LANES-1:0] i_pos,
    input  pos_t        [  LANES-1:0] i_vel,
    input  logic                      i_cmd_valid,
    input  win_cmd_t                  i_cmd,
    output logic                      o_free,
    output logic                      o_idle,
    input  logic                      i_abort,
    output logic                      o_dec_valid,
    output result_t                   o_dec,
    output logic                      o_timeout,
    output logic                      o_count_inc
);

  localparam int unsigned N_CTX = 2;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned FHALF_W = FRAME_W / 2;
  localparam int unsigned LANE_SEL_W = $clog2(LANES);
  localparam int unsigned DELAY_MAX = (1 << DELAY_W) - 1;

  // Windows open in this phase, and each frame's gate is shifted in at the
  // end of PH_PUSH, once the gate pipeline has seen the positions of the
  // fan-out cycle and the registered zone copy.
  localparam logic [PHASE_W-1:0] PH_OPEN = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] PH_PUSH = PHASE_W'(6);

  // Ticks from the cycle after the open to the first interval start, less g
  localparam int unsigned LEAD_BASE = STROBE_OFFSET - 32'(PH_OPEN);
  localparam int unsigned LEAD_W = $clog2(LEAD_BASE + DELAY_MAX + 1);

  // The gate of an interval's frame sits at tap (TAP_BASE + g) / 16 of the
  // shift register in the interval's last tick.
  localparam int unsigned TAP_BASE = STROBE_OFFSET + FRAME_CYCLES - 1 - 32'(PH_PUSH);
  localparam int unsigned N_TAPS = (TAP_BASE + DELAY_MAX) / FRAME_CYCLES + 1;
  localparam int unsigned TAP_W = $clog2(N_TAPS);
  localparam int unsigned TAP_SPAN = 1 << TAP_W;
  localparam int unsigned TAP_SUM_W = $clog2(TAP_BASE + DELAY_MAX + 1);

  typedef enum logic [1:0] {
    CTX_FREE,
    CTX_WAIT,
    CTX_RUN,
    CTX_DRAIN
  } ctx_state_e;

  // ==========================================================================
  // Gate
  // ==========================================================================

  // Five stages from the fan-out cycle. The 64-bit compares are split into
  // 32-bit halves, and -v_max is formed over two cycles from a copy of v_max
  // that starts those paths at a flop.
  pos_t              pos_a_r;
  pos_t              vel_a_r;
  logic [HALF_W-1:0] nvmax_lo_r;
  logic              nvmax_carry_r;
  logic              xlo_hi_gt_r;
  logic              xlo_hi_eq_r;
  logic              xlo_lo_ge_r;
  logic              xhi_hi_lt_r;
  logic              xhi_hi_eq_r;
  logic              xhi_lo_le_r;
  logic              vmax_hi_lt_r;
  logic              vmax_hi_eq_r;
  logic              vmax_lo_lt_r;
  logic              vmax_pos_r;
  pos_t              vel_b_r;
  pos_t              nvmax_b_r;
  logic              in_zone_r;
  logic              below_r;
  logic              vmax_pos_c_r;
  logic              nv_hi_gt_r;
  logic              nv_hi_eq_r;
  logic              nv_lo_gt_r;
  logic              gate_r;
  pos_t              vmax_r;
  pos_t              vmax;

  assign vmax = vmax_r;

  always_ff @(posedge i_clk) begin
    // Zone copy and selected lane
    vmax_r <= i_zone.v_max;
    pos_a_r <= i_pos[LANE_SEL_W'(i_zone.lane)];
    vel_a_r <= i_vel[LANE_SEL_W'(i_zone.lane)];
    {nvmax_carry_r, nvmax_lo_r} <= {1'b0, ~vmax[HALF_W-1:0]} + (HALF_W + 1)'(1);

    // Position against the zone
    xlo_hi_gt_r <= $signed(pos_a_r[63:HALF_W]) > $signed(i_zone.x_lo[63:HALF_W]);
    xlo_hi_eq_r <= pos_a_r[63:HALF_W] == i_zone.x_lo[63:HALF_W];
    xlo_lo_ge_r <= pos_a_r[HALF_W-1:0] >= i_zone.x_lo[HALF_W-1:0];
    xhi_hi_lt_r <= $signed(pos_a_r[63:HALF_W]) < $signed(i_zone.x_hi[63:HALF_W]);
    xhi_hi_eq_r <= pos_a_r[63:HALF_W] == i_zone.x_hi[63:HALF_W];
    xhi_lo_le_r <= pos_a_r[HALF_W-1:0] <= i_zone.x_hi[HALF_W-1:0];

    // Velocity against v_max
    vmax_hi_lt_r <= $signed(vel_a_r[63:HALF_W]) < $signed(vmax[63:HALF_W]);
    vmax_hi_eq_r <= vel_a_r[63:HALF_W] == vmax[63:HALF_W];
    vmax_lo_lt_r <= vel_a_r[HALF_W-1:0] < vmax[HALF_W-1:0];
    vmax_pos_r <= !vmax[63] && (vmax != '0);
    vel_b_r <= vel_a_r;
    nvmax_b_r <= {~vmax[63:HALF_W] + HALF_W'(nvmax_carry_r), nvmax_lo_r};

    // Zone result and velocity against -v_max
    in_zone_r    <= (xlo_hi_gt_r || (xlo_hi_eq_r && xlo_lo_ge_r)) &&
                    (xhi_hi_lt_r || (xhi_hi_eq_r && xhi_lo_le_r));
    below_r <= vmax_hi_lt_r || (vmax_hi_eq_r && vmax_lo_lt_r);
    vmax_pos_c_r <= vmax_pos_r;
    nv_hi_gt_r <= $signed(vel_b_r[63:HALF_W]) > $signed(nvmax_b_r[63:HALF_W]);
    nv_hi_eq_r <= vel_b_r[63:HALF_W] == nvmax_b_r[63:HALF_W];
    nv_lo_gt_r <= vel_b_r[HALF_W-1:0] > nvmax_b_r[HALF_W-1:0];

    // |v| < v_max as -v_max < v < v_max, never open for v_max <= 0
    gate_r <= in_zone_r && below_r && vmax_pos_c_r && (nv_hi_gt_r || (nv_hi_eq_r && nv_lo_gt_r));
  end

  // ==========================================================================
  // Window contexts
  // ==========================================================================

  ctx_state_e [   N_CTX-1:0]              state_r;
  ctx_state_e [   N_CTX-1:0]              state_nxt;
  logic                                   old_r;
  win_num_t   [   N_CTX-1:0]              window_r;
  logic       [   N_CTX-1:0][  LEN_W-1:0] length_r;
  tick_t      [   N_CTX-1:0]              stamp_r;
  logic       [   N_CTX-1:0][  LEN_W-1:0] frames_left_r;
  logic       [   N_CTX-1:0][  LEN_W-1:0] ints_left_r;
  logic       [   N_CTX-1:0][ LEAD_W-1:0] lead_r;
  logic       [   N_CTX-1:0][  TAP_W-1:0] tap_r;
  logic       [   N_CTX-1:0][PHASE_W-1:0] tap_rem_r;
  logic       [   N_CTX-1:0][PHASE_W-1:0] slot_r;
  logic       [   N_CTX-1:0][COUNT_W-1:0] count_r;
  logic       [   N_CTX-1:0]              blind_r;
  logic       [   N_CTX-1:0]              abort_r;
  logic       [  N_TAPS-1:0]              gates_r;
  logic       [TAP_SPAN-1:0]              gates_all;
  logic       [ PHASE_W-1:0]              shadow_r;

  logic                                   acc_ctx;
  logic                                   open_valid;
  logic                                   open_ctx;
  logic                                   push;
  logic       [   N_CTX-1:0]              running;
  logic                                   run_any;
  logic       [   N_CTX-1:0]              span;
  logic       [   N_CTX-1:0]              blind;
  logic       [   N_CTX-1:0]              count_en;
  logic       [   N_CTX-1:0]              closing;
  logic       [   N_CTX-1:0][COUNT_W-1:0] count_now;
  logic       [   N_CTX-1:0]              post_free;
  logic       [   N_CTX-1:0]              opening;
  logic       [   N_CTX-1:0]              live;
  logic       [   N_CTX-1:0]              interval_open;
  logic       [   N_CTX-1:0]              interval_last;

  assign acc_ctx = live[0];
  assign o_free  = !live[0] || !live[1];
  assign o_idle  = !live[0] && !live[1];
  assign push    = (i_time.phase == PH_PUSH);
  assign run_any = (state_r[0] == CTX_RUN) || (state_r[1] == CTX_RUN);

  // The channel field routed the command here, and frames are counted from
  // the tick and phase alone
  logic unused_inputs;
  assign unused_inputs = ^{i_cmd.channel, i_time.tick, i_time.sample, i_time.fanout};

  logic [DELAY_W-1:0] gate_delay;
  assign gate_delay = DELAY_W'(i_zone.gate_delay);

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      live[c]    = state_r[c] != CTX_FREE;
      running[c] = (state_r[c] == CTX_RUN) || (state_r[c] == CTX_DRAIN);
      opening[c] = open_valid && (open_ctx == 1'(c));
      span[c]    = running[c] && (lead_r[c] == '0) && (ints_left_r[c] != '0) && !abort_r[c];
      closing[c] = span[c] && (slot_r[c] == '1);
    end
  end

  // ==========================================================================
  // Blind intervals
  // ==========================================================================

  // An interval that starts while an earlier window still has an interval to
  // come, or inside the rest of the interval that an early decision cut short
  // (shadow), is blind for its whole length. It counts nothing and closes with
  // its gate forced shut, so the SPRT skips it.
  logic older_pending;
  logic earlier_busy;

  assign older_pending = running[old_r] && (ints_left_r[old_r] != '0) && !abort_r[old_r];
  assign earlier_busy  = older_pending || (shadow_r != '0);

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      if (slot_r[c] == '0) begin
        blind[c] = (1'(c) != old_r) ? earlier_busy : (shadow_r != '0);
      end else begin
        blind[c] = blind_r[c];
      end
      count_en[c] = i_edge && span[c] && !blind[c];
      if (count_en[c] && (count_r[c] != '1)) begin
        count_now[c] = count_r[c] + COUNT_W'(1);
      end else begin
        count_now[c] = count_r[c];
      end
    end
  end

  // ==========================================================================
  // Window open
  // ==========================================================================

  // The oldest waiting window is picked in phase 0, compared with the frame
  // number in phase 1 and 2, and opens at PH_OPEN if nothing else is
  // running. Picking it a cycle ahead keeps the stamp select off the compare.
  //
  // A pick whose context is freed on the way is dropped, so a window that
  // fills the context again never opens on the old window's stamp. Only an
  // abort frees a waiting context.
  logic               cand;
  logic               cand_valid;
  logic               cand_r0;
  logic               cand_valid_r0;
  logic               cand_r1;
  logic               cand_valid_r1;
  logic               due_hi_gt_r1;
  logic               due_hi_eq_r1;
  logic               due_lo_gt_r1;
  logic               due_lo_eq_r1;
  logic               due_sub_zero_r1;
  logic               cand_r2;
  logic               cand_valid_r2;
  logic               due_r2;
  logic [FRAME_W-1:0] frame_now;
  logic [FRAME_W-1:0] frame_stamp;

  assign cand        = (state_r[old_r] == CTX_WAIT) ? old_r : !old_r;
  assign cand_valid  = (state_r[cand] == CTX_WAIT) && !abort_r[cand];
  assign frame_now   = i_frame;
  assign frame_stamp = stamp_r[cand_r0][63:PHASE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r0 <= 1'b0;
      cand_valid_r1 <= 1'b0;
      cand_valid_r2 <= 1'b0;
    end else begin
      cand_valid_r0 <= cand_valid;
      cand_valid_r1 <= cand_valid_r0 && !post_free[cand_r0];
      cand_valid_r2 <= cand_valid_r1 && !post_free[cand_r1];
    end
  end

  // Due when 16F >= stamp, that is when the frame exceeds the stamp's frame
  // or equals it with no ticks left over
  always_ff @(posedge i_clk) begin
    cand_r0 <= cand;
    cand_r1 <= cand_r0;
    due_hi_gt_r1 <= frame_now[FRAME_W-1:FHALF_W] > frame_stamp[FRAME_W-1:FHALF_W];
    due_hi_eq_r1 <= frame_now[FRAME_W-1:FHALF_W] == frame_stamp[FRAME_W-1:FHALF_W];
    due_lo_gt_r1 <= frame_now[FHALF_W-1:0] > frame_stamp[FHALF_W-1:0];
    due_lo_eq_r1 <= frame_now[FHALF_W-1:0] == frame_stamp[FHALF_W-1:0];
    due_sub_zero_r1 <= stamp_r[cand_r0][PHASE_W-1:0] == '0;
    cand_r2 <= cand_r1;
    due_r2 <= due_hi_gt_r1 || (due_hi_eq_r1 && (due_lo_gt_r1 || (due_lo_eq_r1 && due_sub_zero_r1)));
  end

  assign open_valid = (i_time.phase == PH_OPEN) && cand_valid_r2 && due_r2 &&
                      (state_r[cand_r2] == CTX_WAIT) && (state_r[!cand_r2] != CTX_RUN) &&
                      !abort_r[cand_r2] && !i_abort;
  assign open_ctx = cand_r2;

  // ==========================================================================
  // SPRT
  // ==========================================================================

  // Taps past the shift register read as closed. A context that is not
  // running can hold any tap, and its read must still be defined.
  assign gates_all = TAP_SPAN'(gates_r);

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      interval_open[c] = gates_all[tap_r[c]] && !blind[c];
      interval_last[c] = ints_left_r[c] == LEN_W'(1);
    end
  end

  result_e sprt_result;
  logic    sprt_timeout;
  logic    sprt_ctx;
  logic    sprt_last;

  bcy_readout_sprt u_sprt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_w1        (i_zone.w1),
      .i_w0        (i_zone.w0),
      .i_thr_bright(i_zone.thr_bright),
      .i_thr_dark  (i_zone.thr_dark),
      .i_abort     (i_abort),
      .i_open      (opening),
      .i_live      (live),
      .i_aborted   (abort_r),
      .i_closing   (closing),
      .i_count     (count_now),
      .i_gate_open (interval_open),
      .i_last      (interval_last),
      .o_result    (sprt_result),
      .o_timeout   (sprt_timeout),
      .o_ctx       (sprt_ctx),
      .o_last      (sprt_last)
  );

  // ==========================================================================
  // Decisions
  // ==========================================================================

  // An SPRT result posts at once. Aborted windows follow, one a cycle, older
  // first.
  logic    dec_valid_r;
  result_t dec_r;
  logic    abort_sel;
  logic    abort_post;
  logic    dec_valid_nxt;
  result_t dec_nxt;
  logic    shadow_load;

  assign abort_sel  = (abort_r[old_r] && live[old_r]) ? old_r : !old_r;
  assign abort_post = abort_r[abort_sel] && live[abort_sel];

  always_comb begin
    dec_valid_nxt = 1'b0;
    dec_nxt       = dec_r;
    post_free     = '0;
    shadow_load   = 1'b0;
    if (sprt_result != RES_NONE) begin
      dec_valid_nxt       = 1'b1;
      dec_nxt             = '{window: window_r[sprt_ctx], result: sprt_result};
      post_free[sprt_ctx] = 1'b1;
      shadow_load         = !sprt_last && (sprt_ctx == old_r);
    end else if (abort_post) begin
      dec_valid_nxt        = 1'b1;
      dec_nxt              = '{window: window_r[abort_sel], result: RES_ABORTED};
      post_free[abort_sel] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      dec_r       <= '{window: '0, result: RES_NONE};
    end else begin
      dec_valid_r <= dec_valid_nxt;
      dec_r       <= dec_nxt;
    end
  end

  // The timeout is raised in the cycle before its post, so the readout can
  // offer the fault in the tick of the post.
  assign o_dec_valid = dec_valid_r;
  assign o_dec       = dec_r;
  assign o_timeout   = sprt_timeout;

  // ==========================================================================
  // Counted pulses
  // ==========================================================================

  // An interval's gate reaches its closing tap at the frame push inside the
  // interval, so earlier slots read it one tap lower. The remainder of
  // TAP_BASE + g tells which slots come after that push.
  logic [TAP_SUM_W-1:0]            tap_sum;
  logic [    N_CTX-1:0][TAP_W-1:0] live_tap;
  logic [    N_CTX-1:0]            live_gate;
  logic                            count_hit;
  logic                            count_inc_r;

  assign tap_sum = TAP_SUM_W'(TAP_BASE) + TAP_SUM_W'(gate_delay);

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      if (({1'b0, tap_rem_r[c]} + {1'b0, slot_r[c]}) >= (PHASE_W + 1)'(FRAME_CYCLES - 1)) begin
        live_tap[c] = tap_r[c];
      end else begin
        live_tap[c] = tap_r[c] - TAP_W'(1);
      end
      live_gate[c] = gates_all[live_tap[c]];
    end
  end

  assign count_hit = |(count_en & live_gate);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_inc_r <= 1'b0;
    end else begin
      count_inc_r <= count_hit;
    end
  end

  assign o_count_inc = count_inc_r;

  // ==========================================================================
  // Context state
  // ==========================================================================

  // A window stops being open at the gate push of its last frame (CTX_DRAIN),
  // so the other window can open in the next frame while this one still has
  // intervals to count and a result to post.
  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      state_nxt[c] = state_r[c];
      if (post_free[c]) begin
        state_nxt[c] = CTX_FREE;
      end else if (i_cmd_valid && (acc_ctx == 1'(c))) begin
        state_nxt[c] = CTX_WAIT;
      end else if (opening[c]) begin
        state_nxt[c] = CTX_RUN;
      end else if (push && (state_r[c] == CTX_RUN) && (frames_left_r[c] == LEN_W'(1))) begin
        state_nxt[c] = CTX_DRAIN;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= {N_CTX{CTX_FREE}};
      old_r    <= 1'b0;
      abort_r  <= '0;
      shadow_r <= '0;
      gates_r  <= '0;
    end else begin
      state_r <= state_nxt;
      if ((state_nxt[old_r] == CTX_FREE) && (state_nxt[!old_r] != CTX_FREE)) begin
        old_r <= !old_r;
      end
      for (int c = 0; c < N_CTX; c++) begin
        if (post_free[c]) begin
          abort_r[c] <= 1'b0;
        end else if (i_abort && (state_r[c] != CTX_FREE)) begin
          abort_r[c] <= 1'b1;
        end
      end
      // What is left of the decided window's current interval
      if (shadow_load) begin
        shadow_r <= '1 - slot_r[sprt_ctx];
      end else if (shadow_r != '0) begin
        shadow_r <= shadow_r - PHASE_W'(1);
      end
      if (push) begin
        gates_r <= {gates_r[N_TAPS-2:0], gate_r && run_any};
      end
    end
  end

  // Per-context counters
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CTX; c++) begin
      if (i_cmd_valid && (acc_ctx == 1'(c))) begin
        window_r[c] <= i_cmd.window;
        length_r[c] <= (i_cmd.length == '0) ? LEN_W'(1) : LEN_W'(i_cmd.length);
        stamp_r[c]  <= i_cmd.time_stamp;
      end

      if (opening[c]) begin
        frames_left_r[c] <= length_r[c];
        ints_left_r[c]   <= length_r[c];
        lead_r[c]        <= LEAD_W'(LEAD_BASE) + LEAD_W'(gate_delay);
        tap_r[c]         <= TAP_W'(tap_sum >> PHASE_W);
        tap_rem_r[c]     <= tap_sum[PHASE_W-1:0];
        slot_r[c]        <= '0;
        count_r[c]       <= '0;
        blind_r[c]       <= 1'b0;
      end else begin
        if (push && (state_r[c] == CTX_RUN)) begin
          frames_left_r[c] <= frames_left_r[c] - LEN_W'(1);
        end
        if (running[c] && (lead_r[c] != '0)) begin
          lead_r[c] <= lead_r[c] - LEAD_W'(1);
        end
        if (span[c]) begin
          slot_r[c]  <= slot_r[c] + PHASE_W'(1);
          blind_r[c] <= blind[c];
        end
        if (closing[c]) begin
          ints_left_r[c] <= ints_left_r[c] - LEN_W'(1);
          count_r[c]     <= '0;
        end else begin
          count_r[c] <= count_now[c];
        end
      end
    end
  end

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

  property p_edge_once;
    @(posedge i_clk) i_rst_n |-> $onehot0(
        count_en
    );
  endproperty
  a_edge_once :
  assert property (p_edge_once);

  property p_one_running;
    @(posedge i_clk) i_rst_n |-> !((state_r[0] == CTX_RUN) && (state_r[1] == CTX_RUN));
  endproperty
  a_one_running :
  assert property (p_one_running);

  property p_accept_free;
    @(posedge i_clk) i_rst_n && i_cmd_valid |-> o_free;
  endproperty
  a_accept_free :
  assert property (p_accept_free);

  property p_post_live;
    @(posedge i_clk) i_rst_n && dec_valid_nxt |-> ($countones(
        post_free
    ) == 1) && ((post_free & live) == post_free);
  endproperty
  a_post_live :
  assert property (p_post_live);

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx_check

    property p_tap_in_range;
      @(posedge i_clk) i_rst_n && running[c] |-> (tap_r[c] < TAP_W'(N_TAPS));
    endproperty
    a_tap_in_range :
    assert property (p_tap_in_range);

    // The frame push inside an interval moves its gate by one tap
    property p_live_gate_steady;
      @(posedge i_clk) i_rst_n && !reset_began_r && span[c] && (slot_r[c] != '0) |->
        live_gate[c] == $past(
          live_gate[c]
      );
    endproperty
    a_live_gate_steady :
    assert property (p_live_gate_steady);
  end

  property p_count_inc_edge;
    @(posedge i_clk) i_rst_n && !reset_began_r && o_count_inc |-> $past(
        i_edge && (count_en != '0)
    );
  endproperty
  a_count_inc_edge :
  assert property (p_count_inc_edge);

  property p_timeout_with_dec;
    @(posedge i_clk) i_rst_n && o_timeout |=> o_dec_valid && (o_dec.result == RES_TIMEOUT);
  endproperty
  a_timeout_with_dec :
  assert property (p_timeout_with_dec);
`endif

endmodule
