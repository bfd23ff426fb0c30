// ============================================================================
// bcy_junction.sv : lane control, ownership and arbitration
// ============================================================================

module bcy_junction
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  frame_time_t                     i_time,
    input  tick_t                           i_tick_ahead,
    input  tbl_wr_t                         i_tbl_wr,
    input  logic                            i_bank,
    output logic        [N_TABLE_BANKS-1:0] o_bank_ref,

    // Lane commands
    input  logic                          i_lane_cmd_valid,
    input  lane_cmd_t                     i_lane_cmd,
    output logic                          o_lane_cmd_ready,
    input  logic      [ACQ_TIMEOUT_W-1:0] i_acquire_timeout,
    input  logic                          i_late_start_enable,
    output logic      [EVENT_COUNT_W-1:0] o_late_start_count,

    // Readout decisions
    input logic                                     i_pend_valid,
    input logic     [DET_W-1:0]                     i_pend_channel,
    input win_num_t                                 i_pend_window,
    input result_t  [N_DET-1:0][N_RESULT_SLOTS-1:0] i_results,
    input logic     [N_DET-1:0]                     i_bcast_valid,
    input result_t  [N_DET-1:0]                     i_bcast,

    // Staging
    output logic        [N_LANES-1:0] o_traj_stage_valid,
    output logic        [N_LANES-1:0] o_traj_stage_cand,
    output traj_start_t [N_LANES-1:0] o_traj_stage,
    input  logic        [N_LANES-1:0] i_traj_stage_done,
    output logic        [N_LANES-1:0] o_loc_stage_valid,
    output logic        [N_LANES-1:0] o_loc_stage_cand,
    output grid_t       [N_LANES-1:0] o_loc_stage_grid,
    output pos_t        [N_LANES-1:0] o_loc_stage_pos,
    input  logic        [N_LANES-1:0] i_loc_stage_done,
    input  logic        [N_LANES-1:0] i_loc_stage_outside,

    // Starts and per-frame lane data
    output logic        [N_LANES-1:0] o_go,
    output logic        [N_LANES-1:0] o_go_cand,
    output logic        [N_LANES-1:0] o_traj_set_valid,
    output pos_t        [N_LANES-1:0] o_traj_set_pos,
    input  logic        [N_LANES-1:0] i_traj_done,
    output lane_ctx_t   [N_LANES-1:0] o_lane_ctx,
    output owner_t      [ N_ELEC-1:0] o_owner,
    output lane_state_e [N_LANES-1:0] o_lane_state,

    // Correction play
    input  logic  [N_LANES-1:0] i_trim_differs,
    output logic  [N_LANES-1:0] o_lane_correctable,
    output logic  [N_LANES-1:0] o_lane_correcting,
    output logic  [N_LANES-1:0] o_lane_step,
    output logic  [N_LANES-1:0] o_lane_play_done,
    output logic  [N_LANES-1:0] o_lane_leave,
    output logic  [N_LANES-1:0] o_lane_clear,
    output logic                o_split_valid,
    output lane_t               o_split_from,
    output lane_t               o_split_to,

    // Abort
    input logic i_abort,
    input logic i_abort_clear,

    // Faults
    output logic                          o_fault_valid,
    output fault_t                        o_fault,
    input  logic                          i_fault_ready,
    output logic   [FAULT_SRC_DROP_W-1:0] o_fault_drops
);

  // The lanes compare a stamp over two registers from PH_PREP - 2, so the
  // tick they are handed leads by the distance to the sample point plus two
  localparam int unsigned SAMPLE_LEAD = FRAME_CYCLES + PH_SAMPLE - PH_PREP + 2;
  localparam int unsigned SAMPLE_COPIES = TICK_AHEAD - SAMPLE_LEAD;

  if (TICK_AHEAD <= SAMPLE_LEAD) begin : g_sample_lead_check
    $error(
        "bcy_junction: the timebase leads by %0d, the lanes need more than %0d",
        TICK_AHEAD,
        SAMPLE_LEAD
    );
  end

  // bcy_locate posts OUTSIDE_GRID itself, so the flag is not needed here.
  // Only the phase and the flags of the frame time are used.
  logic unused_inputs;
  assign unused_inputs = ^{i_loc_stage_outside, i_time.tick};

  // ==========================================================================
  // Tick of the coming sample point
  // ==========================================================================

  // A copy of the timebase's lead tick, so that a tick load reaches the
  // stamp compare of every lane in the same cycle as the tick itself
  tick_t [SAMPLE_COPIES-1:0] sample_tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < SAMPLE_COPIES; k++) begin
        sample_tick_r[k] <= {32'd0, 32'(TICK_AHEAD - 1 - k)};
      end
    end else begin
      sample_tick_r[0] <= i_tick_ahead;
      for (int k = 1; k < SAMPLE_COPIES; k++) begin
        sample_tick_r[k] <= sample_tick_r[k-1];
      end
    end
  end

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  logic       [         N_LANES-1:0]                    lane_full;
  logic       [         N_LANES-1:0]                    push;
  logic       [         N_LANES-1:0]                    free_idle;
  logic       [         N_LANES-1:0]                    free_hold;
  logic       [         N_LANES-1:0][      N_LANES-1:0] reserve;
  logic       [         N_LANES-1:0]                    reserved;
  junc_mask_t [         N_LANES-1:0]                    own_junc;

  logic       [         N_LANES-1:0]                    fetch_req;
  fetch_req_t [         N_LANES-1:0]                    fetch_info;
  logic       [         N_LANES-1:0]                    fetch_take;
  logic                                                 rd_valid;
  lane_t                                                rd_lane;
  logic                                                 rd_cand;
  logic       [     DESC_WORD_W-1:0]                    rd_word;
  logic       [          WORD_W-1:0]                    rd_data;
  logic                                                 rd_last;

  lane_req_t  [         N_LANES-1:0]                    req;
  logic       [         N_LANES-1:0]                    grant;
  logic       [         N_LANES-1:0]                    drop;
  logic       [         N_LANES-1:0]                    withdraw;
  owner_t     [          N_ELEC-1:0]                    gmap;
  owner_t     [          N_JUNC-1:0]                    gjmap;
  owner_t     [          N_ELEC-1:0]                    view;
  owner_t     [          N_JUNC-1:0]                    jview;
  owner_t     [          N_JUNC-1:0]                    jowner;

  lane_act_t  [         N_LANES-1:0]                    act;
  logic       [         N_LANES-1:0]                    donor_idle;
  logic       [         N_LANES-1:0]                    correct_busy;
  logic       [         N_LANES-1:0]                    stranded;
  logic       [         N_LANES-1:0]                    split_in;
  logic       [         N_LANES-1:0][N_TABLE_BANKS-1:0] bank_ref;
  logic       [         N_LANES-1:0]                    late_start;

  logic       [         N_LANES-1:0]                    lane_fault_valid;
  fault_t     [         N_LANES-1:0]                    lane_fault;
  logic       [         N_LANES-1:0]                    lane_fault_take;
  logic       [         N_LANES-1:0]                    timeout_pend;
  logic       [         N_LANES-1:0]                    timeout_take;
  logic       [FAULT_SRC_DROP_W-1:0]                    timeout_drops;
  logic       [FAULT_SRC_DROP_W-1:0]                    late_drops;
  logic                                                 deadlock_pend;
  logic       [         N_LANES-1:0]                    deadlock_mask;
  logic                                                 deadlock_take;
  logic                                                 late_fault_valid;
  fault_t                                               late_fault;
  logic                                                 late_fault_take;

  // ==========================================================================
  // Command queues
  // ==========================================================================

  assign o_lane_cmd_ready = !lane_full[i_lane_cmd.lane];

  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      push[l] = i_lane_cmd_valid && o_lane_cmd_ready && (i_lane_cmd.lane == LANE_W'(l))
             && !i_abort_clear;
    end
  end

  // ==========================================================================
  // Windows leaving the window buffer
  // ==========================================================================

  // Registered once for all lanes, in the cycle the result file shows it
  win_mark_t mark_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r.valid <= 1'b0;
    end else begin
      mark_r.valid <= i_pend_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    mark_r.channel <= i_pend_channel;
    mark_r.window  <= i_pend_window;
  end

  // ==========================================================================
  // Lane-to-lane signals
  // ==========================================================================

  always_comb begin
    reserved = '0;
    donor_idle = '0;
    split_in = '0;
    o_traj_set_pos = '0;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      reserved = reserved | reserve[l];
      if (act[l].land && act[l].donor_valid) begin
        donor_idle[act[l].donor] = 1'b1;
      end
      if (act[l].settle && act[l].split) begin
        split_in[act[l].partner]       = 1'b1;
        o_traj_set_pos[act[l].partner] = act[l].part_end;
      end
    end
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned k = 0; k < N_JUNC; k++) begin
        own_junc[l][k] = jowner[k].valid && (jowner[k].lane == LANE_W'(l));
      end
    end
  end

  assign o_traj_set_valid = i_time.sample ? split_in : '0;

  // ==========================================================================
  // Trim events
  // ==========================================================================

  // A donor that a merge takes leaves and is cleared like a released lane.
  // A split partner leaves too, because it moves to the part end position.
  always_comb begin
    o_lane_leave  = '0;
    o_lane_clear  = '0;
    o_split_valid = 1'b0;
    o_split_from  = '0;
    o_split_to    = '0;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      if (i_time.sample) begin
        o_lane_leave[l] = act[l].go || act[l].drop_all || donor_idle[l] || split_in[l]
                       || stranded[l];
        o_lane_clear[l] = act[l].drop_all || donor_idle[l];
      end
      if (i_abort_clear) begin
        o_lane_clear[l] = 1'b1;
      end
    end

    // bcy_cam takes one split per sample point, the lowest lane's
    for (int l = N_LANES - 1; l >= 0; l--) begin
      if (i_time.sample && act[l].settle && act[l].split) begin
        o_split_valid = 1'b1;
        o_split_from  = LANE_W'(l);
        o_split_to    = act[l].partner;
      end
    end
  end

  always_comb begin
    o_bank_ref = '0;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      o_bank_ref = o_bank_ref | bank_ref[l];
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    bcy_junction_lane #(
        .LANE(l)
    ) u_lane (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_phase           (i_time.phase),
        .i_sample          (i_time.sample),
        .i_fanout          (i_time.fanout),
        .i_sample_tick     (sample_tick_r[SAMPLE_COPIES-1]),
        .i_bank            (i_bank),
        .i_abort           (i_abort),
        .i_abort_clear     (i_abort_clear),
        .i_push            (push[l]),
        .i_cmd             (i_lane_cmd),
        .o_full            (lane_full[l]),
        .i_free_idle       (free_idle),
        .i_free_hold       (free_hold),
        .i_reserved        (reserved[l]),
        .i_own_junc        (own_junc[l]),
        .o_free_idle       (free_idle[l]),
        .o_free_hold       (free_hold[l]),
        .o_reserve         (reserve[l]),
        .o_fetch_req       (fetch_req[l]),
        .o_fetch           (fetch_info[l]),
        .i_fetch_take      (fetch_take[l]),
        .i_rd_valid        (rd_valid && (rd_lane == LANE_W'(l))),
        .i_rd_cand         (rd_cand),
        .i_rd_word         (rd_word),
        .i_rd_data         (rd_data),
        .i_rd_last         (rd_last),
        .i_traj_stage_sent (o_traj_stage_valid[l]),
        .i_traj_stage_done (i_traj_stage_done[l]),
        .i_loc_stage_sent  (o_loc_stage_valid[l]),
        .i_loc_stage_done  (i_loc_stage_done[l]),
        .i_mark            (mark_r),
        .i_results         (i_results),
        .i_bcast_valid     (i_bcast_valid),
        .i_bcast           (i_bcast),
        .o_req             (req[l]),
        .i_grant           (grant[l]),
        .i_drop            (drop[l]),
        .o_withdraw        (withdraw[l]),
        .i_traj_done       (i_traj_done[l]),
        .i_donor_idle      (donor_idle[l]),
        .i_split_in        (split_in[l]),
        .o_act             (act[l]),
        .o_go_cand         (o_go_cand[l]),
        .o_ctx             (o_lane_ctx[l]),
        .o_state           (o_lane_state[l]),
        .o_bank_ref        (bank_ref[l]),
        .o_late_start      (late_start[l]),
        .i_trim_differs    (i_trim_differs[l]),
        .i_correct_busy    (correct_busy),
        .o_correctable     (o_lane_correctable[l]),
        .o_correcting      (o_lane_correcting[l]),
        .o_correct_busy    (correct_busy[l]),
        .o_correct_step    (o_lane_step[l]),
        .o_correct_done    (o_lane_play_done[l]),
        .o_correct_stranded(stranded[l]),
        .o_fault_valid     (lane_fault_valid[l]),
        .o_fault           (lane_fault[l]),
        .i_fault_take      (lane_fault_take[l])
    );

    assign o_go[l] = act[l].go;
  end

  // ==========================================================================
  // Descriptor fetch
  // ==========================================================================

  bcy_junction_fetch u_fetch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tbl_wr          (i_tbl_wr),
      .i_abort           (i_abort),
      .i_req             (fetch_req),
      .i_req_info        (fetch_info),
      .o_take            (fetch_take),
      .o_rd_valid        (rd_valid),
      .o_rd_lane         (rd_lane),
      .o_rd_cand         (rd_cand),
      .o_rd_word         (rd_word),
      .o_rd_data         (rd_data),
      .o_rd_last         (rd_last),
      .o_traj_stage_valid(o_traj_stage_valid),
      .o_traj_stage_cand (o_traj_stage_cand),
      .o_traj_stage      (o_traj_stage),
      .o_loc_stage_valid (o_loc_stage_valid),
      .o_loc_stage_cand  (o_loc_stage_cand),
      .o_loc_stage_grid  (o_loc_stage_grid),
      .o_loc_stage_pos   (o_loc_stage_pos)
  );

  // ==========================================================================
  // Arbiter and owner maps
  // ==========================================================================

  bcy_junction_arbiter u_arbiter (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_phase          (i_time.phase),
      .i_sample         (i_time.sample),
      .i_abort          (i_abort),
      .i_abort_clear    (i_abort_clear),
      .i_acquire_timeout(i_acquire_timeout),
      .i_req            (req),
      .i_view           (view),
      .i_jview          (jview),
      .o_grant          (grant),
      .o_drop           (drop),
      .o_gmap           (gmap),
      .o_gjmap          (gjmap),
      .o_timeout_pend   (timeout_pend),
      .i_timeout_take   (timeout_take),
      .o_timeout_drops  (timeout_drops),
      .i_withdraw       (withdraw),
      .o_deadlock_pend  (deadlock_pend),
      .o_deadlock_mask  (deadlock_mask),
      .i_deadlock_take  (deadlock_take)
  );

  bcy_junction_owner u_owner (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_phase      (i_time.phase),
      .i_sample     (i_time.sample),
      .i_abort_clear(i_abort_clear),
      .i_act        (act),
      .i_gmap       (gmap),
      .i_gjmap      (gjmap),
      .o_owner      (o_owner),
      .o_jowner     (jowner),
      .o_view       (view),
      .o_jview      (jview)
  );

  // ==========================================================================
  // Late starts
  // ==========================================================================

  localparam int unsigned LATE_COUNT_W = EVENT_COUNT_W;
  localparam int unsigned LATE_SUM_W = $clog2(N_LANES + 1);

  logic [     N_LANES-1:0] late_start_r;
  logic [  LATE_SUM_W-1:0] late_sum;
  logic [  LATE_COUNT_W:0] late_total;
  logic [LATE_COUNT_W-1:0] late_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_start_r <= '0;
    end else begin
      late_start_r <= late_start;
    end
  end

  always_comb begin
    late_sum = '0;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      late_sum = late_sum + LATE_SUM_W'(late_start_r[l]);
    end
  end

  assign late_total = {1'b0, late_count_r} + (LATE_COUNT_W + 1)'(late_sum);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_count_r <= '0;
    end else if (late_total[LATE_COUNT_W]) begin
      late_count_r <= '1;
    end else begin
      late_count_r <= late_total[LATE_COUNT_W-1:0];
    end
  end

  assign o_late_start_count = late_count_r;

  // Late-start faults wait apart from the lane's own fault slot, so they
  // never hold up the lane's next command
  bcy_lane_fault #(
      .CODES(FLT_LATE_START)
  ) u_late_fault (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_post       (late_start_r & {N_LANES{i_late_start_enable}}),
      .o_fault_valid(late_fault_valid),
      .o_fault      (late_fault),
      .i_fault_ready(late_fault_take),
      .o_drops      (late_drops)
  );

  assign o_fault_drops = late_drops + timeout_drops;

  // ==========================================================================
  // Fault port
  // ==========================================================================

  // Deadlock first, then timeouts, then lane faults, lowest lane first, then
  // late starts. Timeouts and late starts that find three of their lane
  // waiting are dropped and counted; the lanes hold their own faults until
  // taken. A lane fault carries its own index, which is the channel for
  // RESULT_LOST.
  logic   fault_valid_r;
  fault_t fault_r;
  logic   fault_load;
  logic   pick_valid;
  fault_t pick;

  assign fault_load = !fault_valid_r || i_fault_ready;

  always_comb begin
    pick_valid      = 1'b0;
    pick            = '{code: FLT_DEADLOCK, index: '0};
    deadlock_take   = 1'b0;
    timeout_take    = '0;
    lane_fault_take = '0;
    late_fault_take = 1'b0;
    if (deadlock_pend) begin
      pick_valid    = 1'b1;
      pick          = '{code: FLT_DEADLOCK, index: FAULT_INDEX_W'(deadlock_mask)};
      deadlock_take = fault_load;
    end else begin
      for (int unsigned l = 0; l < N_LANES; l++) begin
        if (!pick_valid && timeout_pend[l]) begin
          pick_valid      = 1'b1;
          pick            = '{code: FLT_ACQUIRE_TIMEOUT, index: FAULT_INDEX_W'(l)};
          timeout_take[l] = fault_load;
        end
      end
      for (int unsigned l = 0; l < N_LANES; l++) begin
        if (!pick_valid && lane_fault_valid[l]) begin
          pick_valid         = 1'b1;
          pick               = lane_fault[l];
          lane_fault_take[l] = fault_load;
        end
      end
      if (!pick_valid && late_fault_valid) begin
        pick_valid      = 1'b1;
        pick            = late_fault;
        late_fault_take = fault_load;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r <= 1'b0;
      fault_r       <= '{code: FLT_DEADLOCK, index: '0};
    end else if (fault_load) begin
      fault_valid_r <= pick_valid;
      fault_r       <= pick;
    end
  end

  assign o_fault_valid = fault_valid_r;
  assign o_fault       = fault_r;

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

  // A broadcast decision is also in the result file, unless the window
  // issued four after it has taken its entry
  for (genvar c = 0; c < N_DET; c++) begin : g_decision_checks
    property p_decision_written;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_bcast_valid[c] &&
          (i_results[c][i_bcast[c].window[RESULT_SLOT_W-1:0]].window == i_bcast[c].window) |->
          (i_results[c][i_bcast[c].window[RESULT_SLOT_W-1:0]] == i_bcast[c]);
    endproperty
    a_decision_written :
    assert property (p_decision_written);
  end

  localparam int unsigned WARM_W = $clog2(SAMPLE_LEAD + 1);

  logic [WARM_W-1:0] warm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r <= '0;
    end else if (32'(warm_r) < SAMPLE_LEAD) begin
      warm_r <= warm_r + WARM_W'(1);
    end
  end

  // The lanes see the tick that the sample point shows, loaded or counted
  property p_sample_tick;
    @(posedge i_clk) i_rst_n && (32'(warm_r) == SAMPLE_LEAD) && i_time.sample |-> ($past(
        sample_tick_r[SAMPLE_COPIES-1], SAMPLE_LEAD
    ) == i_time.tick);
  endproperty
  a_sample_tick :
  assert property (p_sample_tick);

  property p_fault_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_fault_valid && !i_fault_ready |=> o_fault_valid && $stable(
        o_fault
    );
  endproperty
  a_fault_held :
  assert property (p_fault_held);

  property p_lane_fault_index;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_fault_valid && (o_fault.code != FLT_DEADLOCK) |->
        (o_fault.code == FLT_RESULT_LOST) ? (o_fault.index < FAULT_INDEX_W'(N_DET))
                                          : (o_fault.index < FAULT_INDEX_W'(N_LANES));
  endproperty
  a_lane_fault_index :
  assert property (p_lane_fault_index);

  property p_go_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) (o_go != '0) |-> i_time.sample;
  endproperty
  a_go_at_sample :
  assert property (p_go_at_sample);

  property p_go_not_in_abort;
    @(posedge i_clk) disable iff (!i_rst_n) (o_go != '0) |-> !i_abort;
  endproperty
  a_go_not_in_abort :
  assert property (p_go_not_in_abort);

  property p_owner_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && !$past(
        i_time.sample
    ) && !$past(
        i_abort_clear
    ) |-> $stable(
        o_owner
    );
  endproperty
  a_owner_at_sample :
  assert property (p_owner_at_sample);

  logic reserve_twice;

  always_comb begin
    automatic logic [N_LANES-1:0] seen = '0;
    reserve_twice = 1'b0;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      reserve_twice = reserve_twice || ((seen & reserve[l]) != '0) || reserve[l][l];
      seen          = seen | reserve[l];
    end
  end

  property p_reserved_once;
    @(posedge i_clk) disable iff (!i_rst_n) !reserve_twice;
  endproperty
  a_reserved_once :
  assert property (p_reserved_once);

  property p_no_stage_while_correcting;
    @(posedge i_clk) disable iff (!i_rst_n)
      ((o_traj_stage_valid | o_loc_stage_valid | o_go) & o_lane_correcting) == '0;
  endproperty
  a_no_stage_while_correcting :
  assert property (p_no_stage_while_correcting);

  property p_correct_pulses_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n)
      !i_time.sample |-> (o_lane_step == '0) && (o_lane_play_done == '0) && (o_lane_leave == '0)
        && !o_split_valid;
  endproperty
  a_correct_pulses_at_sample :
  assert property (p_correct_pulses_at_sample);

  property p_correcting_not_correctable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_lane_correcting & o_lane_correctable) == '0;
  endproperty
  a_correcting_not_correctable :
  assert property (p_correcting_not_correctable);

  // A correcting lane is in HOLD and never a merge's donor
  logic [N_LANES-1:0] correct_off_hold;

  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      correct_off_hold[l] = o_lane_correcting[l]
                         && ((o_lane_state[l] != LANE_HOLD) || donor_idle[l]);
    end
  end

  property p_correcting_holds;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort) correct_off_hold == '0;
  endproperty
  a_correcting_holds :
  assert property (p_correcting_holds);

  // A resting lane with T* ahead of T starts its play or leaves, so a window
  // settling on it always ends
  logic [N_LANES-1:0] trim_pending;

  assign trim_pending = (i_time.sample && !i_abort)
                      ? (free_hold & ~o_lane_correcting & i_trim_differs) : '0;

  property p_pending_trim_ends;
    @(posedge i_clk) disable iff (!i_rst_n) (trim_pending & ~(o_lane_step ^ o_lane_leave)) == '0;
  endproperty
  a_pending_trim_ends :
  assert property (p_pending_trim_ends);

  property p_stage_request_queued;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_traj_stage_valid
    );
  endproperty
  a_stage_request_queued :
  assert property (p_stage_request_queued);
`endif

endmodule
