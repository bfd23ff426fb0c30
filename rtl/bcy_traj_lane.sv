// ============================================================================
// bcy_traj_lane.sv : trajectory stepping and segment prefetch of one lane
// ============================================================================

module bcy_traj_lane
  import bcy_pkg::*;
#(
    localparam int unsigned N_CANDS = 2,
    localparam int unsigned N_BANKS = 2
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Only the phase and the sample flag of the frame time are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_time_t                          i_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 i_stage_valid,
    input  logic                                 i_stage_cand,
    input  traj_start_t                          i_stage,
    output logic                                 o_stage_done,
    input  logic                                 i_go,
    input  logic                                 i_go_cand,
    input  logic                                 i_set_valid,
    input  pos_t                                 i_set_pos,
    input  logic                                 i_abort,
    output logic                                 o_fetch_req,
    output logic                                 o_fetch_bank,
    output logic        [  SEG_W-1:0]            o_fetch_addr,
    input  logic                                 i_fetch_grant,
    input  logic                                 i_fetch_load,
    output logic        [N_CANDS-1:0]            o_cand_req,
    output logic        [N_CANDS-1:0]            o_cand_late,
    output logic        [N_CANDS-1:0]            o_cand_bank,
    output logic        [N_CANDS-1:0][SEG_W-1:0] o_cand_addr,
    input  logic        [N_CANDS-1:0]            i_cand_grant,
    input  logic        [N_CANDS-1:0]            i_cand_load,
    input  seg_row_t    [N_BANKS-1:0]            i_rdata,
    output logic                                 o_pos_next_valid,
    output pos_t                                 o_pos_next,
    output pos_t                                 o_pos,
    output pos_t                                 o_vel,
    output logic                                 o_done,
    output logic                                 o_miss,
    output logic                                 o_short
);

  localparam int unsigned HALF_W = 32;
  localparam int unsigned QUARTER_W = 16;
  localparam int unsigned FRAMES_W = 32;
  localparam int unsigned STEPS_W = 32;
  localparam int unsigned N_BUF = 2;
  localparam int unsigned N_JOBS = 2;
  localparam int unsigned JOB_PLAY = 0;
  localparam int unsigned JOB_STAGE = 1;
  localparam int unsigned PH_NEXT_LOAD = 2;

  typedef struct packed {
    logic [FRAMES_W-1:0] frames;
    pos_t                d3;
    pos_t                d2;
    pos_t                d1;
  } seg_t;

  typedef enum logic [1:0] {
    BUF_EMPTY = 2'd0,
    BUF_REQ   = 2'd1,
    BUF_READ  = 2'd2,
    BUF_FULL  = 2'd3
  } buf_state_e;

  // Half of a step add, the upper quarter chosen by the lower carry.
  // Synthesis builds a whole 32-bit add as one ripple chain when it sees
  // time to spare, and then misses the clock, so the select keeps that
  // chain to 16 bits.
  function automatic logic [HALF_W:0] add_half(input logic [HALF_W-1:0] a,
                                               input logic [HALF_W-1:0] b, input logic carry);
    logic [QUARTER_W:0] lower;
    logic [QUARTER_W:0] upper;
    logic [QUARTER_W:0] upper_carry;
    lower = {1'b0, a[QUARTER_W-1:0]} + {1'b0, b[QUARTER_W-1:0]} + (QUARTER_W + 1)'(carry);
    upper = {1'b0, a[HALF_W-1:QUARTER_W]} + {1'b0, b[HALF_W-1:QUARTER_W]};
    upper_carry = {1'b0, a[HALF_W-1:QUARTER_W]} + {1'b0, b[HALF_W-1:QUARTER_W]}
                + (QUARTER_W + 1)'(1);
    return {lower[QUARTER_W] ? upper_carry : upper, lower[QUARTER_W-1:0]};
  endfunction

  // The reserved bits of a segment word are not kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seg_t seg_of(input seg_row_t row);
    seg_t seg;
    seg.frames = row.steps;
    seg.d3     = row.d3;
    seg.d2     = row.d2;
    seg.d1     = row.d1;
    return seg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Candidates, staging and the jump engine
  // ==========================================================================

  logic                                  go_now;
  traj_start_t                           go_start;
  seg_row_t                              go_row;
  pos_t                                  go_x;
  pos_t                                  go_dx;
  pos_t                                  go_d1;
  pos_t                                  go_d2;
  pos_t                                  go_d3;
  logic        [STEPS_W-1:0]             go_left;
  logic        [  SEG_W-1:0]             go_segs;
  logic        [  SEG_W-1:0]             go_addr;
  logic        [  SEG_W-1:0]             go_unread;
  logic        [        1:0]             go_buf_count;
  seg_row_t    [  N_BUF-1:0]             go_buf;
  logic                                  go_last;
  logic                                  go_short;

  logic        [ N_JOBS-1:0]             job_start;
  jump_job_t   [ N_JOBS-1:0]             job;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ N_JOBS-1:0]             job_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ N_JOBS-1:0]             job_done;
  jump_result_t                          job_result;

  pos_t        [ N_JOBS-1:0]             job_x;
  pos_t        [ N_JOBS-1:0]             job_d1_old;
  pos_t        [ N_JOBS-1:0]             job_d2_old;
  pos_t        [ N_JOBS-1:0]             job_d3_old;
  logic        [ N_JOBS-1:0][JUMP_W-1:0] job_steps_old;
  pos_t        [ N_JOBS-1:0]             job_d1;
  pos_t        [ N_JOBS-1:0]             job_d2;
  pos_t        [ N_JOBS-1:0]             job_d3;
  logic        [ N_JOBS-1:0][JUMP_W-1:0] job_steps;

  bcy_traj_stage u_stage (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_stage_valid  (i_stage_valid),
      .i_stage_cand   (i_stage_cand),
      .i_stage        (i_stage),
      .o_stage_done   (o_stage_done),
      .o_cand_req     (o_cand_req),
      .o_cand_late    (o_cand_late),
      .o_cand_bank    (o_cand_bank),
      .o_cand_addr    (o_cand_addr),
      .i_cand_grant   (i_cand_grant),
      .i_cand_load    (i_cand_load),
      .i_rdata        (i_rdata),
      .o_job_start    (job_start[JOB_STAGE]),
      .o_job          (job[JOB_STAGE]),
      .i_job_done     (job_done[JOB_STAGE]),
      .i_job_result   (job_result),
      .i_go           (go_now),
      .i_go_cand      (i_go_cand),
      .o_go_start     (go_start),
      .o_go_seg       (go_row),
      .o_go_x         (go_x),
      .o_go_dx        (go_dx),
      .o_go_d1        (go_d1),
      .o_go_d2        (go_d2),
      .o_go_d3        (go_d3),
      .o_go_left      (go_left),
      .o_go_segs      (go_segs),
      .o_go_addr      (go_addr),
      .o_go_unread    (go_unread),
      .o_go_buf_count (go_buf_count),
      .o_go_buf       (go_buf),
      .o_go_last      (go_last),
      .o_go_short     (go_short)
  );

  // Jobs by field for the engine
  always_comb begin
    for (int j = 0; j < N_JOBS; j++) begin
      job_x[j]         = job[j].x;
      job_d1_old[j]    = job[j].d1_old;
      job_d2_old[j]    = job[j].d2_old;
      job_d3_old[j]    = job[j].d3_old;
      job_steps_old[j] = job[j].steps_old;
      job_d1[j]        = job[j].d1;
      job_d2[j]        = job[j].d2;
      job_d3[j]        = job[j].d3;
      job_steps[j]     = job[j].steps;
    end
  end

  bcy_traj_jump #(
      .WIDTH  ($bits(pos_t)),
      .COUNT_W(JUMP_W)
  ) u_jump (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (job_start),
      .i_x        (job_x),
      .i_d1_old   (job_d1_old),
      .i_d2_old   (job_d2_old),
      .i_d3_old   (job_d3_old),
      .i_steps_old(job_steps_old),
      .i_d1       (job_d1),
      .i_d2       (job_d2),
      .i_d3       (job_d3),
      .i_steps    (job_steps),
      .o_busy     (job_busy),
      .o_done     (job_done),
      .o_x        (job_result.x),
      .o_dx       (job_result.dx),
      .o_d1       (job_result.d1),
      .o_d2       (job_result.d2),
      .o_d3       (job_result.d3)
  );

  // ==========================================================================
  // Active trajectory
  // ==========================================================================

  pos_t                      x_r;
  pos_t                      d1_r;
  pos_t                      d2_r;
  pos_t                      d3_r;
  logic       [FRAMES_W-1:0] steps_r;
  logic       [   SEG_W-1:0] segs_left_r;
  logic       [   SEG_W-1:0] fetch_left_r;
  logic       [   SEG_W-1:0] fetch_addr_r;
  logic                      bank_r;
  pos_t                      endpoint_r;
  logic                      moving_r;
  buf_state_e                buf_r;
  seg_t                      buf_seg_r;
  logic                      switch_r;
  logic                      done_pend_r;

  seg_t                      go_seg;
  logic                      go_moves;
  logic                      go_fast;
  logic                      fast_moving;
  logic                      set_now;
  logic                      switch_now;

  logic                      fast_r;
  logic                      frame_steps_r;
  logic                      frame_last_r;
  logic                      job_run_r;
  pos_t                      next_x_r;
  logic                      short_post;
  logic                      ahead_fetch_req;
  logic                      ahead_fetch_busy;
  logic                      ahead_fetch_reading;
  logic       [   SEG_W-1:0] ahead_fetch_addr;

  assign go_now     = i_time.sample && i_go;
  assign go_seg     = seg_of(go_row);
  assign go_moves   = go_start.seg_count != '0;
  assign go_fast    = go_moves && go_start.rate != '0;
  assign set_now    = i_set_valid && !moving_r && !fast_moving && !go_now;
  assign switch_now = switch_r && buf_r == BUF_FULL;

  // ==========================================================================
  // Step: x += d1, d1 += d2, d2 += d3, low halves then high halves
  // ==========================================================================

  logic              step_go;
  logic              step_a_r;
  logic [HALF_W-1:0] x_lo_r;
  logic [HALF_W-1:0] d1_lo_r;
  logic [HALF_W-1:0] d2_lo_r;
  logic [       2:0] carry_r;
  logic              seg_last_r;
  logic [  HALF_W:0] x_lo_sum;
  logic [  HALF_W:0] d1_lo_sum;
  logic [  HALF_W:0] d2_lo_sum;
  pos_t              x_step;
  pos_t              d1_step;
  pos_t              d2_step;

  assign step_go   = moving_r && !switch_r && !i_abort && i_time.phase == PHASE_W'(PH_FANOUT);
  assign x_lo_sum  = add_half(x_r[HALF_W-1:0], d1_r[HALF_W-1:0], 1'b0);
  assign d1_lo_sum = add_half(d1_r[HALF_W-1:0], d2_r[HALF_W-1:0], 1'b0);
  assign d2_lo_sum = add_half(d2_r[HALF_W-1:0], d3_r[HALF_W-1:0], 1'b0);

  always_ff @(posedge i_clk) begin
    x_lo_r     <= x_lo_sum[HALF_W-1:0];
    d1_lo_r    <= d1_lo_sum[HALF_W-1:0];
    d2_lo_r    <= d2_lo_sum[HALF_W-1:0];
    carry_r    <= {d2_lo_sum[HALF_W], d1_lo_sum[HALF_W], x_lo_sum[HALF_W]};
    seg_last_r <= steps_r <= FRAMES_W'(1);
  end

  // The carry out of a high half wraps away
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_W:0] x_hi_sum;
  logic [HALF_W:0] d1_hi_sum;
  logic [HALF_W:0] d2_hi_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign x_hi_sum  = add_half(x_r[2*HALF_W-1:HALF_W], d1_r[2*HALF_W-1:HALF_W], carry_r[0]);
  assign d1_hi_sum = add_half(d1_r[2*HALF_W-1:HALF_W], d2_r[2*HALF_W-1:HALF_W], carry_r[1]);
  assign d2_hi_sum = add_half(d2_r[2*HALF_W-1:HALF_W], d3_r[2*HALF_W-1:HALF_W], carry_r[2]);
  assign x_step    = {x_hi_sum[HALF_W-1:0], x_lo_r};
  assign d1_step   = {d1_hi_sum[HALF_W-1:0], d1_lo_r};
  assign d2_step   = {d2_hi_sum[HALF_W-1:0], d2_lo_r};

  // ==========================================================================
  // Lane control
  // ==========================================================================

  logic       [FRAMES_W-1:0] steps_nxt;
  logic       [   SEG_W-1:0] segs_left_nxt;
  logic       [   SEG_W-1:0] fetch_left_nxt;
  logic       [   SEG_W-1:0] fetch_addr_nxt;
  logic                      moving_nxt;
  buf_state_e                buf_nxt;
  logic                      switch_nxt;
  logic                      done_pend_nxt;
  logic                      done_nxt;

  always_comb begin
    steps_nxt      = steps_r;
    segs_left_nxt  = segs_left_r;
    fetch_left_nxt = fetch_left_r;
    fetch_addr_nxt = fetch_addr_r;
    moving_nxt     = moving_r;
    buf_nxt        = buf_r;
    switch_nxt     = switch_r;
    done_pend_nxt  = done_pend_r;
    done_nxt       = 1'b0;

    // Prefetch buffer
    case (buf_r)
      BUF_REQ: begin
        if (i_fetch_grant) begin
          buf_nxt        = BUF_READ;
          fetch_left_nxt = fetch_left_r - SEG_W'(1);
          fetch_addr_nxt = fetch_addr_r + SEG_W'(1);
        end
      end
      BUF_READ: begin
        if (i_fetch_load) begin
          buf_nxt = BUF_FULL;
        end
      end
      BUF_FULL: begin
        if (switch_now) begin
          buf_nxt = BUF_EMPTY;
        end
      end
      default: begin
      end
    endcase

    // Segment end in the commit cycle
    if (step_a_r) begin
      steps_nxt = steps_r - FRAMES_W'(1);
      if (seg_last_r) begin
        if (segs_left_r == '0) begin
          moving_nxt    = 1'b0;
          done_pend_nxt = 1'b1;
        end else begin
          switch_nxt = 1'b1;
        end
      end
    end

    if (switch_now) begin
      steps_nxt     = buf_seg_r.frames;
      segs_left_nxt = segs_left_r - SEG_W'(1);
      switch_nxt    = 1'b0;
    end

    if (i_time.sample) begin
      done_nxt      = done_pend_r || (fast_r && frame_steps_r && frame_last_r);
      done_pend_nxt = 1'b0;
    end

    if (go_now) begin
      steps_nxt      = go_seg.frames;
      segs_left_nxt  = go_start.seg_count - SEG_W'(1);
      fetch_left_nxt = go_start.seg_count - SEG_W'(1);
      fetch_addr_nxt = go_start.seg_first + SEG_W'(1);
      moving_nxt     = go_moves && !go_fast;
      buf_nxt        = BUF_EMPTY;
      switch_nxt     = 1'b0;
      done_pend_nxt  = 1'b0;
      done_nxt       = !go_moves;
    end

    if (i_abort) begin
      moving_nxt = 1'b0;
      switch_nxt = 1'b0;
    end

    // Request the next segment as soon as the buffer is free. A request
    // made before an abort still completes, and the next go empties the buffer.
    if (buf_nxt == BUF_EMPTY && moving_nxt && fetch_left_nxt != '0) begin
      buf_nxt = BUF_REQ;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r      <= '0;
      segs_left_r  <= '0;
      fetch_left_r <= '0;
      fetch_addr_r <= '0;
      moving_r     <= 1'b0;
      buf_r        <= BUF_EMPTY;
      switch_r     <= 1'b0;
      done_pend_r  <= 1'b0;
      step_a_r     <= 1'b0;
      o_done       <= 1'b0;
    end else begin
      steps_r      <= steps_nxt;
      segs_left_r  <= segs_left_nxt;
      fetch_left_r <= fetch_left_nxt;
      fetch_addr_r <= fetch_addr_nxt;
      moving_r     <= moving_nxt;
      buf_r        <= buf_nxt;
      switch_r     <= switch_nxt;
      done_pend_r  <= done_pend_nxt;
      step_a_r     <= step_go;
      o_done       <= done_nxt;
    end
  end

  // ==========================================================================
  // Play at r > 1, one frame further ahead
  // ==========================================================================

  bcy_traj_play u_play (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time         (i_time),
      .i_go           (go_now),
      .i_go_fast      (go_fast),
      .i_go_rate      (go_start.rate),
      .i_go_x         (go_x),
      .i_go_d1        (go_d1),
      .i_go_d2        (go_d2),
      .i_go_d3        (go_d3),
      .i_go_left      (go_left),
      .i_go_segs      (go_segs),
      .i_go_addr      (go_addr),
      .i_go_unread    (go_unread),
      .i_go_buf_count (go_buf_count),
      .i_go_buf       (go_buf),
      .i_go_last      (go_last),
      .i_go_short     (go_short),
      .i_set          (set_now),
      .i_abort        (i_abort),
      .o_job_start    (job_start[JOB_PLAY]),
      .o_job          (job[JOB_PLAY]),
      .i_job_done     (job_done[JOB_PLAY]),
      .i_job_result   (job_result),
      .o_fetch_req    (ahead_fetch_req),
      .o_fetch_busy   (ahead_fetch_busy),
      .o_fetch_reading(ahead_fetch_reading),
      .o_fetch_addr   (ahead_fetch_addr),
      .i_fetch_grant  (i_fetch_grant),
      .i_fetch_load   (i_fetch_load),
      .i_rdata        (i_rdata[bank_r]),
      .o_fast         (fast_r),
      .o_moving       (fast_moving),
      .o_frame_steps  (frame_steps_r),
      .o_frame_last   (frame_last_r),
      .o_job_run      (job_run_r),
      .o_next_x       (next_x_r),
      .o_short        (short_post)
  );

  // ==========================================================================
  // Position, differences and frame outputs
  // ==========================================================================

  pos_t o_pos_r;
  pos_t vel_r;
  logic pos_next_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_r              <= '0;
      o_pos_r          <= '0;
      vel_r            <= '0;
      pos_next_valid_r <= 1'b0;
    end else begin
      pos_next_valid_r <= step_a_r
                        || (fast_r && frame_steps_r && i_time.phase == PHASE_W'(PH_NEXT_LOAD));
      if (go_now) begin
        x_r <= go_start.start;
      end else if (set_now) begin
        x_r <= i_set_pos;
      end else if (step_a_r) begin
        x_r <= x_step;
      end
      if (i_time.sample) begin
        if (go_now) begin
          o_pos_r <= go_start.start;
          vel_r   <= go_fast ? go_dx : go_moves ? go_seg.d1 : '0;
        end else if (set_now) begin
          o_pos_r <= i_set_pos;
          vel_r   <= '0;
        end else if (fast_r) begin
          if (frame_steps_r) begin
            o_pos_r <= next_x_r;
          end
          vel_r <= job_run_r ? job_result.dx : '0;
        end else begin
          o_pos_r <= x_r;
          vel_r   <= moving_r ? d1_r : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (go_now) begin
      d1_r       <= go_seg.d1;
      d2_r       <= go_seg.d2;
      d3_r       <= go_seg.d3;
      bank_r     <= go_start.bank;
      endpoint_r <= go_start.endpoint;
    end else if (switch_now) begin
      d1_r <= buf_seg_r.d1;
      d2_r <= buf_seg_r.d2;
      d3_r <= buf_seg_r.d3;
    end else if (step_a_r) begin
      d1_r <= d1_step;
      d2_r <= d2_step;
    end
    if (i_fetch_load) begin
      buf_seg_r <= seg_of(i_rdata[bank_r]);
    end
  end

  assign o_pos_next_valid = pos_next_valid_r;
  assign o_pos_next       = fast_r ? next_x_r : x_r;
  assign o_fetch_req      = buf_r == BUF_REQ || ahead_fetch_req;
  assign o_fetch_bank     = bank_r;
  assign o_fetch_addr     = ahead_fetch_busy ? ahead_fetch_addr : fetch_addr_r;
  assign o_pos            = o_pos_r;
  assign o_short          = short_post;

  // The abort edge is also a sample edge, so the frozen frame shows zero speed
  assign o_vel            = i_abort ? '0 : vel_r;

  // ==========================================================================
  // Endpoint compare in the frame after the last step
  // ==========================================================================

  logic cmp_r;
  logic eq_lo_r;
  logic eq_hi_r;
  pos_t x_end;

  assign x_end = fast_r ? o_pos_r : x_r;

  always_ff @(posedge i_clk) begin
    eq_lo_r <= x_end[HALF_W-1:0] == endpoint_r[HALF_W-1:0];
    eq_hi_r <= x_end[2*HALF_W-1:HALF_W] == endpoint_r[2*HALF_W-1:HALF_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_r  <= 1'b0;
      o_miss <= 1'b0;
    end else begin
      cmp_r  <= o_done;
      o_miss <= cmp_r && !(eq_lo_r && eq_hi_r);
    end
  end


  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n

  localparam int unsigned PH_NEXT_LAST = 3;

  property p_pos_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_time.sample |=> $stable(
        {o_pos, vel_r}
    );
  endproperty
  a_pos_at_sample :
  assert property (p_pos_at_sample);

  property p_next_by_phase3;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_pos_next_valid |-> i_time.phase <= PHASE_W'(PH_NEXT_LAST);
  endproperty
  a_next_by_phase3 :
  assert property (p_next_by_phase3);

  // The next segment must be in place before the sample point that needs it
  property p_no_lost_fetch;
    @(posedge i_clk) disable iff (!i_rst_n) i_time.sample |-> !switch_r;
  endproperty
  a_no_lost_fetch :
  assert property (p_no_lost_fetch);

  property p_fetch_load_expected;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_load |-> (buf_r == BUF_READ) != ahead_fetch_reading;
  endproperty
  a_fetch_load_expected :
  assert property (p_fetch_load_expected);

  property p_one_fetch_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(buf_r != BUF_EMPTY && ahead_fetch_busy);
  endproperty
  a_one_fetch_source :
  assert property (p_one_fetch_source);

  property p_go_buffer_idle;
    @(posedge i_clk) disable iff (!i_rst_n) go_now |-> buf_r != BUF_READ;
  endproperty
  a_go_buffer_idle :
  assert property (p_go_buffer_idle);

`endif

endmodule
