// ============================================================================
// bcy_m32_miter.sv : lane against its decision reset mutant
// ============================================================================

module bcy_m32_miter
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic       [    PHASE_W-1:0]                     i_phase,
    input logic                                             i_sample,
    input logic                                             i_fanout,
    input tick_t                                            i_sample_tick,
    input logic                                             i_bank,
    input logic                                             i_abort,
    input logic                                             i_abort_clear,
    input logic                                             i_push,
    input lane_cmd_t                                        i_cmd,
    input logic       [    N_LANES-1:0]                     i_free_idle,
    input logic       [    N_LANES-1:0]                     i_free_hold,
    input logic                                             i_reserved,
    input junc_mask_t                                       i_own_junc,
    input logic                                             i_fetch_take,
    input logic                                             i_rd_valid,
    input logic                                             i_rd_cand,
    input logic       [DESC_WORD_W-1:0]                     i_rd_word,
    input logic       [     WORD_W-1:0]                     i_rd_data,
    input logic                                             i_rd_last,
    input logic                                             i_traj_stage_sent,
    input logic                                             i_traj_stage_done,
    input logic                                             i_loc_stage_sent,
    input logic                                             i_loc_stage_done,
    input win_mark_t                                        i_mark,
    input result_t    [      N_DET-1:0][N_RESULT_SLOTS-1:0] i_results,
    input logic       [      N_DET-1:0]                     i_bcast_valid,
    input result_t    [      N_DET-1:0]                     i_bcast,
    input logic                                             i_grant,
    input logic                                             i_drop,
    input logic                                             i_traj_done,
    input logic                                             i_donor_idle,
    input logic                                             i_split_in,
    input logic                                             i_trim_differs,
    input logic       [    N_LANES-1:0]                     i_correct_busy,
    input logic                                             i_fault_take
);

  // ==========================================================================
  // Original and mutant lanes
  // ==========================================================================

  typedef struct packed {
    logic                     full;
    logic                     free_idle;
    logic                     free_hold;
    logic [N_LANES-1:0]       reserve;
    logic                     fetch_req;
    fetch_req_t               fetch;
    lane_req_t                req;
    lane_act_t                act;
    logic                     go_cand;
    lane_ctx_t                ctx;
    lane_state_e              state;
    logic [N_TABLE_BANKS-1:0] bank_ref;
    logic                     late_start;
    logic                     correctable;
    logic                     correcting;
    logic                     correct_busy;
    logic                     correct_step;
    logic                     correct_done;
    logic                     correct_stranded;
    logic                     withdraw;
    logic                     fault_valid;
    fault_t                   fault;
  } lane_out_t;

  lane_out_t gold_out;
  lane_out_t gate_out;

  bcy_junction_lane #(
      .LANE(LANE)
  ) gold (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_phase           (i_phase),
      .i_sample          (i_sample),
      .i_fanout          (i_fanout),
      .i_sample_tick     (i_sample_tick),
      .i_bank            (i_bank),
      .i_abort           (i_abort),
      .i_abort_clear     (i_abort_clear),
      .i_push            (i_push),
      .i_cmd             (i_cmd),
      .o_full            (gold_out.full),
      .i_free_idle       (i_free_idle),
      .i_free_hold       (i_free_hold),
      .i_reserved        (i_reserved),
      .i_own_junc        (i_own_junc),
      .o_free_idle       (gold_out.free_idle),
      .o_free_hold       (gold_out.free_hold),
      .o_reserve         (gold_out.reserve),
      .o_fetch_req       (gold_out.fetch_req),
      .o_fetch           (gold_out.fetch),
      .i_fetch_take      (i_fetch_take),
      .i_rd_valid        (i_rd_valid),
      .i_rd_cand         (i_rd_cand),
      .i_rd_word         (i_rd_word),
      .i_rd_data         (i_rd_data),
      .i_rd_last         (i_rd_last),
      .i_traj_stage_sent (i_traj_stage_sent),
      .i_traj_stage_done (i_traj_stage_done),
      .i_loc_stage_sent  (i_loc_stage_sent),
      .i_loc_stage_done  (i_loc_stage_done),
      .i_mark            (i_mark),
      .i_results         (i_results),
      .i_bcast_valid     (i_bcast_valid),
      .i_bcast           (i_bcast),
      .o_req             (gold_out.req),
      .i_grant           (i_grant),
      .i_drop            (i_drop),
      .i_traj_done       (i_traj_done),
      .i_donor_idle      (i_donor_idle),
      .i_split_in        (i_split_in),
      .o_act             (gold_out.act),
      .o_go_cand         (gold_out.go_cand),
      .o_ctx             (gold_out.ctx),
      .o_state           (gold_out.state),
      .o_bank_ref        (gold_out.bank_ref),
      .o_late_start      (gold_out.late_start),
      .i_trim_differs    (i_trim_differs),
      .i_correct_busy    (i_correct_busy),
      .o_correctable     (gold_out.correctable),
      .o_correcting      (gold_out.correcting),
      .o_correct_busy    (gold_out.correct_busy),
      .o_correct_step    (gold_out.correct_step),
      .o_correct_done    (gold_out.correct_done),
      .o_correct_stranded(gold_out.correct_stranded),
      .o_withdraw        (gold_out.withdraw),
      .o_fault_valid     (gold_out.fault_valid),
      .o_fault           (gold_out.fault),
      .i_fault_take      (i_fault_take)
  );

  bcy_junction_lane_m32 #(
      .LANE(LANE)
  ) gate (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_phase           (i_phase),
      .i_sample          (i_sample),
      .i_fanout          (i_fanout),
      .i_sample_tick     (i_sample_tick),
      .i_bank            (i_bank),
      .i_abort           (i_abort),
      .i_abort_clear     (i_abort_clear),
      .i_push            (i_push),
      .i_cmd             (i_cmd),
      .o_full            (gate_out.full),
      .i_free_idle       (i_free_idle),
      .i_free_hold       (i_free_hold),
      .i_reserved        (i_reserved),
      .i_own_junc        (i_own_junc),
      .o_free_idle       (gate_out.free_idle),
      .o_free_hold       (gate_out.free_hold),
      .o_reserve         (gate_out.reserve),
      .o_fetch_req       (gate_out.fetch_req),
      .o_fetch           (gate_out.fetch),
      .i_fetch_take      (i_fetch_take),
      .i_rd_valid        (i_rd_valid),
      .i_rd_cand         (i_rd_cand),
      .i_rd_word         (i_rd_word),
      .i_rd_data         (i_rd_data),
      .i_rd_last         (i_rd_last),
      .i_traj_stage_sent (i_traj_stage_sent),
      .i_traj_stage_done (i_traj_stage_done),
      .i_loc_stage_sent  (i_loc_stage_sent),
      .i_loc_stage_done  (i_loc_stage_done),
      .i_mark            (i_mark),
      .i_results         (i_results),
      .i_bcast_valid     (i_bcast_valid),
      .i_bcast           (i_bcast),
      .o_req             (gate_out.req),
      .i_grant           (i_grant),
      .i_drop            (i_drop),
      .i_traj_done       (i_traj_done),
      .i_donor_idle      (i_donor_idle),
      .i_split_in        (i_split_in),
      .o_act             (gate_out.act),
      .o_go_cand         (gate_out.go_cand),
      .o_ctx             (gate_out.ctx),
      .o_state           (gate_out.state),
      .o_bank_ref        (gate_out.bank_ref),
      .o_late_start      (gate_out.late_start),
      .i_trim_differs    (i_trim_differs),
      .i_correct_busy    (i_correct_busy),
      .o_correctable     (gate_out.correctable),
      .o_correcting      (gate_out.correcting),
      .o_correct_busy    (gate_out.correct_busy),
      .o_correct_step    (gate_out.correct_step),
      .o_correct_done    (gate_out.correct_done),
      .o_correct_stranded(gate_out.correct_stranded),
      .o_withdraw        (gate_out.withdraw),
      .o_fault_valid     (gate_out.fault_valid),
      .o_fault           (gate_out.fault),
      .i_fault_take      (i_fault_take)
  );

  // ==========================================================================
  // Register state
  // ==========================================================================

  // Every register of the lane and its submodules but dec_cand_r
  `define M32_STATE(lane) { \
      lane.state_r, lane.cmd_r, lane.bank_r, lane.fetch_taken_r, lane.tag_r, \
      lane.granted_r, lane.land_r, lane.landed_r, lane.dec_valid_r, \
      lane.go_base_r, lane.rel_base_r, lane.late_base_r, lane.traj_out_r, \
      lane.loc_out_r, lane.cand_kind_r, lane.cand_win_r, lane.cand_junc_r, \
      lane.cand_stride_r, lane.cand_rows_r, lane.jdrop_r, lane.part_r, \
      lane.part_end_r, lane.fault_valid_r, lane.fault_r, lane.jump_count_r, \
      lane.jump_wait_r, lane.jump_busy_r, \
      lane.u_play.play_r, lane.u_play.act_kind_r, lane.u_play.act_part_r, \
      lane.u_play.act_part_end_r, lane.u_play.act_partner_r, \
      lane.u_play.last_pass_r, lane.u_play.idle_r, lane.u_play.eval_r, \
      lane.u_play.ctx_bank_r, lane.u_play.ctx_win_lo_r, lane.u_play.ctx_stride_r, \
      lane.u_play.ctx_rows_r, \
      lane.u_correct.bank_seen_r, lane.u_correct.staged_current_r, \
      lane.u_correct.play_current_r, lane.u_correct.correcting_r, \
      lane.u_correct.settle_r, \
      lane.u_queue.queue_r, lane.u_queue.count_r, \
      lane.u_stamp.ts_hi_lt_r, lane.u_stamp.ts_hi_eq_r, lane.u_stamp.ts_lo_le_r, \
      lane.u_stamp.ts_ok_r, lane.u_stamp.ts_age_r, lane.u_stamp.late_lo_r, \
      lane.u_stamp.late_hi_r, lane.u_stamp.late_lo_pass_r, \
      lane.u_stamp.late_hi_lt_r, lane.u_stamp.late_hi_eq_r, \
      lane.u_stamp.late_lo_le_r, lane.u_stamp.late_r, lane.u_arm.level_r}

  logic state_same;

  assign state_same = (`M32_STATE(gold) == `M32_STATE(gate));

  // ==========================================================================
  // Start from reset
  // ==========================================================================

  // The copies start from the same state, whatever it is, and reset is
  // applied in the first cycle. Reset and abort clear are free after that.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (state_same);
      assume (gold.dec_cand_r == gate.dec_cand_r);
    end
  end

  // ==========================================================================
  // Equivalence
  // ==========================================================================

  // The candidate pick is read only with a start, so it is compared only
  // then. Every reader (the owner maps, the trajectory and locate lanes)
  // takes it with o_act.go of the same lane.
  lane_out_t gold_seen;
  lane_out_t gate_seen;

  always_comb begin
    gold_seen = gold_out;
    gate_seen = gate_out;
    if (!gold_out.act.go) begin
      gold_seen.go_cand      = 1'b0;
      gold_seen.act.go_win   = '0;
      gold_seen.act.go_jdrop = '0;
      gate_seen.go_cand      = 1'b0;
      gate_seen.act.go_win   = '0;
      gate_seen.act.go_jdrop = '0;
    end
  end

  always_comb begin
    if (!init_r) begin
      a_outputs : assert (gold_seen == gate_seen);
      a_state : assert (state_same);
      if (gold.dec_valid_r) begin
        a_decision : assert (gold.dec_cand_r == gate.dec_cand_r);
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  // An armed start of the second candidate, and the lane ports differing
  // while an arm waits for its decision
  always_comb begin
    if (!init_r) begin
      c_armed_start : cover (gold_out.act.go && gold_out.go_cand);
      c_port_differs : cover (gold_out.go_cand != gate_out.go_cand);
    end
  end

  `undef M32_STATE

endmodule
