// ============================================================================
// bcy_traj_stage.sv : candidate staging and first jump of a lane
// ============================================================================

module bcy_traj_stage
  import bcy_pkg::*;
#(
    localparam int unsigned N_CANDS = 2,
    localparam int unsigned N_BANKS = 2,
    localparam int unsigned N_BUF   = 2,
    localparam int unsigned STEPS_W = 32
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_stage_valid,
    input  logic                                 i_stage_cand,
    input  traj_start_t                          i_stage,
    output logic                                 o_stage_done,
    output logic        [N_CANDS-1:0]            o_cand_req,
    output logic        [N_CANDS-1:0]            o_cand_late,
    output logic        [N_CANDS-1:0]            o_cand_bank,
    output logic        [N_CANDS-1:0][SEG_W-1:0] o_cand_addr,
    input  logic        [N_CANDS-1:0]            i_cand_grant,
    input  logic        [N_CANDS-1:0]            i_cand_load,
    input  seg_row_t    [N_BANKS-1:0]            i_rdata,
    // First jump on the staging job of the lane's jump engine
    output logic                                 o_job_start,
    output jump_job_t                            o_job,
    input  logic                                 i_job_done,
    input  jump_result_t                         i_job_result,
    // Staged state of the candidate a go names
    input  logic                                 i_go,
    input  logic                                 i_go_cand,
    output traj_start_t                          o_go_start,
    output seg_row_t                             o_go_seg,
    output pos_t                                 o_go_x,
    output pos_t                                 o_go_dx,
    output pos_t                                 o_go_d1,
    output pos_t                                 o_go_d2,
    output pos_t                                 o_go_d3,
    output logic        [STEPS_W-1:0]            o_go_left,
    output logic        [  SEG_W-1:0]            o_go_segs,
    output logic        [  SEG_W-1:0]            o_go_addr,
    output logic        [  SEG_W-1:0]            o_go_unread,
    output logic        [        1:0]            o_go_buf_count,
    output seg_row_t    [  N_BUF-1:0]            o_go_buf,
    output logic                                 o_go_last,
    output logic                                 o_go_short
);

  localparam int unsigned DONE_CNT_W = 3;

  typedef logic [STEPS_W-1:0] steps_t;

  typedef enum logic [1:0] {
    READ_IDLE = 2'd0,
    READ_REQ  = 2'd1,
    READ_WAIT = 2'd2
  } read_state_e;

  typedef enum logic [2:0] {
    JUMP_IDLE  = 3'd0,
    JUMP_WAIT  = 3'd1,
    JUMP_QUEUE = 3'd2,
    JUMP_PLAN  = 3'd3,
    JUMP_START = 3'd4,
    JUMP_RUN   = 3'd5,
    JUMP_DONE  = 3'd6
  } jump_state_e;

  // ==========================================================================
  // Requests and the first segment, as at r = 1
  // ==========================================================================

  traj_start_t [   N_CANDS-1:0] cand_r;
  seg_row_t    [   N_CANDS-1:0] cand_seg_r;
  logic        [   N_CANDS-1:0] cand_req_r;
  logic        [   N_CANDS-1:0] cand_req_nxt;
  logic        [   N_CANDS-1:0] cand_fast_r;
  logic        [DONE_CNT_W-1:0] done_cnt_r;
  logic        [DONE_CNT_W-1:0] done_cnt_nxt;
  logic                         stage_done_r;
  logic                         stage_done_nxt;
  logic                         stage_empty;
  logic                         stage_fast;
  logic        [   N_CANDS-1:0] fast_done;
  logic        [   N_CANDS-1:0] fast_req;

  assign stage_empty = i_stage.seg_count == '0;
  assign stage_fast  = i_stage.rate != '0 && !stage_empty;

  // Completions of both candidates can meet, so done pulses are counted out
  always_comb begin
    logic [DONE_CNT_W-1:0] total;
    cand_req_nxt = cand_req_r & ~i_cand_grant;
    total        = done_cnt_r;
    for (int c = 0; c < N_CANDS; c++) begin
      total = total + DONE_CNT_W'(i_cand_load[c] && !cand_fast_r[c]) + DONE_CNT_W'(fast_done[c]);
    end
    if (i_stage_valid) begin
      cand_req_nxt[i_stage_cand] = !stage_empty && !stage_fast;
      if (stage_empty) begin
        total = total + DONE_CNT_W'(1);
      end
    end
    stage_done_nxt = total != '0;
    done_cnt_nxt   = total - DONE_CNT_W'(stage_done_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_req_r   <= '0;
      cand_fast_r  <= '0;
      done_cnt_r   <= '0;
      stage_done_r <= 1'b0;
    end else begin
      cand_req_r   <= cand_req_nxt;
      done_cnt_r   <= done_cnt_nxt;
      stage_done_r <= stage_done_nxt;
      if (i_stage_valid) begin
        cand_fast_r[i_stage_cand] <= stage_fast;
      end
    end
  end

  assign o_stage_done = stage_done_r;

  // ==========================================================================
  // Staging at r > 1, segment reads beside the first jump
  // ==========================================================================

  // A candidate reads its first two segments in order and starts the jump as
  // soon as the segments it crosses are in. Reads the first play frame needs
  // beyond those follow the jump.

  read_state_e [N_CANDS-1:0]            read_r;
  read_state_e [N_CANDS-1:0]            read_nxt;
  jump_state_e [N_CANDS-1:0]            jump_r;
  jump_state_e [N_CANDS-1:0]            jump_nxt;
  logic        [N_CANDS-1:0]            jumped_r;
  logic        [N_CANDS-1:0]            seg_valid_r;
  logic        [N_CANDS-1:0][SEG_W-1:0] addr_r;
  logic        [N_CANDS-1:0][SEG_W-1:0] unread_r;
  logic        [N_CANDS-1:0][SEG_W-1:0] segs_r;
  steps_t      [N_CANDS-1:0]            left_r;
  logic        [N_CANDS-1:0][      1:0] buf_count_r;
  seg_row_t    [N_CANDS-1:0][N_BUF-1:0] buf_r;
  pos_t        [N_CANDS-1:0]            x_r;
  pos_t        [N_CANDS-1:0]            dx_r;
  pos_t        [N_CANDS-1:0]            d1_r;
  pos_t        [N_CANDS-1:0]            d2_r;
  pos_t        [N_CANDS-1:0]            d3_r;
  logic        [N_CANDS-1:0]            last_r;
  logic        [N_CANDS-1:0]            short_r;
  logic        [N_CANDS-1:0]            fill;
  logic        [N_CANDS-1:0]            want_read;
  logic        [N_CANDS-1:0]            segs_in;
  logic        [N_CANDS-1:0]            first_read;
  logic        [N_CANDS-1:0]            queued;
  logic        [N_CANDS-1:0]            holds_jump;
  logic                                 owner;
  logic                                 plan_load;
  logic                                 plan_crossing;
  logic        [        1:0]            plan_pop;
  logic        [ JUMP_W-1:0]            plan_steps_old;
  logic        [ JUMP_W-1:0]            plan_steps;
  steps_t                               plan_left;
  logic        [  SEG_W-1:0]            plan_segs;
  logic                                 plan_last;
  logic                                 plan_short;
  steps_t      [  N_BUF-1:0]            owner_buf_steps;
  // Only the differences of the two segments go to the jump
  /* verilator lint_off UNUSEDSIGNAL */
  seg_row_t                             seg_old;
  seg_row_t                             seg_new;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 jump_free;

  // Segments the first play frame will need beyond the current one
  always_comb begin
    logic [JUMP_W-1:0] rate;
    logic              need_next;
    logic              need_second;
    for (int c = 0; c < N_CANDS; c++) begin
      rate = JUMP_W'(cand_r[c].rate) + JUMP_W'(1);
      need_next   = segs_r[c] != '0 && left_r[c][STEPS_W-1:JUMP_W] == '0
                  && left_r[c][JUMP_W-1:0] < rate;
      need_second = need_next && segs_r[c] > SEG_W'(1) && left_r[c] == '0
                  && buf_r[c][0].steps[STEPS_W-1:JUMP_W] == '0
                  && buf_r[c][0].steps[JUMP_W-1:0] < rate;
      fill[c] = (need_next && buf_count_r[c] == 2'd0) || (need_second && buf_count_r[c] == 2'd1);
    end
  end

  always_comb begin
    logic [JUMP_W-1:0] rate;
    for (int c = 0; c < N_CANDS; c++) begin
      rate = JUMP_W'(cand_r[c].rate) + JUMP_W'(1);
      first_read[c] = unread_r[c] == cand_r[c].seg_count - SEG_W'(1);
      queued[c] = jump_r[c] == JUMP_QUEUE;
      holds_jump[c] = jump_r[c] inside {JUMP_PLAN, JUMP_START, JUMP_RUN};
      want_read[c]  = jumped_r[c] ? fill[c]
                    : unread_r[c] != '0 && cand_r[c].seg_count - unread_r[c] < SEG_W'(N_BUF);
      // The first jump crosses only when the first segment is shorter than r
      segs_in[c]    = seg_valid_r[c]
                    && (cand_r[c].seg_count == SEG_W'(1) || buf_count_r[c] != '0
                        || cand_seg_r[c].steps[STEPS_W-1:JUMP_W] != '0
                        || cand_seg_r[c].steps[JUMP_W-1:0] >= rate);
    end
  end

  // The staging job is taken by one candidate at a time, the lower first
  assign jump_free = holds_jump == '0;

  always_comb begin
    owner = 1'b0;
    for (int c = N_CANDS - 1; c >= 0; c--) begin
      if (holds_jump[c] || (jump_free && queued[c])) begin
        owner = c[0];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N_CANDS; c++) begin
      read_nxt[c]  = read_r[c];
      jump_nxt[c]  = jump_r[c];
      fast_done[c] = 1'b0;

      case (read_r[c])
        READ_IDLE: begin
          if (jump_r[c] != JUMP_IDLE && want_read[c]) begin
            read_nxt[c] = READ_REQ;
          end
        end
        READ_REQ: begin
          if (i_cand_grant[c]) begin
            read_nxt[c] = READ_WAIT;
          end
        end
        READ_WAIT: begin
          if (i_cand_load[c]) begin
            read_nxt[c] = READ_IDLE;
          end
        end
        default: begin
        end
      endcase

      case (jump_r[c])
        JUMP_WAIT: begin
          if (segs_in[c]) begin
            jump_nxt[c] = JUMP_QUEUE;
          end
        end
        JUMP_QUEUE: begin
          if (jump_free && owner == c[0]) begin
            jump_nxt[c] = JUMP_PLAN;
          end
        end
        JUMP_PLAN: begin
          jump_nxt[c] = JUMP_START;
        end
        JUMP_START: begin
          jump_nxt[c] = JUMP_RUN;
        end
        JUMP_RUN: begin
          if (i_job_done) begin
            jump_nxt[c] = JUMP_DONE;
          end
        end
        JUMP_DONE: begin
          if (read_r[c] == READ_IDLE && !fill[c]) begin
            jump_nxt[c]  = JUMP_IDLE;
            fast_done[c] = 1'b1;
          end
        end
        default: begin
        end
      endcase

      if (i_stage_valid && i_stage_cand == c[0] && stage_fast) begin
        read_nxt[c] = READ_REQ;
        jump_nxt[c] = JUMP_WAIT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r      <= '{default: READ_IDLE};
      jump_r      <= '{default: JUMP_IDLE};
      jumped_r    <= '0;
      seg_valid_r <= '0;
      unread_r    <= '0;
      buf_count_r <= '0;
    end else begin
      read_r <= read_nxt;
      jump_r <= jump_nxt;
      for (int c = 0; c < N_CANDS; c++) begin
        if (i_stage_valid && i_stage_cand == c[0]) begin
          jumped_r[c]    <= 1'b0;
          seg_valid_r[c] <= 1'b0;
          unread_r[c]    <= i_stage.seg_count;
          buf_count_r[c] <= '0;
        end
        if (read_r[c] == READ_REQ && i_cand_grant[c]) begin
          unread_r[c] <= unread_r[c] - SEG_W'(1);
        end
        if (i_cand_load[c]) begin
          if (!cand_fast_r[c] || first_read[c]) begin
            seg_valid_r[c] <= 1'b1;
          end else begin
            buf_count_r[c] <= buf_count_r[c] + 2'd1;
          end
        end
        if (jump_r[c] == JUMP_RUN && i_job_done) begin
          jumped_r[c] <= 1'b1;
          if (plan_pop == 2'd2 || (plan_pop == 2'd1 && buf_count_r[c] == 2'd1)) begin
            buf_count_r[c] <= '0;
          end else if (plan_pop == 2'd1) begin
            buf_count_r[c] <= 2'd1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Plan and jump of the owner
  // ==========================================================================

  always_comb begin
    for (int b = 0; b < N_BUF; b++) begin
      owner_buf_steps[b] = buf_r[owner][b].steps;
    end
  end

  bcy_traj_plan u_plan (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (jump_r[owner] == JUMP_PLAN),
      .i_rate     (cand_r[owner].rate),
      .i_left     (cand_seg_r[owner].steps),
      .i_segs     (cand_r[owner].seg_count - SEG_W'(1)),
      .i_allow    (2'(N_BUF)),
      .i_buf_steps(owner_buf_steps),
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

  assign seg_old      = plan_load ? buf_r[owner][0] : cand_seg_r[owner];
  assign seg_new      = plan_crossing ? buf_r[owner][plan_load] : seg_old;

  assign o_job_start  = jump_r[owner] == JUMP_START;
  assign o_job        = jump_job(cand_r[owner].start, seg_old, plan_steps_old, seg_new, plan_steps);

  // ==========================================================================
  // Candidate registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CANDS; c++) begin
      if (i_stage_valid && i_stage_cand == c[0]) begin
        cand_r[c] <= i_stage;
        addr_r[c] <= i_stage.seg_first;
        buf_r[c]  <= '0;
      end

      if (read_r[c] == READ_REQ && i_cand_grant[c]) begin
        addr_r[c] <= addr_r[c] + SEG_W'(1);
      end

      // The first read fills the staging register, later reads the buffer
      if (i_cand_load[c]) begin
        if (!cand_fast_r[c] || first_read[c]) begin
          cand_seg_r[c] <= i_rdata[cand_r[c].bank];
        end else begin
          buf_r[c][buf_count_r[c][0]] <= i_rdata[cand_r[c].bank];
        end
      end

      if (jump_r[c] == JUMP_RUN && i_job_done) begin
        x_r[c]     <= i_job_result.x;
        dx_r[c]    <= i_job_result.dx;
        d1_r[c]    <= i_job_result.d1;
        d2_r[c]    <= i_job_result.d2;
        d3_r[c]    <= i_job_result.d3;
        left_r[c]  <= plan_left;
        segs_r[c]  <= plan_segs;
        last_r[c]  <= plan_last;
        short_r[c] <= plan_short;
        if (plan_pop == 2'd2 || (plan_pop == 2'd1 && buf_count_r[c] == 2'd1)) begin
          buf_r[c] <= '0;
        end else if (plan_pop == 2'd1) begin
          buf_r[c][0] <= buf_r[c][1];
          buf_r[c][1] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N_CANDS; c++) begin
      fast_req[c]    = read_r[c] == READ_REQ;
      o_cand_req[c]  = cand_fast_r[c] ? fast_req[c] : cand_req_r[c];
      o_cand_late[c] = cand_fast_r[c] && unread_r[c] != cand_r[c].seg_count;
      o_cand_bank[c] = cand_r[c].bank;
      o_cand_addr[c] = cand_fast_r[c] ? addr_r[c] : cand_r[c].seg_first;
    end
  end

  // ==========================================================================
  // Candidate named by the go
  // ==========================================================================

  assign o_go_start     = cand_r[i_go_cand];
  assign o_go_seg       = cand_seg_r[i_go_cand];
  assign o_go_x         = x_r[i_go_cand];
  assign o_go_dx        = dx_r[i_go_cand];
  assign o_go_d1        = d1_r[i_go_cand];
  assign o_go_d2        = d2_r[i_go_cand];
  assign o_go_d3        = d3_r[i_go_cand];
  assign o_go_left      = left_r[i_go_cand];
  assign o_go_segs      = segs_r[i_go_cand];
  assign o_go_addr      = addr_r[i_go_cand];
  assign o_go_unread    = unread_r[i_go_cand];
  assign o_go_buf_count = buf_count_r[i_go_cand];
  assign o_go_buf       = buf_r[i_go_cand];
  assign o_go_last      = last_r[i_go_cand];
  assign o_go_short     = short_r[i_go_cand];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned STAGE_WAIT_MAX = 4 * FRAME_CYCLES;
  localparam int unsigned WAIT_W = 8;
  localparam int unsigned BOUND_ONE = STAGE_JUMP_TICKS + 8;
  localparam int unsigned BOUND_ARM = STAGE_JUMP_TICKS_ARM + 8;

  logic [N_CANDS-1:0] cand_busy_r;
  logic [N_CANDS-1:0] cand_busy_nxt;
  logic [        1:0] plan_count_r;
  logic [ WAIT_W-1:0] stage_wait_r  [N_CANDS];
  logic [ WAIT_W-1:0] fast_wait_r   [N_CANDS];
  logic [ WAIT_W-1:0] fast_bound_r  [N_CANDS];
  logic               fast_short_r  [N_CANDS];

  // Candidates staging at r = 1, until their segment is in
  always_comb begin
    cand_busy_nxt = cand_busy_r & ~(i_cand_load & ~cand_fast_r);
    if (i_stage_valid) begin
      cand_busy_nxt[i_stage_cand] = !stage_empty && !stage_fast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_busy_r <= '0;
    end else begin
      cand_busy_r <= cand_busy_nxt;
    end
  end

  // Entries the owner held when its plan was made
  always_ff @(posedge i_clk) begin
    if (jump_r[owner] == JUMP_PLAN) begin
      plan_count_r <= buf_count_r[owner];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CANDS; c++) begin
      if (!i_rst_n || !cand_req_r[c]) begin
        stage_wait_r[c] <= '0;
      end else if (stage_wait_r[c] != '1) begin
        stage_wait_r[c] <= stage_wait_r[c] + WAIT_W'(1);
      end
    end
  end

  // Staging time at r > 1 from the request, excused for short segments
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CANDS; c++) begin
      if (!i_rst_n) begin
        fast_wait_r[c]  <= '0;
        fast_short_r[c] <= 1'b0;
      end else if (i_stage_valid && i_stage_cand == c[0]) begin
        fast_wait_r[c]  <= '0;
        fast_short_r[c] <= 1'b0;
        fast_bound_r[c] <= WAIT_W'(jump_r[!c[0]] != JUMP_IDLE ? BOUND_ARM : BOUND_ONE);
      end else begin
        if (jump_r[c] != JUMP_IDLE && fast_wait_r[c] != '1) begin
          fast_wait_r[c] <= fast_wait_r[c] + WAIT_W'(1);
        end
        if (i_cand_load[c] && cand_fast_r[c] && unread_r[c] != '0
            && cand_r[c].seg_count - unread_r[c] <= SEG_W'(N_BUF)
            && i_rdata[cand_r[c].bank].steps < STEPS_W'(cand_r[c].rate) + STEPS_W'(1)) begin
          fast_short_r[c] <= 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < N_CANDS; c++) begin : g_check
    property p_stage_read_served;
      @(posedge i_clk) disable iff (!i_rst_n) stage_wait_r[c] < WAIT_W'(STAGE_WAIT_MAX);
    endproperty
    a_stage_read_served :
    assert property (p_stage_read_served);

    property p_stage_bound;
      @(posedge i_clk) disable iff (!i_rst_n)
        jump_r[c] != JUMP_IDLE && !fast_short_r[c] |-> fast_wait_r[c] < fast_bound_r[c];
    endproperty
    a_stage_bound :
    assert property (p_stage_bound);

    property p_segment_steps;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_cand_load[c] && cand_fast_r[c] |-> i_rdata[cand_r[c].bank].steps != '0;
    endproperty
    a_segment_steps :
    assert property (p_segment_steps);

    property p_stage_one_at_a_time;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_stage_valid && i_stage_cand == c[0] |-> !cand_busy_r[c] && jump_r[c] == JUMP_IDLE;
    endproperty
    a_stage_one_at_a_time :
    assert property (p_stage_one_at_a_time);

    property p_buffer_bound;
      @(posedge i_clk) disable iff (!i_rst_n) buf_count_r[c] <= 2'(N_BUF);
    endproperty
    a_buffer_bound :
    assert property (p_buffer_bound);
  end

  property p_plan_has_segments;
    @(posedge i_clk) disable iff (!i_rst_n) o_job_start |-> plan_pop <= plan_count_r;
  endproperty
  a_plan_has_segments :
  assert property (p_plan_has_segments);

  // A go names a candidate whose staging is complete
  property p_go_staged;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_go |-> !cand_busy_r[i_go_cand] && jump_r[i_go_cand] == JUMP_IDLE;
  endproperty
  a_go_staged :
  assert property (p_go_staged);

  property p_done_count;
    @(posedge i_clk) disable iff (!i_rst_n) done_cnt_r != '1;
  endproperty
  a_done_count :
  assert property (p_done_count);
`endif

endmodule
