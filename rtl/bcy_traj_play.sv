// ============================================================================
// bcy_traj_play.sv : frame plan and play job at r > 1
// ============================================================================

module bcy_traj_play
  import bcy_pkg::*;
#(
    localparam int unsigned N_BUF   = 2,
    localparam int unsigned STEPS_W = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Only the phase and the sample flag of the frame time are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_time_t               i_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_go,
    input  logic                      i_go_fast,
    input  logic        [ RATE_W-1:0] i_go_rate,
    input  pos_t                      i_go_x,
    input  pos_t                      i_go_d1,
    input  pos_t                      i_go_d2,
    input  pos_t                      i_go_d3,
    input  logic        [STEPS_W-1:0] i_go_left,
    input  logic        [  SEG_W-1:0] i_go_segs,
    input  logic        [  SEG_W-1:0] i_go_addr,
    input  logic        [  SEG_W-1:0] i_go_unread,
    input  logic        [        1:0] i_go_buf_count,
    input  seg_row_t    [  N_BUF-1:0] i_go_buf,
    input  logic                      i_go_last,
    input  logic                      i_go_short,
    input  logic                      i_set,
    input  logic                      i_abort,
    output logic                      o_job_start,
    output jump_job_t                 o_job,
    input  logic                      i_job_done,
    // The lane takes the velocity of a jump itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  jump_result_t              i_job_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_fetch_req,
    output logic                      o_fetch_busy,
    output logic                      o_fetch_reading,
    output logic        [  SEG_W-1:0] o_fetch_addr,
    input  logic                      i_fetch_grant,
    input  logic                      i_fetch_load,
    input  seg_row_t                  i_rdata,
    output logic                      o_fast,
    output logic                      o_moving,
    output logic                      o_frame_steps,
    output logic                      o_frame_last,
    output logic                      o_job_run,
    output pos_t                      o_next_x,
    output logic                      o_short
);

  logic                                fast_r;
  logic     [ RATE_W-1:0]              rate_r;
  pos_t                                next_x_r;
  pos_t                                next_d1_r;
  pos_t                                next_d2_r;
  pos_t                                next_d3_r;
  logic     [STEPS_W-1:0]              next_left_r;
  logic     [  SEG_W-1:0]              next_segs_r;
  logic                                frame_steps_r;
  logic                                frame_last_r;
  logic                                frame_short_r;
  logic                                short_posted_r;
  logic                                plan_issued_r;
  logic                                job_run_r;
  seg_row_t [  N_BUF-1:0]              ahead_rows;
  logic     [        1:0]              ahead_count;
  logic     [        1:0]              ahead_allow;

  logic                                fast_moving;
  logic                                plan_go;
  logic                                job_go;
  logic                                fast_commit;
  logic                                short_post;
  logic                                plan_load;
  logic                                plan_crossing;
  logic     [        1:0]              plan_pop;
  logic     [ JUMP_W-1:0]              plan_steps_old;
  logic     [ JUMP_W-1:0]              plan_steps;
  logic     [STEPS_W-1:0]              plan_left;
  logic     [  SEG_W-1:0]              plan_segs;
  logic                                plan_last;
  logic                                plan_short;
  logic     [  N_BUF-1:0][STEPS_W-1:0] ahead_steps;
  // Only the differences of the two segments go to the jump
  /* verilator lint_off UNUSEDSIGNAL */
  seg_row_t                            seg_old;
  seg_row_t                            seg_new;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Plan and play job
  // ==========================================================================

  // During frame F the lane holds the state of frame F + 1 and the jump
  // engine computes that of F + 2, so pos and vel of F + 1 are ready at its
  // sample point. The plan is made in the fan-out cycle and the jump starts
  // in the next, which lets it end in the sample-point cycle.
  assign fast_moving = fast_r && frame_steps_r && !frame_last_r;
  assign plan_go     = fast_moving && !i_abort && i_time.phase == PHASE_W'(PH_FANOUT);
  assign job_go      = plan_issued_r && !i_abort;
  assign fast_commit = fast_r && i_time.sample && !i_go && !i_set;

  always_comb begin
    for (int b = 0; b < N_BUF; b++) begin
      ahead_steps[b] = ahead_rows[b].steps;
    end
  end

  bcy_traj_plan u_plan (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (plan_go),
      .i_rate     (rate_r),
      .i_left     (next_left_r),
      .i_segs     (next_segs_r),
      .i_allow    (ahead_allow),
      .i_buf_steps(ahead_steps),
      .o_load     (plan_load),
      .o_crossing (plan_crossing),
      .o_pop      (plan_pop),
      .o_steps_old(plan_steps_old),
      .o_steps    (plan_steps),
      .o_left     (plan_left),
      .o_segs     (plan_segs),
      .o_last     (plan_last),
      .o_short    (plan_short)
  );

  always_comb begin
    seg_old.reserved = '0;
    seg_old.steps    = '0;
    seg_old.d1       = next_d1_r;
    seg_old.d2       = next_d2_r;
    seg_old.d3       = next_d3_r;
    if (plan_load) begin
      seg_old = ahead_rows[0];
    end
    seg_new = plan_crossing ? ahead_rows[plan_load] : seg_old;
  end

  assign o_job_start  = job_go;
  assign o_job        = jump_job(next_x_r, seg_old, plan_steps_old, seg_new, plan_steps);

  // ==========================================================================
  // Frame state, committed at the sample point
  // ==========================================================================

  // The next values come from one block with defaults, so that no register
  // is left to a choice between branches that never meet, which would put
  // an x into the equivalence reference.
  logic fast_nxt;
  logic frame_steps_nxt;
  logic frame_last_nxt;
  logic frame_short_nxt;
  logic short_posted_nxt;
  logic job_run_nxt;

  always_comb begin
    fast_nxt         = fast_r;
    frame_steps_nxt  = frame_steps_r;
    frame_last_nxt   = frame_last_r;
    frame_short_nxt  = frame_short_r;
    short_posted_nxt = short_posted_r;
    job_run_nxt      = job_run_r || job_go;
    if (i_go) begin
      fast_nxt         = i_go_fast;
      frame_steps_nxt  = i_go_fast;
      frame_last_nxt   = i_go_last;
      frame_short_nxt  = i_go_short;
      short_posted_nxt = 1'b0;
      job_run_nxt      = 1'b0;
    end else if (i_set) begin
      fast_nxt        = 1'b0;
      frame_steps_nxt = 1'b0;
      job_run_nxt     = 1'b0;
    end else if (fast_commit) begin
      frame_steps_nxt = job_run_r;
      frame_last_nxt  = job_run_r && plan_last;
      frame_short_nxt = job_run_r && plan_short;
      job_run_nxt     = 1'b0;
    end
    if (short_post) begin
      short_posted_nxt = 1'b1;
    end
    if (i_abort) begin
      frame_steps_nxt = 1'b0;
      frame_last_nxt  = 1'b0;
      job_run_nxt     = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fast_r         <= 1'b0;
      frame_steps_r  <= 1'b0;
      frame_last_r   <= 1'b0;
      frame_short_r  <= 1'b0;
      short_posted_r <= 1'b0;
      plan_issued_r  <= 1'b0;
      job_run_r      <= 1'b0;
    end else begin
      fast_r         <= fast_nxt;
      frame_steps_r  <= frame_steps_nxt;
      frame_last_r   <= frame_last_nxt;
      frame_short_r  <= frame_short_nxt;
      short_posted_r <= short_posted_nxt;
      plan_issued_r  <= plan_go;
      job_run_r      <= job_run_nxt;
    end
  end

  // Lane state of the next frame. Each register is loaded at a start or at
  // the commit, which never meet, and keeps the x that this leaves in the
  // equivalence reference because both forms without it cost 2% to 3% more
  // cells.
  always_ff @(posedge i_clk) begin
    if (i_go) begin
      rate_r      <= i_go_rate;
      next_x_r    <= i_go_x;
      next_d1_r   <= i_go_d1;
      next_d2_r   <= i_go_d2;
      next_d3_r   <= i_go_d3;
      next_left_r <= i_go_left;
      next_segs_r <= i_go_segs;
    end else if (fast_commit && job_run_r) begin
      next_x_r    <= i_job_result.x;
      next_d1_r   <= i_job_result.d1;
      next_d2_r   <= i_job_result.d2;
      next_d3_r   <= i_job_result.d3;
      next_left_r <= plan_left;
      next_segs_r <= plan_segs;
    end
  end

  // ==========================================================================
  // Two-entry segment buffer
  // ==========================================================================

  bcy_traj_ahead u_ahead (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sample       (i_time.sample),
      .i_go           (i_go),
      .i_go_count     (i_go_fast ? i_go_buf_count : 2'd0),
      .i_go_rows      (i_go_buf),
      .i_go_addr      (i_go_addr),
      .i_go_unread    (i_go_fast ? i_go_unread : '0),
      .i_active       (fast_r && frame_steps_r && !i_abort),
      .i_pop_valid    (job_go),
      .i_pop          (plan_pop),
      .i_planned      (job_run_r && !job_go),
      .i_rate         (rate_r),
      .i_plan_left    (plan_left),
      .i_plan_segs    (plan_segs),
      .o_fetch_req    (o_fetch_req),
      .o_fetch_busy   (o_fetch_busy),
      .o_fetch_reading(o_fetch_reading),
      .o_fetch_addr   (o_fetch_addr),
      .i_fetch_grant  (i_fetch_grant),
      .i_fetch_load   (i_fetch_load),
      .i_rdata        (i_rdata),
      .o_count        (ahead_count),
      .o_allow        (ahead_allow),
      .o_rows         (ahead_rows)
  );

  // ==========================================================================
  // Short frame, posted once per primitive
  // ==========================================================================

  assign short_post = fast_r && frame_steps_r && frame_short_r && !short_posted_r && !i_abort
                   && i_time.phase == PHASE_W'(PH_FANOUT);

  assign o_fast = fast_r;
  assign o_moving = fast_moving;
  assign o_frame_steps = frame_steps_r;
  assign o_frame_last = frame_last_r;
  assign o_job_run = job_run_r;
  assign o_next_x = next_x_r;
  assign o_short = short_post;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [1:0] plan_count_r;

  always_ff @(posedge i_clk) begin
    if (plan_go) begin
      plan_count_r <= ahead_count;
    end
  end

  // A jump at r > 1 finds the segments it crosses into already read
  property p_ahead_in_time;
    @(posedge i_clk) disable iff (!i_rst_n) job_go |-> plan_pop <= plan_count_r;
  endproperty
  a_ahead_in_time :
  assert property (p_ahead_in_time);

  // The play jump ends in the sample-point cycle that commits it
  property p_jump_by_sample;
    @(posedge i_clk) disable iff (!i_rst_n) fast_commit && job_run_r |-> i_job_done;
  endproperty
  a_jump_by_sample :
  assert property (p_jump_by_sample);
`endif

endmodule
