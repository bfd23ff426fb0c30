// ============================================================================
// bcy_readout_props.sv : single counting of detector edges
// ============================================================================

module bcy_readout_props
  import bcy_pkg::*;
#(
    parameter  int unsigned DELAY_W    = GATE_DELAY_W,
    parameter  int unsigned LEN_W      = WIN_LEN_W,
    localparam int unsigned DELAY_MAX  = (1 << DELAY_W) - 1,
    // Interval of frame f starts at tick 16f + FIRST_TICK + g
    localparam int unsigned FIRST_TICK = STROBE_OFFSET + PH_FANOUT,
    localparam int unsigned WAIT_W     = $clog2(FIRST_TICK + DELAY_MAX + 1),
    // The unit shifts each frame's gate into its tap register at the end of
    // this phase, and reads tap (TAP_BASE + g) / 16 in an interval's last tick
    localparam int unsigned PUSH_PHASE = 6,
    localparam int unsigned TAP_BASE   = FIRST_TICK + FRAME_CYCLES - 2 - PUSH_PHASE,
    localparam int unsigned N_TAPS     = (TAP_BASE + DELAY_MAX) / FRAME_CYCLES + 1,
    localparam int unsigned TAP_W      = $clog2(N_TAPS)
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input frame_time_t                            i_time,
    input logic                                   i_edge,
    input zone_cfg_t                              i_zone,
    input logic                                   i_cmd_valid,
    input win_cmd_t                               i_cmd,
    input logic                                   i_abort,
    // Context events of the channel
    input logic                                   i_acc_ctx,
    input logic                                   i_open_valid,
    input logic                                   i_open_ctx,
    input logic        [        1:0]              i_post_free,
    input logic                                   i_decided,
    input logic                                   i_push,
    input logic                                   i_gate,
    // Counts and closing intervals
    input logic        [        1:0][COUNT_W-1:0] i_count,
    input logic        [        1:0][COUNT_W-1:0] i_count_next,
    input logic        [        1:0]              i_closing,
    input logic        [        1:0]              i_closed_open,
    input logic                                   i_count_hit,
    // Unit state named by the helper invariants
    input logic        [        1:0][        1:0] i_state,
    input logic                                   i_old,
    input logic        [        1:0][  LEN_W-1:0] i_length,
    input logic        [        1:0][  LEN_W-1:0] i_ints_left,
    input logic        [        1:0][  LEN_W-1:0] i_frames_left,
    input logic        [        1:0][ WAIT_W-1:0] i_lead,
    input logic        [        1:0][PHASE_W-1:0] i_slot,
    input logic        [        1:0][  TAP_W-1:0] i_tap,
    input logic        [        1:0][PHASE_W-1:0] i_tap_rem,
    input logic        [ N_TAPS-1:0]              i_gates,
    input logic        [        1:0]              i_aborted,
    input logic        [PHASE_W-1:0]              i_shadow,
    input logic        [        1:0]              i_blind,
    // Closed intervals in the LLR pipeline: valid, context, last and open
    // flags of the capture, the waiting capture, and stages 1 and 2
    input logic        [        3:0]              i_pipe_valid,
    input logic        [        3:0]              i_pipe_ctx,
    input logic        [        3:0]              i_pipe_last,
    input logic        [        3:0]              i_pipe_open,
    // LLR written by a closed interval
    input logic        [        1:0]              i_llr_update
);

  localparam int unsigned N_CTX = 2;

  // Gates of frames whose intervals have not closed: the frame of the
  // open, and those pushed while its interval is still to come
  localparam int unsigned GATE_DEPTH = (FIRST_TICK + FRAME_CYCLES + DELAY_MAX) / FRAME_CYCLES + 1;
  localparam int unsigned GATE_CNT_W = $clog2(GATE_DEPTH + 1);

  // ==========================================================================
  // Interval schedule of each window
  // ==========================================================================

  logic [  N_CTX-1:0]                 busy_r;
  logic [  N_CTX-1:0]                 run_r;
  logic [  N_CTX-1:0]                 aborted_r;
  logic [  N_CTX-1:0][     LEN_W-1:0] length_r;
  logic [  N_CTX-1:0][     LEN_W-1:0] done_r;
  logic [  N_CTX-1:0][     LEN_W-1:0] pushed_r;
  logic [  N_CTX-1:0][    WAIT_W-1:0] wait_r;
  logic [  N_CTX-1:0][   PHASE_W-1:0] slot_r;
  logic [  N_CTX-1:0]                 older_r;
  logic [  N_CTX-1:0][GATE_DEPTH-1:0] gates_r;
  logic [  N_CTX-1:0][GATE_CNT_W-1:0] gate_count_r;
  logic [  N_CTX-1:0][GATE_CNT_W-1:0] since_r;
  logic [  N_CTX-1:0][   DELAY_W-1:0] delay_r;
  logic [PHASE_W-1:0]                 block_r;
  logic [  N_CTX-1:0]                 blind_r;
  logic [  N_CTX-1:0]                 closed_blind_r;

  logic [  N_CTX-1:0]                 scheduled;
  logic [  N_CTX-1:0]                 in_interval;
  logic [  N_CTX-1:0]                 pending;
  logic [  N_CTX-1:0]                 last_tick;
  logic [  N_CTX-1:0]                 counted;
  logic [  N_CTX-1:0]                 gate_push;
  logic [  N_CTX-1:0]                 gate_pop;
  logic [  N_CTX-1:0]                 blind;
  logic [DELAY_W-1:0]                 delay;

  assign delay = DELAY_W'(i_zone.gate_delay);

  // Older window deciding inside an interval
  logic block_load;
  logic block_ctx;

  always_comb begin
    block_load = 1'b0;
    block_ctx  = 1'b0;
    for (int c = 0; c < N_CTX; c++) begin
      if (i_decided && i_post_free[c] && pending[c] && (older_r[c] || !run_r[!c])) begin
        block_load = 1'b1;
        block_ctx  = 1'(c);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      scheduled[c]   = run_r[c] && (done_r[c] < length_r[c]) && !aborted_r[c];
      in_interval[c] = run_r[c] && (wait_r[c] == '0) && (done_r[c] < length_r[c]);
      pending[c]     = in_interval[c] && !aborted_r[c];
      last_tick[c]   = pending[c] && (slot_r[c] == '1);
      counted[c]     = i_count_next[c] !== i_count[c];
      gate_push[c]   = run_r[c] && i_push && (pushed_r[c] < length_r[c]);
      gate_pop[c]    = i_closing[c];
    end
  end

  // An interval is blind when it starts before the last interval of an
  // earlier window has ended, the rest of a decided window's interval
  // included
  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      if (slot_r[c] == '0) begin
        blind[c] = (older_r[!c] && scheduled[!c]) || (block_r != '0);
      end else begin
        blind[c] = blind_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      run_r        <= '0;
      aborted_r    <= '0;
      older_r      <= '0;
      gate_count_r <= '0;
      block_r      <= '0;
    end else begin
      for (int c = 0; c < N_CTX; c++) begin
        if (i_post_free[c]) begin
          busy_r[c]    <= 1'b0;
          run_r[c]     <= 1'b0;
          aborted_r[c] <= 1'b0;
          older_r[c]   <= 1'b0;
        end else begin
          if (i_cmd_valid && (i_acc_ctx == 1'(c))) begin
            busy_r[c] <= 1'b1;
          end
          if (i_abort && busy_r[c]) begin
            aborted_r[c] <= 1'b1;
          end
          if (i_open_valid && (i_open_ctx == 1'(c))) begin
            run_r[c]   <= 1'b1;
            older_r[c] <= !run_r[!c] || i_post_free[!c];
          end else if (i_post_free[!c]) begin
            older_r[c] <= run_r[c];
          end
        end

        if (i_open_valid && (i_open_ctx == 1'(c))) begin
          gate_count_r[c] <= '0;
        end else begin
          gate_count_r[c] <= gate_count_r[c] + GATE_CNT_W'(gate_push[c]) - GATE_CNT_W'(gate_pop[c]);
        end
      end

      // The rest of the interval in progress when the older window decides
      // is counted by nobody
      if (block_load) begin
        block_r <= '1 - slot_r[block_ctx];
      end else if (block_r != '0) begin
        block_r <= block_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CTX; c++) begin
      if (i_cmd_valid && (i_acc_ctx == 1'(c))) begin
        length_r[c] <= (i_cmd.length == '0) ? LEN_W'(1) : LEN_W'(i_cmd.length);
      end

      if (i_open_valid && (i_open_ctx == 1'(c))) begin
        wait_r[c]   <= WAIT_W'(FIRST_TICK) + WAIT_W'(delay) - WAIT_W'(i_time.phase) - 1'b1;
        slot_r[c]   <= '0;
        done_r[c]   <= '0;
        pushed_r[c] <= '0;
        since_r[c]  <= '0;
        delay_r[c]  <= delay;
      end else begin
        // Pushes since the window's last own frame
        if (gate_push[c]) begin
          since_r[c] <= '0;
        end else if (i_push && (since_r[c] != '1)) begin
          since_r[c] <= since_r[c] + 1'b1;
        end
        if (wait_r[c] != '0) begin
          wait_r[c] <= wait_r[c] - 1'b1;
        end else if (pending[c]) begin
          slot_r[c] <= slot_r[c] + 1'b1;
          if (slot_r[c] == '1) begin
            done_r[c] <= done_r[c] + 1'b1;
          end
        end
        if (gate_push[c]) begin
          pushed_r[c] <= pushed_r[c] + 1'b1;
        end
      end

      if (pending[c]) begin
        blind_r[c] <= blind[c];
      end
      if (i_closing[c]) begin
        closed_blind_r[c] <= blind[c];
      end

      if (gate_pop[c]) begin
        gates_r[c] <= gates_r[c] >> 1;
      end
      if (gate_push[c]) begin
        gates_r[c][gate_count_r[c]-GATE_CNT_W'(gate_pop[c])] <= i_gate;
      end
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  // The checker's windows are the unit's contexts, its schedule is the
  // unit's lead, slot and interval count, and the gates it keeps are in the
  // unit's tap register at the place that counts pushes since each frame's
  // own push.
  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_WAIT = 2'd1;

  typedef logic [WAIT_W+1:0] offset_t;
  localparam int unsigned CTX_CHECKS = 9;

  logic [CTX_CHECKS-1:0] ctx_bad;
  logic    older_bad;
  logic    gate_bad;
  logic    shadow_bad;
  logic    blind_bad;
  offset_t offset;
  offset_t pushes;
  offset_t index;
  logic    frame_pushed;

  always_comb begin
    ctx_bad   = '0;
    older_bad = 1'b0;
    gate_bad  = 1'b0;
    for (int c = 0; c < N_CTX; c++) begin
      // Ticks from the push tick of the oldest frame not yet closed
      if (wait_r[c] != '0) begin
        offset = offset_t'(FIRST_TICK) + offset_t'(delay_r[c]) - offset_t'(wait_r[c]);
      end else begin
        offset = offset_t'(FIRST_TICK) + offset_t'(delay_r[c]) + offset_t'(slot_r[c]);
      end
      frame_pushed = offset > offset_t'(PUSH_PHASE);
      pushes = frame_pushed ? ((offset - offset_t'(PUSH_PHASE + 1)) >> PHASE_W) + 1'b1 : '0;

      if (busy_r[c] != (i_state[c] != ST_FREE)) begin
        ctx_bad[0] = 1'b1;
      end
      if (run_r[c] != ((i_state[c] != ST_FREE) && (i_state[c] != ST_WAIT))) begin
        ctx_bad[1] = 1'b1;
      end
      if ((aborted_r[c] != i_aborted[c])
          || (busy_r[c] && ((length_r[c] != i_length[c]) || (length_r[c] == '0)))) begin
        ctx_bad[2] = 1'b1;
      end
      if (run_r[c]) begin
        if ((WAIT_W'(i_lead[c]) != wait_r[c]) || (i_slot[c] != slot_r[c])
            || ((done_r[c] + i_ints_left[c]) != length_r[c])
            || (gate_count_r[c] != GATE_CNT_W'(pushed_r[c] - done_r[c]))
            || (32'(i_tap[c]) != ((TAP_BASE + 32'(delay_r[c])) >> PHASE_W))
            || (i_tap_rem[c] != PHASE_W'(TAP_BASE + 32'(delay_r[c])))
            || (32'(i_count[c]) > 32'(slot_r[c]))
            || (scheduled[c] && (i_time.phase != PHASE_W'(offset)))) begin
          ctx_bad[3] = 1'b1;
        end
        if ((i_state[c] == 2'd2) != (pushed_r[c] < length_r[c])) begin
          ctx_bad[4] = 1'b1;
        end
        if ((i_state[c] == 2'd2) && ((pushed_r[c] + i_frames_left[c]) != length_r[c])) begin
          ctx_bad[5] = 1'b1;
        end
        if (scheduled[c]
            && ((offset_t'(done_r[c]) + pushes)
                != (offset_t'(pushed_r[c]) + offset_t'(since_r[c])))) begin
          ctx_bad[6] = 1'b1;
        end
        if ((wait_r[c] != '0) && ((done_r[c] != '0) || (slot_r[c] != '0))) begin
          ctx_bad[7] = 1'b1;
        end
        if ((done_r[c] > pushed_r[c]) || (pushed_r[c] > length_r[c])
            || ((pushed_r[c] < length_r[c]) && (since_r[c] != '0))) begin
          ctx_bad[8] = 1'b1;
        end
        for (int j = 0; j < GATE_DEPTH; j++) begin
          index = offset_t'(since_r[c]) + offset_t'(gate_count_r[c]) - offset_t'(j + 1);
          if ((j < 32'(gate_count_r[c])) && (index < offset_t'(N_TAPS))
              && (gates_r[c][j] != i_gates[index])) begin
            gate_bad = 1'b1;
          end
        end
      end
      if (!run_r[c] && older_r[c]) begin
        older_bad = 1'b1;
      end
      if (run_r[c] && !run_r[!c] && !older_r[c]) begin
        older_bad = 1'b1;
      end
      if (run_r[c] && run_r[!c] && (older_r[c] != (i_old == 1'(c)))) begin
        older_bad = 1'b1;
      end
      if (busy_r[c] && !run_r[!c] && (run_r[c] || !busy_r[!c]) && (i_old != 1'(c))) begin
        older_bad = 1'b1;
      end
    end
    shadow_bad = block_r != i_shadow;
    blind_bad  = 1'b0;
    for (int c = 0; c < N_CTX; c++) begin
      if (pending[c] && (slot_r[c] != '0) && (i_blind[c] != blind_r[c])) begin
        blind_bad = 1'b1;
      end
      if (pending[c] && (slot_r[c] != '0) && !blind_r[c]
          && ((older_r[!c] && scheduled[!c]) || (block_r != '0))) begin
        blind_bad = 1'b1;
      end
    end
  end

  // Outside an abort, a closed interval in the pipeline belongs to a live
  // context whose interval count shows it, and no context has two
  logic pipe_bad;

  always_comb begin
    pipe_bad = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (i_pipe_valid[k] && !i_abort && !i_aborted[i_pipe_ctx[k]]
          && (!run_r[i_pipe_ctx[k]]
              || (i_pipe_last[k] != (i_ints_left[i_pipe_ctx[k]] == '0)))) begin
        pipe_bad = 1'b1;
      end
      if (i_pipe_valid[k] && closed_blind_r[i_pipe_ctx[k]] && i_pipe_open[k]) begin
        pipe_bad = 1'b1;
      end
      for (int m = k + 1; m < 4; m++) begin
        if (i_pipe_valid[k] && i_pipe_valid[m] && (i_pipe_ctx[k] == i_pipe_ctx[m])) begin
          pipe_bad = 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  h_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctx_bad == '0);

  h_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !older_bad);

  h_gates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !gate_bad);

  h_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !shadow_bad);

  h_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pipe_bad);

  h_blind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !blind_bad);
`endif

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic             twice;
  logic [N_CTX-1:0] outside;
  logic [N_CTX-1:0] overlap;
  logic [N_CTX-1:0] off_schedule;
  logic [N_CTX-1:0] wrong_gate;
  logic [N_CTX-1:0] gate_now;
  logic             hit_bad;
  logic [N_CTX-1:0] blind_counted;
  logic [N_CTX-1:0] missed;
  logic [N_CTX-1:0] blind_update;

  // A counted edge reaches the photon count when the gate of its own
  // interval's frame, the oldest one kept, is open
  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      gate_now[c] = (gate_count_r[c] != '0) && gates_r[c][0];
    end
    hit_bad = i_count_hit != ((counted & gate_now) != '0);
  end

  always_comb begin
    twice = (counted == '1) || ((counted != '0) && !i_edge);
    for (int c = 0; c < N_CTX; c++) begin
      outside[c] = counted[c] && !pending[c];
      overlap[c] = counted[c] && ((older_r[!c] && scheduled[!c]) || (block_r != '0));
      off_schedule[c] = i_closing[c] != last_tick[c];
      wrong_gate[c]   = i_closing[c]
                        && ((gate_count_r[c] == '0)
                            || (i_closed_open[c] != (gates_r[c][0] && !blind[c])));
      blind_counted[c] = counted[c] && blind[c];
      missed[c] = i_edge && pending[c] && !blind[c] && !counted[c];
      blind_update[c] = i_llr_update[c] && closed_blind_r[c];
    end
  end

`ifdef FORMAL
  a_edge_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !twice);

  a_count_in_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outside == '0);

  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overlap == '0);

  a_close_on_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) off_schedule == '0);

  a_close_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wrong_gate == '0);

  a_count_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hit_bad);

  a_blind_no_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blind_counted == '0);

  a_count_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) missed == '0);

  a_blind_no_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blind_update == '0);
`else
  a_edge_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      counted
  ) && ((counted == '0) || i_edge));

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx_checks
    a_count_in_interval :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) counted[c] |-> pending[c]);

    a_no_overlap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      counted[c] |-> !(older_r[!c] && scheduled[!c]) && (block_r == '0));

    a_close_on_schedule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_closing[c] == last_tick[c]);

    a_close_gate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_closing[c] |-> (gate_count_r[c] != '0) && (i_closed_open[c] == (gates_r[c][0] && !blind[c])));

    a_blind_no_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) blind[c] |-> !counted[c]);

    a_count_all :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_edge && pending[c] && !blind[c] |-> counted[c]);

    a_blind_no_update :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_update[c] |-> !closed_blind_r[c]);
  end

  a_count_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hit_bad);
`endif

endmodule

bind bcy_readout_chan bcy_readout_props #(
    .DELAY_W(DELAY_W),
    .LEN_W  (LEN_W)
) u_readout_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_time(i_time),
    .i_edge(i_edge),
    .i_zone(i_zone),
    .i_cmd_valid(i_cmd_valid),
    .i_cmd(i_cmd),
    .i_abort(i_abort),
    .i_acc_ctx(acc_ctx),
    .i_open_valid(open_valid),
    .i_open_ctx(open_ctx),
    .i_post_free(post_free),
    .i_decided(sprt_result != RES_NONE),
    .i_push(push),
    .i_gate(gate_r),
    .i_count(count_r),
    .i_count_next(count_now),
    .i_closing(closing),
    .i_closed_open(interval_open),
    .i_count_hit(count_hit),
    .i_state(state_r),
    .i_old(old_r),
    .i_length(length_r),
    .i_ints_left(ints_left_r),
    .i_frames_left(frames_left_r),
    .i_lead(lead_r),
    .i_slot(slot_r),
    .i_tap(tap_r),
    .i_tap_rem(tap_rem_r),
    .i_gates(gates_r),
    .i_aborted(abort_r),
    .i_shadow(shadow_r),
    .i_blind(blind_r),
    .i_pipe_valid({u_sprt.s2_valid_r, u_sprt.s1_valid_r, u_sprt.cap2_valid_r, u_sprt.cap_valid_r}),
    .i_pipe_ctx({u_sprt.s2_ctx_r, u_sprt.s1_ctx_r, 1'b1, u_sprt.cap_r.ctx}),
    .i_pipe_last({u_sprt.s2_last_r, u_sprt.s1_last_r, u_sprt.cap2_r.last, u_sprt.cap_r.last}),
    .i_pipe_open({u_sprt.s2_open_r, u_sprt.s1_open_r, u_sprt.cap2_r.open, u_sprt.cap_r.open}),
    .i_llr_update({
      u_sprt.s1_valid_r && u_sprt.s1_ctx_r && u_sprt.s1_open_r,
      u_sprt.s1_valid_r && !u_sprt.s1_ctx_r && u_sprt.s1_open_r
    })
);
