// ============================================================================
// bcy_seq.sv : timeline sequencer and timebase
// ============================================================================

module bcy_seq
  import bcy_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    output frame_time_t                                         o_time,
    output tick_t                                               o_tick_ahead,
    input  tbl_wr_t                                             i_tbl_wr,
    input  logic                                                i_run,
    input  pc_t                                                 i_start_pc,
    input  logic                                                i_halt,
    output logic                                                o_halted,
    input  logic                                                i_tick_load,
    input  tick_t                                               i_tick_load_value,
    output pc_t                                                 o_pc,
    output logic                                                o_irq,
    output logic        [EVENT_COUNT_W-1:0]                     o_late_count,
    input  logic                                                i_trigger,
    output logic                                                o_lane_cmd_valid,
    output lane_cmd_t                                           o_lane_cmd,
    input  logic                                                i_lane_cmd_ready,
    output logic                                                o_win_cmd_valid,
    output win_cmd_t                                            o_win_cmd,
    input  logic                                                i_win_cmd_ready,
    output logic                                                o_ttl_evt_valid,
    output ttl_evt_t                                            o_ttl_evt,
    input  logic                                                i_ttl_evt_ready,
    output logic                                                o_pend_valid,
    output logic        [        DET_W-1:0]                     o_pend_channel,
    output win_num_t                                            o_pend_window,
    input  result_t     [        N_DET-1:0][N_RESULT_SLOTS-1:0] i_results,

    // Correction windows
    output logic                                           o_cam_win_valid,
    output cam_win_t                                       o_cam_win,
    input  logic                                           i_cam_win_ready,
    output logic                                           o_cam_pend_valid,
    output lane_t                                          o_cam_pend_lane,
    output win_num_t                                       o_cam_pend_window,
    input  win_num_t     [N_LANES-1:0][N_RESULT_SLOTS-1:0] i_cam_windows,
    input  cam_outcome_e [N_LANES-1:0][N_RESULT_SLOTS-1:0] i_cam_outcomes,

    output logic   o_abort_req,
    input  logic   i_abort,
    output logic   o_fault_valid,
    output fault_t o_fault,
    input  logic   i_fault_ready
);

  localparam int unsigned HALF_W = 32;
  localparam int unsigned LOOP_W = 32;
  localparam int unsigned LOOP_SEL_W = $clog2(N_LOOPS);
  localparam int unsigned N_UNITS = 3;
  localparam int unsigned UNIT_LANE = 0;
  localparam int unsigned UNIT_WIN = 1;
  localparam int unsigned UNIT_TTL = 2;

  // Correction opcodes, undefined in release 1.3
  localparam logic [7:0] OPCODE_CAM_WAIT = 8'h09;
  localparam logic [7:0] OPCODE_CAM_BRANCH = 8'h0a;
  localparam logic [7:0] OPCODE_CAM_WINDOW = 8'h1c;

  // Decoded operation flags
  typedef struct packed {
    logic delay;
    logic wait_time;
    logic wait_trig;
    logic wait_result;
    logic branch;
    logic jump;
    logic loop_set;
    logic loop;
    logic lane;
    logic lane_arm;
    logic window;
    logic cam_window;
    logic cam_wait;
    logic ttl;
    logic irq;
    logic abort_req;
    logic halt;
    logic illegal;
  } op_kind_t;

  // Halves of the compare tick >= limit
  typedef struct packed {
    logic hi_gt;
    logic hi_eq;
    logic lo_ge;
  } time_cmp_t;

  function automatic op_kind_t kind_of(input opcode_e opcode);
    op_kind_t kind;
    kind = '0;
    case (opcode)
      OP_NOP:          ;
      OP_DELAY:        kind.delay = 1'b1;
      OP_WAIT_TIME:    kind.wait_time = 1'b1;
      OP_WAIT_TRIG:    kind.wait_trig = 1'b1;
      OP_WAIT_RESULT:  kind.wait_result = 1'b1;
      OP_BRANCH: begin
        kind.wait_result = 1'b1;
        kind.branch      = 1'b1;
      end
      OP_JUMP:         kind.jump = 1'b1;
      OP_LOOP_SET:     kind.loop_set = 1'b1;
      OP_LOOP:         kind.loop = 1'b1;
      OP_LANE_START:   kind.lane = 1'b1;
      OP_LANE_ARM: begin
        kind.lane     = 1'b1;
        kind.lane_arm = 1'b1;
      end
      OP_LANE_RELEASE: kind.lane = 1'b1;
      OP_SPLIT:        kind.lane = 1'b1;
      OP_MERGE:        kind.lane = 1'b1;
      OP_WINDOW:       kind.window = 1'b1;
      OP_TTL:          kind.ttl = 1'b1;
      OP_IRQ:          kind.irq = 1'b1;
      OP_ABORT:        kind.abort_req = 1'b1;
      OP_HALT:         kind.halt = 1'b1;
      default: begin
        if (opcode == OPCODE_CAM_WAIT) begin
          kind.cam_wait = 1'b1;
        end else if (opcode == OPCODE_CAM_BRANCH) begin
          kind.cam_wait = 1'b1;
          kind.branch   = 1'b1;
        end else if (opcode == OPCODE_CAM_WINDOW) begin
          kind.cam_window = 1'b1;
        end else begin
          kind.illegal = 1'b1;
        end
      end
    endcase
    return kind;
  endfunction

  function automatic lane_op_e lane_op_of(input opcode_e opcode);
    case (opcode)
      OP_LANE_ARM:     return LCMD_ARM;
      OP_LANE_RELEASE: return LCMD_RELEASE;
      OP_SPLIT:        return LCMD_SPLIT;
      OP_MERGE:        return LCMD_MERGE;
      default:         return LCMD_START;
    endcase
  endfunction

  function automatic time_cmp_t compare_time(input tick_t tick, input tick_t limit);
    time_cmp_t cmp;
    cmp.hi_gt = (tick[63:HALF_W] > limit[63:HALF_W]);
    cmp.hi_eq = (tick[63:HALF_W] == limit[63:HALF_W]);
    cmp.lo_ge = (tick[HALF_W-1:0] >= limit[HALF_W-1:0]);
    return cmp;
  endfunction

  // ==========================================================================
  // Timebase and trigger
  // ==========================================================================

  frame_time_t time_now;
  tick_t       tick_now;
  tick_t       tick_next;
  tick_t       tick_ahead;

  bcy_seq_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (i_tick_load),
      .i_load_value(i_tick_load_value),
      .o_time      (time_now),
      .o_tick_next (tick_next),
      .o_tick_ahead(tick_ahead)
  );

  assign o_time       = time_now;
  assign o_tick_ahead = tick_ahead;
  assign tick_now     = time_now.tick;

  logic trigger_sync;
  logic trigger_prev_r;
  logic trigger_pending_r;
  logic trigger_take;
  logic trigger_rise;

  bcy_sync #(
      .WIDTH(1)
  ) u_trigger_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_trigger),
      .o_sync (trigger_sync)
  );

  assign trigger_rise = trigger_sync && !trigger_prev_r;

  // An edge in the cycle in which a wait takes the flag stays pending
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trigger_prev_r    <= 1'b0;
      trigger_pending_r <= 1'b0;
    end else begin
      trigger_prev_r    <= trigger_sync;
      trigger_pending_r <= trigger_rise || (trigger_pending_r && !trigger_take);
    end
  end

  // ==========================================================================
  // Pipeline state
  // ==========================================================================

  logic                               halted_r;
  logic                               start;
  logic                               stop;
  logic                               exec_stall;
  logic                               exec_retire;
  logic                               exec_fault;
  logic                               redirect;
  pc_t                                redirect_pc;
  logic                               decode_valid;
  pc_t                                decode_pc;
  // The back-reference is read by bcy_seq_window and the pad bits are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  instr_t                             decode_instr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               exec_valid_r;
  pc_t                                exec_pc_r;
  logic     [  TTL_W-1:0]             exec_a_r;
  logic     [        7:0]             exec_b_r;
  logic     [        7:0]             exec_c_r;
  logic     [        7:0]             exec_d_r;
  pc_t                                exec_target_r;
  logic     [       63:0]             exec_imm_r;
  op_kind_t                           exec_kind_r;
  lane_op_e                           exec_lane_op_r;
  logic                               exec_fresh_r;
  logic                               exec_load;
  logic     [  DET_W-1:0]             exec_channel;
  win_num_t                           exec_window;
  win_ref_t                           exec_ref_next;
  logic     [N_LOOPS-1:0][LOOP_W-1:0] loop_count_r;

  assign start = halted_r && i_run && !i_abort;

  // ==========================================================================
  // Fetch
  // ==========================================================================

  bcy_seq_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tbl_wr     (i_tbl_wr),
      .i_halted     (halted_r),
      .i_start      (start),
      .i_start_pc   (i_start_pc),
      .i_stop       (stop),
      .i_stall      (exec_stall),
      .i_redirect   (redirect),
      .i_redirect_pc(redirect_pc),
      .o_valid      (decode_valid),
      .o_pc         (decode_pc),
      .o_instr      (decode_instr)
  );

  // ==========================================================================
  // Decode and execute
  // ==========================================================================

  op_kind_t decode_kind;

  assign decode_kind = kind_of(decode_instr.opcode);
  assign exec_load   = !exec_stall && decode_valid && !redirect && !stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r <= 1'b0;
      exec_kind_r  <= '0;
      exec_fresh_r <= 1'b0;
    end else if (stop || !exec_stall) begin
      exec_valid_r <= exec_load;
      exec_kind_r  <= exec_load ? decode_kind : '0;
      exec_fresh_r <= exec_load;
    end else begin
      exec_fresh_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (exec_load) begin
      exec_pc_r      <= decode_pc;
      exec_a_r       <= decode_instr.f_a[TTL_W-1:0];
      exec_b_r       <= decode_instr.f_b;
      exec_c_r       <= decode_instr.f_c;
      exec_d_r       <= decode_instr.f_d;
      exec_target_r  <= decode_instr.target;
      exec_imm_r     <= decode_instr.imm;
      exec_lane_op_r <= lane_op_of(decode_instr.opcode);
    end
  end

  // ==========================================================================
  // Window references and result waits
  // ==========================================================================

  logic      result_decided;
  logic      result_lost;
  result_e   result;
  logic      win_skid_valid;
  win_cmd_t  win_skid;
  win_mark_t win_head_tag;
  win_mark_t win_skid_tag;
  logic      lane_skid_valid;
  lane_cmd_t lane_skid;
  lane_cmd_t lane_head_next;
  lane_cmd_t lane_skid_next;
  logic      win_accept;
  logic      win_push;

  assign win_head_tag = '{
          valid: o_win_cmd_valid,
          channel: o_win_cmd.channel,
          window: o_win_cmd.window
      };
  assign win_skid_tag = '{
          valid: win_skid_valid,
          channel: win_skid.channel,
          window: win_skid.window
      };

  bcy_seq_window u_window (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (start),
      .i_abort          (i_abort),
      .i_decode_instr   (decode_instr),
      .i_exec_load      (exec_load),
      .i_exec_valid     (exec_valid_r),
      .i_exec_fresh     (exec_fresh_r),
      .i_exec_window    (exec_kind_r.window),
      .i_exec_wait      (exec_kind_r.wait_result),
      .i_exec_arm       (exec_kind_r.lane_arm),
      .i_window_push    (win_push),
      .o_exec_channel   (exec_channel),
      .o_exec_window    (exec_window),
      .o_exec_ref_next  (exec_ref_next),
      .o_result_decided (result_decided),
      .o_result_lost    (result_lost),
      .o_result         (result),
      .i_win_head       (win_head_tag),
      .i_win_skid       (win_skid_tag),
      .i_win_accept     (win_accept),
      .i_lane_head_valid(o_lane_cmd_valid),
      .i_lane_head      (o_lane_cmd),
      .i_lane_skid_valid(lane_skid_valid),
      .i_lane_skid      (lane_skid),
      .o_lane_head_next (lane_head_next),
      .o_lane_skid_next (lane_skid_next),
      .i_results        (i_results)
  );

  // ==========================================================================
  // Correction windows and waits
  // ==========================================================================

  lane_t        cam_lane;
  win_num_t     cam_window;
  logic         cam_decided;
  logic         cam_lost;
  cam_outcome_e cam_result;
  logic         cam_accept;

  bcy_seq_cam u_cam (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (start),
      .i_decode_lane   (decode_instr.f_a[LANE_W-1:0]),
      .i_decode_back   (decode_instr.f_c),
      .i_decode_new    (decode_kind.cam_window),
      .i_exec_load     (exec_load),
      .i_exec_valid    (exec_valid_r),
      .i_exec_fresh    (exec_fresh_r),
      .i_exec_window   (exec_kind_r.cam_window),
      .i_exec_wait     (exec_kind_r.cam_wait),
      .i_window_push   (cam_accept),
      .o_exec_lane     (cam_lane),
      .o_exec_window   (cam_window),
      .o_result_decided(cam_decided),
      .o_result_lost   (cam_lost),
      .o_result        (cam_result),
      .i_cam_windows   (i_cam_windows),
      .i_cam_outcomes  (i_cam_outcomes)
  );

  // ==========================================================================
  // Time lookup
  // ==========================================================================

  // Registered like the result lookup, once for the instruction entering
  // execute and once for the one held there. The halves are compared here
  // and combined in execute.
  time_cmp_t decode_time_r;
  time_cmp_t held_time_r;

  always_ff @(posedge i_clk) begin
    decode_time_r <= compare_time(tick_next, decode_instr.imm);
    held_time_r   <= compare_time(tick_next, exec_imm_r);
  end

  time_cmp_t              exec_time;
  logic                   time_reached;
  logic                   branch_taken;
  logic      [LOOP_W-1:0] loop_count;
  logic                   loop_taken;

  assign exec_time = exec_fresh_r ? decode_time_r : held_time_r;
  assign time_reached = exec_time.hi_gt || (exec_time.hi_eq && exec_time.lo_ge);
  assign branch_taken = exec_kind_r.cam_wait ? exec_d_r[cam_result] : exec_d_r[result];
  assign loop_count = loop_count_r[exec_a_r[LOOP_SEL_W-1:0]];
  assign loop_taken = (loop_count != LOOP_W'(1));

  // ==========================================================================
  // Issue control
  // ==========================================================================

  logic [N_UNITS-1:0] unit_full;
  logic [N_UNITS-1:0] unit_backlog;
  logic               exec_done;
  logic               exec_error;
  logic               exec_ends;
  logic               exec_stops;
  logic               exec_waits;
  logic               exec_jumps;
  logic               stop_busy;

  always_comb begin
    exec_done  = 1'b1;
    exec_error = 1'b0;
    if (exec_kind_r.wait_time) begin
      exec_done = time_reached;
    end
    if (exec_kind_r.wait_trig) begin
      exec_done = trigger_pending_r;
    end
    if (exec_kind_r.wait_result) begin
      exec_done  = result_decided;
      exec_error = result_lost;
    end
    if (exec_kind_r.cam_wait) begin
      exec_done  = cam_decided;
      exec_error = cam_lost;
    end
    if (exec_kind_r.cam_window) begin
      exec_done = i_cam_win_ready;
    end
    if (exec_kind_r.lane) begin
      exec_done = !unit_full[UNIT_LANE] && !unit_backlog[UNIT_LANE];
    end
    if (exec_kind_r.window) begin
      exec_done = !unit_full[UNIT_WIN] && !unit_backlog[UNIT_WIN];
    end
    if (exec_kind_r.ttl) begin
      exec_done = !unit_full[UNIT_TTL] && !unit_backlog[UNIT_TTL];
    end
    if (exec_kind_r.illegal) begin
      exec_done  = 1'b0;
      exec_error = 1'b1;
    end
  end

  assign exec_jumps = exec_kind_r.jump || (exec_kind_r.loop && loop_taken) ||
                      (exec_kind_r.branch && branch_taken);

  assign exec_ends = exec_kind_r.halt || exec_kind_r.abort_req;
  assign exec_waits = exec_kind_r.wait_time || exec_kind_r.wait_trig || exec_kind_r.wait_result ||
                      exec_kind_r.cam_wait;
  assign exec_retire = exec_valid_r && !i_abort && exec_done;
  assign exec_fault = exec_valid_r && !i_abort && exec_error && !stop_busy;
  assign exec_stall = exec_valid_r && !exec_retire && !exec_fault;
  assign exec_stops = exec_fault || (exec_retire && exec_ends);

  assign stop = i_abort || (!halted_r && i_halt) || exec_stops;
  assign redirect = exec_retire && exec_jumps;
  assign redirect_pc = exec_target_r;
  assign trigger_take = exec_retire && exec_kind_r.wait_trig;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halted_r <= 1'b1;
    end else if (start) begin
      halted_r <= 1'b0;
    end else if (stop) begin
      halted_r <= 1'b1;
    end
  end

  assign o_halted = halted_r;

  // ==========================================================================
  // Program counter
  // ==========================================================================

  // The index shown is the instruction in execute, or after a stop the one
  // that stopped or would have run next.
  pc_t pc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pc_r <= '0;
    end else if (start) begin
      pc_r <= i_start_pc;
    end else if (exec_retire && !exec_ends) begin
      pc_r <= redirect ? redirect_pc : exec_pc_r + PC_W'(1);
    end
  end

  assign o_pc = pc_r;

  // ==========================================================================
  // Cursor
  // ==========================================================================

  // The cursor is kept as {hi + carry, lo}. DELAY adds each half on its own
  // and leaves the carry out of the low half for the next add, so no add is
  // wider than 32 bits and a DELAY takes one cycle.
  //
  // A sync takes the tick ISSUE_LATENCY cycles on from the lead copy rather
  // than adding to the tick now, so a run started while a tick load is on its
  // way stamps its commands in the new count.
  if (ISSUE_LATENCY < TICK_AHEAD) begin : g_issue_lead_check
    $error("bcy_seq: the issue latency is shorter than the timebase lead");
  end

  logic  [HALF_W-1:0] cursor_lo_r;
  logic  [HALF_W-1:0] cursor_hi_r;
  logic               cursor_carry_r;
  logic  [  HALF_W:0] issue_sum;
  logic  [  HALF_W:0] delay_lo_sum;
  logic  [HALF_W-1:0] delay_hi_sum;
  logic               cursor_sync;
  tick_t              cursor_stamp;

  assign cursor_sync  = start || (exec_retire && exec_waits);
  assign issue_sum    = {1'b0, tick_ahead[HALF_W-1:0]} + (HALF_W + 1)'(ISSUE_LATENCY - TICK_AHEAD);
  assign delay_lo_sum = {1'b0, cursor_lo_r} + {1'b0, exec_imm_r[HALF_W-1:0]};
  assign delay_hi_sum = cursor_hi_r + exec_imm_r[63:HALF_W] + HALF_W'(cursor_carry_r);
  assign cursor_stamp = {cursor_hi_r + HALF_W'(cursor_carry_r), cursor_lo_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cursor_lo_r    <= '0;
      cursor_hi_r    <= '0;
      cursor_carry_r <= 1'b0;
    end else if (cursor_sync) begin
      cursor_lo_r    <= issue_sum[HALF_W-1:0];
      cursor_hi_r    <= tick_ahead[63:HALF_W];
      cursor_carry_r <= issue_sum[HALF_W];
    end else if (exec_retire && exec_kind_r.delay) begin
      cursor_lo_r    <= delay_lo_sum[HALF_W-1:0];
      cursor_hi_r    <= delay_hi_sum;
      cursor_carry_r <= delay_lo_sum[HALF_W];
    end
  end

  // ==========================================================================
  // Loop counters
  // ==========================================================================

  logic [LOOP_SEL_W-1:0] loop_sel;

  assign loop_sel = exec_a_r[LOOP_SEL_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_count_r <= '0;
    end else if (start) begin
      loop_count_r <= '0;
    end else if (exec_retire && exec_kind_r.loop_set) begin
      loop_count_r[loop_sel] <= exec_imm_r[LOOP_W-1:0];
    end else if (exec_retire && exec_kind_r.loop) begin
      loop_count_r[loop_sel] <= loop_count - LOOP_W'(1);
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================

  lane_cmd_t lane_cmd_new;
  win_cmd_t  win_cmd_new;
  ttl_evt_t  ttl_evt_new;
  logic      lane_push;
  logic      ttl_push;

  always_comb begin
    lane_cmd_new            = '0;
    lane_cmd_new.op         = exec_lane_op_r;
    lane_cmd_new.lane       = exec_a_r[LANE_W-1:0];
    lane_cmd_new.desc_a     = exec_b_r;
    lane_cmd_new.desc_b     = exec_c_r;
    lane_cmd_new.partner    = exec_c_r[LANE_W-1:0];
    lane_cmd_new.time_stamp = cursor_stamp;
    if (exec_lane_op_r != LCMD_RELEASE) begin
      lane_cmd_new.rate = exec_imm_r[RATE_W-1:0];
    end
    if (exec_kind_r.lane_arm) begin
      lane_cmd_new.arm = exec_ref_next;
    end

    win_cmd_new.channel    = exec_channel;
    win_cmd_new.window     = exec_window;
    win_cmd_new.length     = exec_imm_r[WIN_LEN_W-1:0];
    win_cmd_new.time_stamp = cursor_stamp;

    ttl_evt_new.channel    = exec_a_r[TTL_W-1:0];
    ttl_evt_new.level      = exec_b_r[0];
    ttl_evt_new.time_stamp = cursor_stamp;
  end

  assign lane_push = exec_retire && exec_kind_r.lane;
  assign win_push  = exec_retire && exec_kind_r.window;
  assign ttl_push  = exec_retire && exec_kind_r.ttl;

  // Arms in the lane buffer are kept up to date by bcy_seq_window, and the
  // other buffers hold their entries as they are
  ttl_evt_t ttl_skid;

  bcy_seq_cmdq #(
      .WIDTH($bits(lane_cmd_t))
  ) u_lane_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_abort),
      .i_push      (lane_push),
      .i_data      (lane_cmd_new),
      .o_full      (unit_full[UNIT_LANE]),
      .o_valid     (o_lane_cmd_valid),
      .o_data      (o_lane_cmd),
      .i_ready     (i_lane_cmd_ready),
      .o_skid_valid(lane_skid_valid),
      .o_skid_data (lane_skid),
      .i_head_next (lane_head_next),
      .i_skid_next (lane_skid_next)
  );

  bcy_seq_cmdq #(
      .WIDTH($bits(win_cmd_t))
  ) u_win_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_abort),
      .i_push      (win_push),
      .i_data      (win_cmd_new),
      .o_full      (unit_full[UNIT_WIN]),
      .o_valid     (o_win_cmd_valid),
      .o_data      (o_win_cmd),
      .i_ready     (i_win_cmd_ready),
      .o_skid_valid(win_skid_valid),
      .o_skid_data (win_skid),
      .i_head_next (o_win_cmd),
      .i_skid_next (win_skid)
  );

  // The TTL buffer's skid flag is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  bcy_seq_cmdq #(
      .WIDTH($bits(ttl_evt_t))
  ) u_ttl_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_abort),
      .i_push      (ttl_push),
      .i_data      (ttl_evt_new),
      .o_full      (unit_full[UNIT_TTL]),
      .o_valid     (o_ttl_evt_valid),
      .o_data      (o_ttl_evt),
      .i_ready     (i_ttl_evt_ready),
      .o_skid_valid(),
      .o_skid_data (ttl_skid),
      .i_head_next (o_ttl_evt),
      .i_skid_next (ttl_skid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Pending marks
  // ==========================================================================

  assign win_accept        = o_win_cmd_valid && i_win_cmd_ready;
  assign o_pend_valid      = win_accept;
  assign o_pend_channel    = o_win_cmd.channel;
  assign o_pend_window     = o_win_cmd.window;

  // A correction window is handed to bcy_cam from execute, and a lane that
  // still holds one stalls the sequencer
  assign o_cam_win_valid   = exec_valid_r && exec_kind_r.cam_window && !i_abort;
  assign o_cam_win.lane    = cam_lane;
  assign o_cam_win.window  = cam_window;
  assign o_cam_win.length  = exec_imm_r[WIN_LEN_W-1:0];
  assign cam_accept        = o_cam_win_valid && i_cam_win_ready;
  assign o_cam_pend_valid  = cam_accept;
  assign o_cam_pend_lane   = cam_lane;
  assign o_cam_pend_window = cam_window;

  // ==========================================================================
  // Pulses
  // ==========================================================================

  logic irq_r;
  logic abort_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r       <= 1'b0;
      abort_req_r <= 1'b0;
    end else begin
      irq_r       <= exec_retire && exec_kind_r.irq;
      abort_req_r <= exec_retire && exec_kind_r.abort_req;
    end
  end

  assign o_irq       = irq_r;
  assign o_abort_req = abort_req_r;

  // ==========================================================================
  // Faults and late commands
  // ==========================================================================

  logic                 lane_accept;
  logic                 ttl_accept;
  logic   [N_UNITS-1:0] unit_accept;
  tick_t  [N_UNITS-1:0] unit_stamp;
  fault_t               stop_fault;

  assign lane_accept = o_lane_cmd_valid && i_lane_cmd_ready;
  assign ttl_accept  = o_ttl_evt_valid && i_ttl_evt_ready;
  assign unit_accept = {ttl_accept, win_accept, lane_accept};
  assign unit_stamp  = {o_ttl_evt.time_stamp, o_win_cmd.time_stamp, o_lane_cmd.time_stamp};

  always_comb begin
    if (exec_kind_r.illegal) begin
      stop_fault = '{code: FLT_ILLEGAL_INSTR, index: exec_pc_r[FAULT_INDEX_W-1:0]};
    end else if (exec_kind_r.cam_wait) begin
      stop_fault = '{code: FLT_RESULT_LOST, index: FAULT_INDEX_W'(cam_lane)};
    end else begin
      stop_fault = '{code: FLT_RESULT_LOST, index: FAULT_INDEX_W'(exec_channel)};
    end
  end

  bcy_seq_fault #(
      .N_UNITS(N_UNITS)
  ) u_fault (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tick       (tick_now),
      .i_accept     (unit_accept),
      .i_stamp      (unit_stamp),
      .o_backlog    (unit_backlog),
      .o_late_count (o_late_count),
      .i_stop_valid (exec_fault),
      .i_stop       (stop_fault),
      .o_stop_busy  (stop_busy),
      .o_fault_valid(o_fault_valid),
      .o_fault      (o_fault),
      .i_fault_ready(i_fault_ready)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n


  property p_single_retire;
    @(posedge i_clk) i_rst_n |-> $onehot0(
        {exec_retire, exec_fault}
    ) && $onehot0(
        {lane_push, win_push, ttl_push}
    );
  endproperty
  a_single_retire :
  assert property (p_single_retire);

  property p_cam_accept_retires;
    @(posedge i_clk) disable iff (!i_rst_n) cam_accept |-> exec_retire;
  endproperty
  a_cam_accept_retires :
  assert property (p_cam_accept_retires);

  property p_cam_win_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_cam_win_valid && !i_cam_win_ready && !stop |=> o_cam_win_valid && $stable(
        o_cam_win
    );
  endproperty
  a_cam_win_stable :
  assert property (p_cam_win_stable);

  property p_release_no_rate;
    @(posedge i_clk) disable iff (!i_rst_n)
      lane_push && (lane_cmd_new.op == LCMD_RELEASE) |-> (lane_cmd_new.rate == '0);
  endproperty
  a_release_no_rate :
  assert property (p_release_no_rate);

  property p_retire_valid;
    @(posedge i_clk) i_rst_n && (exec_retire || exec_fault) |-> exec_valid_r && !halted_r;
  endproperty
  a_retire_valid :
  assert property (p_retire_valid);

  property p_pc_in_execute;
    @(posedge i_clk) i_rst_n && exec_valid_r |-> (pc_r == exec_pc_r);
  endproperty
  a_pc_in_execute :
  assert property (p_pc_in_execute);

  property p_halted_empty;
    @(posedge i_clk) i_rst_n && halted_r |-> !exec_valid_r && !decode_valid;
  endproperty
  a_halted_empty :
  assert property (p_halted_empty);

  property p_push_room;
    @(posedge i_clk) i_rst_n |-> !(lane_push && unit_full[UNIT_LANE]) &&
      !(win_push && unit_full[UNIT_WIN]) && !(ttl_push && unit_full[UNIT_TTL]);
  endproperty
  a_push_room :
  assert property (p_push_room);

  // Only the seen and lost flags of a waiting arm may change
  property p_lane_stable;
    @(posedge i_clk) i_rst_n && o_lane_cmd_valid && !i_lane_cmd_ready |=>
      i_abort || (o_lane_cmd_valid && $stable(
        {o_lane_cmd.op, o_lane_cmd.lane, o_lane_cmd.desc_a, o_lane_cmd.desc_b, o_lane_cmd.partner,
         o_lane_cmd.arm.channel, o_lane_cmd.arm.window, o_lane_cmd.time_stamp}
    ));
  endproperty
  a_lane_stable :
  assert property (p_lane_stable);

  property p_win_stable;
    @(posedge i_clk) i_rst_n && o_win_cmd_valid && !i_win_cmd_ready |=>
      i_abort || (o_win_cmd_valid && $stable(
        o_win_cmd
    ));
  endproperty
  a_win_stable :
  assert property (p_win_stable);

  property p_ttl_stable;
    @(posedge i_clk) i_rst_n && o_ttl_evt_valid && !i_ttl_evt_ready |=>
      i_abort || (o_ttl_evt_valid && $stable(
        o_ttl_evt
    ));
  endproperty
  a_ttl_stable :
  assert property (p_ttl_stable);

  property p_fault_stable;
    @(posedge i_clk) i_rst_n && o_fault_valid && !i_fault_ready |=> o_fault_valid && $stable(
        o_fault
    );
  endproperty
  a_fault_stable :
  assert property (p_fault_stable);

  property p_reference_only_arm;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_lane_cmd_valid && (o_lane_cmd.arm != '0) |-> (o_lane_cmd.op == LCMD_ARM);
  endproperty
  a_reference_only_arm :
  assert property (p_reference_only_arm);

  property p_no_command_aborted;
    @(posedge i_clk) i_rst_n && i_abort |->
      !o_lane_cmd_valid && !o_win_cmd_valid && !o_ttl_evt_valid;
  endproperty
  a_no_command_aborted :
  assert property (p_no_command_aborted);
`endif

endmodule
