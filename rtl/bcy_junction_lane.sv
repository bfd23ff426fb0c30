// ============================================================================
// bcy_junction_lane.sv : one lane's queue, staging and start control
// ============================================================================

module bcy_junction_lane
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic  [PHASE_W-1:0] i_phase,
    input logic                i_sample,
    input logic                i_fanout,
    input tick_t               i_sample_tick,
    input logic                i_bank,
    input logic                i_abort,
    input logic                i_abort_clear,

    // Command queue
    input  logic      i_push,
    input  lane_cmd_t i_cmd,
    output logic      o_full,

    // Checks against the other lanes
    input  logic       [N_LANES-1:0] i_free_idle,
    input  logic       [N_LANES-1:0] i_free_hold,
    input  logic                     i_reserved,
    input  junc_mask_t               i_own_junc,
    output logic                     o_free_idle,
    output logic                     o_free_hold,
    output logic       [N_LANES-1:0] o_reserve,

    // Descriptor fetch and staging
    output logic                         o_fetch_req,
    output fetch_req_t                   o_fetch,
    input  logic                         i_fetch_take,
    input  logic                         i_rd_valid,
    input  logic                         i_rd_cand,
    input  logic       [DESC_WORD_W-1:0] i_rd_word,
    input  logic       [     WORD_W-1:0] i_rd_data,
    input  logic                         i_rd_last,
    input  logic                         i_traj_stage_sent,
    input  logic                         i_traj_stage_done,
    input  logic                         i_loc_stage_sent,
    input  logic                         i_loc_stage_done,

    // Readout decisions
    input win_mark_t                                 i_mark,
    input result_t   [N_DET-1:0][N_RESULT_SLOTS-1:0] i_results,
    input logic      [N_DET-1:0]                     i_bcast_valid,
    input result_t   [N_DET-1:0]                     i_bcast,

    // Arbiter
    output lane_req_t o_req,
    input  logic      i_grant,
    input  logic      i_drop,
    output logic      o_withdraw,

    // Frame boundary
    input  logic                            i_traj_done,
    input  logic                            i_donor_idle,
    input  logic                            i_split_in,
    output lane_act_t                       o_act,
    output logic                            o_go_cand,
    output lane_ctx_t                       o_ctx,
    output lane_state_e                     o_state,
    output logic        [N_TABLE_BANKS-1:0] o_bank_ref,
    output logic                            o_late_start,

    // Correction play
    input  logic               i_trim_differs,
    input  logic [N_LANES-1:0] i_correct_busy,
    output logic               o_correctable,
    output logic               o_correcting,
    output logic               o_correct_busy,
    output logic               o_correct_step,
    output logic               o_correct_done,
    output logic               o_correct_stranded,

    // Faults
    output logic   o_fault_valid,
    output fault_t o_fault,
    input  logic   i_fault_take
);

  localparam int unsigned OCC_W = 2;
  localparam int unsigned N_CANDS = 2;
  localparam lane_t SELF = LANE_W'(LANE);

  typedef enum logic [2:0] {
    CMD_EMPTY,
    CMD_FETCH,
    CMD_CHECK,
    CMD_STAGE,
    CMD_RELEASE
  } cmd_state_e;

  logic sample;
  logic prep;

  assign sample = i_sample;
  assign prep   = (i_phase == PHASE_W'(PH_PREP));

  // ==========================================================================
  // Command queue
  // ==========================================================================

  lane_op_e  queue_op;
  lane_cmd_t queue_head_next;
  logic      queue_empty;
  logic      pop;

  bcy_junction_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort_clear(i_abort_clear),
      .i_mark       (i_mark),
      .i_push       (i_push),
      .i_cmd        (i_cmd),
      .i_pop        (pop),
      .o_full       (o_full),
      .o_empty      (queue_empty),
      .o_head_op    (queue_op),
      .o_head_next  (queue_head_next)
  );

  // ==========================================================================
  // State
  // ==========================================================================

  cmd_state_e                                       state_r;
  lane_cmd_t                                        cmd_r;
  logic                                             bank_r;
  logic                                             fetch_taken_r;
  logic                                             tag_r;
  logic                                             granted_r;
  logic                                             land_r;
  logic                                             landed_r;
  logic                                             dec_valid_r;
  logic                                             dec_cand_r;
  logic                                             go_base_r;
  logic                                             rel_base_r;
  logic                                             late_base_r;
  logic       [  OCC_W-1:0]                         traj_out_r;
  logic       [  OCC_W-1:0]                         loc_out_r;

  prim_kind_e [N_CANDS-1:0]                         cand_kind_r;
  span_t      [N_CANDS-1:0]                         cand_win_r;
  junc_mask_t [N_CANDS-1:0]                         cand_junc_r;
  logic       [N_CANDS-1:0][    ROW_W:0]            cand_stride_r;
  logic       [N_CANDS-1:0][N_PIPES-1:0][ROW_W-1:0] cand_rows_r;
  junc_mask_t [N_CANDS-1:0]                         jdrop_r;
  span_t                                            part_r;
  pos_t                                             part_end_r;

  logic                                             fault_valid_r;
  fault_t                                           fault_r;

  logic                                             armed;
  logic                                             staged;
  logic                                             jump_wait_r;
  logic                                             jump_busy_r;

  logic                                             playing;
  logic                                             settled;
  logic                                             settle_last;
  prim_kind_e                                       play_kind;
  logic                                             idle;
  logic                                             last_pass;
  span_t                                            play_part;
  pos_t                                             play_part_end;
  lane_t                                            play_partner;

  // The lane field of a command only steers it to this queue
  logic                                             unused_cmd_lane;
  assign unused_cmd_lane = ^cmd_r.lane;

  assign armed = (cmd_r.op == LCMD_ARM);
  assign staged = (traj_out_r == '0) && (loc_out_r == '0);

  // ==========================================================================
  // Start and late compares
  // ==========================================================================

  logic ts_due;
  logic late;

  bcy_junction_stamp u_stamp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (pop),
      .i_time_stamp (cmd_r.time_stamp),
      .i_sample_tick(i_sample_tick),
      .o_due        (ts_due),
      .o_late       (late)
  );

  // ==========================================================================
  // Arm decision
  // ==========================================================================

  logic    watch;
  logic    decide;
  logic    no_decision;
  logic    lost;
  result_e known_result;

  assign watch = (state_r == CMD_STAGE) && armed && !dec_valid_r;

  bcy_junction_arm u_arm (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ref        (cmd_r.arm),
      .i_watch      (watch),
      .i_check      ((state_r == CMD_CHECK) && armed),
      .i_held       (((state_r == CMD_CHECK) || (state_r == CMD_STAGE)) && armed),
      .i_results    (i_results),
      .i_bcast_valid(i_bcast_valid),
      .i_bcast      (i_bcast),
      .o_decide     (decide),
      .o_no_decision(no_decision),
      .o_lost       (lost),
      .o_result     (known_result)
  );

  // ==========================================================================
  // Pop and legality checks
  // ==========================================================================

  logic       refuse_pop;
  logic       legal;
  logic       check_fail;
  junc_mask_t appr_junc0;
  junc_mask_t appr_junc1;
  junc_mask_t req_junc;

  logic       correct_busy;
  logic       merge_wait;

  assign pop = (state_r == CMD_EMPTY) && !queue_empty && !i_abort && !i_abort_clear
            && !fault_valid_r && !correct_busy;
  assign refuse_pop = i_reserved || (queue_op > LCMD_MERGE);

  function automatic logic move_legal(prim_kind_e kind, junc_mask_t junc, junc_mask_t own,
                                      logic after_pass);
    case (kind)
      KIND_LINEAR, KIND_APPROACH: move_legal = 1'b1;
      KIND_PASS: move_legal = ((junc & ~own) == '0);
      KIND_EXIT: move_legal = after_pass;
      default: move_legal = 1'b0;
    endcase
  endfunction

  always_comb begin
    case (cmd_r.op)
      LCMD_START: begin
        legal = move_legal(cand_kind_r[0], cand_junc_r[0], i_own_junc, last_pass);
      end
      LCMD_ARM: begin
        legal = move_legal(cand_kind_r[0], cand_junc_r[0], i_own_junc, last_pass) &&
            move_legal(cand_kind_r[1], cand_junc_r[1], i_own_junc, last_pass);
      end
      LCMD_SPLIT: begin
        legal = (cand_kind_r[0] == KIND_SPLIT) && (cmd_r.partner != SELF)
             && i_free_idle[cmd_r.partner];
      end
      LCMD_MERGE: begin
        legal = (cand_kind_r[0] == KIND_MERGE) && (cmd_r.partner != SELF)
             && i_free_hold[cmd_r.partner];
      end
      default: legal = 1'b0;
    endcase
  end

  // A merge holds its check while the donor plays a correction
  assign merge_wait = (cmd_r.op == LCMD_MERGE) && i_correct_busy[cmd_r.partner];
  assign check_fail = (state_r == CMD_CHECK) && !merge_wait && !legal;
  assign appr_junc0 = (cand_kind_r[0] == KIND_APPROACH) ? cand_junc_r[0] : '0;
  assign appr_junc1 = (cand_kind_r[1] == KIND_APPROACH) ? cand_junc_r[1] : '0;
  assign req_junc   = appr_junc0 | (armed ? appr_junc1 : '0);

  // ==========================================================================
  // Start and release at the sample point
  // ==========================================================================

  logic go;
  logic go_cand;
  logic release_now;
  logic go_base_nxt;
  logic rel_base_nxt;

  assign go_base_nxt  = (state_r == CMD_STAGE) && staged && !jump_wait_r && granted_r && ts_due
                     && settled && !i_abort;
  assign rel_base_nxt = (state_r == CMD_RELEASE) && ts_due && settled && !i_abort;

  assign go = sample && go_base_r && (state_r == CMD_STAGE) && (!armed || dec_valid_r);
  assign go_cand = armed && dec_cand_r;
  assign release_now = rel_base_r && (state_r == CMD_RELEASE);
  assign o_late_start = go && !armed && late_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_abort_clear || sample) begin
      go_base_r   <= 1'b0;
      rel_base_r  <= 1'b0;
      late_base_r <= 1'b0;
    end else if (prep) begin
      go_base_r   <= go_base_nxt;
      rel_base_r  <= rel_base_nxt;
      late_base_r <= late;
    end
  end

  // ==========================================================================
  // Staged command
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_clear) begin
      state_r       <= CMD_EMPTY;
      fetch_taken_r <= 1'b0;
      tag_r         <= 1'b0;
      granted_r     <= 1'b0;
      land_r        <= 1'b0;
      landed_r      <= 1'b0;
      dec_valid_r   <= 1'b0;
      dec_cand_r    <= 1'b0;
    end else if (i_abort) begin
      state_r       <= CMD_EMPTY;
      fetch_taken_r <= 1'b0;
      granted_r     <= 1'b0;
      land_r        <= 1'b0;
      landed_r      <= 1'b0;
      dec_valid_r   <= 1'b0;
    end else begin
      if (sample) begin
        land_r <= 1'b0;
        if (land_r) begin
          landed_r <= 1'b1;
        end
      end

      // A pop comes only in CMD_EMPTY. Its clears stay out of the state case,
      // where they would leave the equivalence reference an x.
      if (pop) begin
        fetch_taken_r <= 1'b0;
        granted_r     <= 1'b0;
        landed_r      <= 1'b0;
        dec_valid_r   <= 1'b0;
      end

      case (state_r)
        CMD_EMPTY: begin
          if (pop) begin
            if (refuse_pop) begin
              state_r <= CMD_EMPTY;
            end else if (queue_op == LCMD_RELEASE) begin
              state_r <= CMD_RELEASE;
            end else begin
              state_r <= CMD_FETCH;
            end
          end
        end

        CMD_FETCH: begin
          if (i_fetch_take) begin
            fetch_taken_r <= 1'b1;
          end
          if (i_rd_valid && i_rd_last) begin
            state_r <= CMD_CHECK;
          end
        end

        CMD_CHECK: begin
          if (merge_wait) begin
            state_r <= CMD_CHECK;
          end else if (legal && !lost) begin
            state_r <= CMD_STAGE;
            tag_r   <= !tag_r;
          end else begin
            state_r <= CMD_EMPTY;
          end
        end

        CMD_STAGE: begin
          if (go) begin
            state_r     <= CMD_EMPTY;
            granted_r   <= 1'b0;
            dec_valid_r <= 1'b0;
          end else if (i_drop || no_decision || lost) begin
            state_r <= CMD_EMPTY;
            land_r  <= 1'b0;
          end else begin
            if (i_grant && !granted_r) begin
              granted_r <= 1'b1;
              land_r    <= 1'b1;
            end
            if (decide) begin
              dec_valid_r <= 1'b1;
              dec_cand_r  <= (known_result == RES_DARK);
            end
          end
        end

        CMD_RELEASE: begin
          if (release_now && sample) begin
            state_r <= CMD_EMPTY;
          end
        end

        default: state_r <= CMD_EMPTY;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r  <= '0;
      bank_r <= 1'b0;
    end else if (pop) begin
      cmd_r  <= queue_head_next;
      bank_r <= i_bank;
    end else begin
      cmd_r <= follow_arm(cmd_r, i_mark);
    end
  end

  // ==========================================================================
  // Descriptor fields
  // ==========================================================================

  // Each word is placed in an otherwise empty descriptor to pick its fields
  // by name, so most bits of these are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t rd_desc_grid;
  desc_t rd_desc_rows;
  desc_t rd_desc_split;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  rd_here;

  assign rd_here       = i_rd_valid && (state_r == CMD_FETCH);
  assign rd_desc_grid  = desc_t'(DESC_BITS'(i_rd_data) << (WORD_W * WORD_GRID));
  assign rd_desc_rows  = desc_t'(DESC_BITS'(i_rd_data) << (WORD_W * WORD_ROWS));
  assign rd_desc_split = desc_t'(DESC_BITS'(i_rd_data) << (WORD_W * WORD_SPLIT));

  always_ff @(posedge i_clk) begin
    if (rd_here && (i_rd_word == WORD_GRID)) begin
      cand_kind_r[i_rd_cand]   <= rd_desc_grid.kind;
      cand_win_r[i_rd_cand]    <= '{lo: rd_desc_grid.win_lo, hi: rd_desc_grid.win_hi};
      cand_junc_r[i_rd_cand]   <= rd_desc_grid.junctions;
      cand_stride_r[i_rd_cand] <= {1'b0, rd_desc_grid.segments} + (ROW_W + 1)'(1);
    end
    if (rd_here && (i_rd_word == WORD_ROWS)) begin
      for (int unsigned p = 0; p < N_PIPES; p++) begin
        cand_rows_r[i_rd_cand][p] <= rd_desc_rows.row_base[p][ROW_W-1:0];
      end
    end
    if (rd_here && (i_rd_word == WORD_SPLIT)) begin
      part_r     <= '{lo: rd_desc_split.part_lo, hi: rd_desc_split.part_hi};
      part_end_r <= rd_desc_split.part_end;
    end
  end

  // Junctions that only the candidate not taken would have brought in
  always_ff @(posedge i_clk) begin
    if (state_r == CMD_CHECK) begin
      jdrop_r[0] <= req_junc & ~i_own_junc & ~appr_junc0;
      jdrop_r[1] <= req_junc & ~i_own_junc & ~appr_junc1;
    end
  end

  // ==========================================================================
  // Stage requests in flight
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_clear) begin
      traj_out_r <= '0;
      loc_out_r  <= '0;
    end else begin
      traj_out_r <= traj_out_r + OCC_W'(i_traj_stage_sent)
                  - OCC_W'(i_traj_stage_done && (traj_out_r != '0));
      loc_out_r  <= loc_out_r + OCC_W'(i_loc_stage_sent)
                  - OCC_W'(i_loc_stage_done && (loc_out_r != '0));
    end
  end

  // ==========================================================================
  // First jump staging at r > 1
  // ==========================================================================

  // The timer holds the start decision until the PH_PREP of tick E + 15 + D
  // and the next descriptor request one tick longer, even when bcy_traj is
  // done earlier. Both flags are registered to keep the count off the
  // PH_PREP decision.
  logic [JUMP_COUNT_W-1:0] jump_count_r;
  logic                    jump_load;
  logic [JUMP_COUNT_W-1:0] jump_start;

  assign jump_load = i_rd_valid && i_rd_last && (state_r == CMD_FETCH) && (cmd_r.rate != '0);
  assign jump_start = armed ? JUMP_COUNT_W'(JUMP_WAIT_BASE + STAGE_JUMP_TICKS_ARM - 1)
                            : JUMP_COUNT_W'(JUMP_WAIT_BASE + STAGE_JUMP_TICKS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_clear) begin
      jump_count_r <= '0;
      jump_wait_r  <= 1'b0;
      jump_busy_r  <= 1'b0;
    end else begin
      if (jump_load) begin
        jump_count_r <= jump_start;
      end else if (jump_count_r != '0) begin
        jump_count_r <= jump_count_r - JUMP_COUNT_W'(1);
      end
      jump_wait_r <= jump_load || (jump_count_r > JUMP_COUNT_W'(1));
      jump_busy_r <= jump_wait_r;
    end
  end

  assign o_fetch_req = (state_r == CMD_FETCH) && !fetch_taken_r && staged && !jump_wait_r
                    && !jump_busy_r && !i_abort;

  always_comb begin
    o_fetch.bank  = bank_r;
    o_fetch.desc0 = cmd_r.desc_a;
    o_fetch.desc1 = cmd_r.desc_b;
    o_fetch.two   = armed;
    o_fetch.split = (cmd_r.op == LCMD_SPLIT);
    o_fetch.rate  = cmd_r.rate;
  end

  // ==========================================================================
  // Correction play
  // ==========================================================================

  logic correct_eval;

  bcy_junction_correct u_correct (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sample      (sample),
      .i_bank        (i_bank),
      .i_abort       (i_abort),
      .i_abort_clear (i_abort_clear),
      .i_stage       (pop && !refuse_pop && (queue_op != LCMD_RELEASE)),
      .i_go          (go),
      .i_idle        (idle),
      .i_rest        (o_free_hold),
      .i_trim_differs(i_trim_differs),
      .o_correctable (o_correctable),
      .o_correcting  (o_correcting),
      .o_busy        (correct_busy),
      .o_step        (o_correct_step),
      .o_play_done   (o_correct_done),
      .o_stranded    (o_correct_stranded),
      .o_eval        (correct_eval)
  );

  assign o_correct_busy = correct_busy;

  // ==========================================================================
  // Playing primitive and frame context
  // ==========================================================================

  bcy_junction_play u_play (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sample     (sample),
      .i_abort      (i_abort),
      .i_abort_clear(i_abort_clear),
      .i_go         (go),
      .i_release    (release_now),
      .i_go_kind    (cand_kind_r[go_cand]),
      .i_go_win_lo  (cand_win_r[go_cand].lo),
      .i_go_stride  (cand_stride_r[go_cand]),
      .i_go_rows    (cand_rows_r[go_cand]),
      .i_go_bank    (bank_r),
      .i_go_part    (part_r),
      .i_go_part_end(part_end_r),
      .i_go_partner (cmd_r.partner),
      .i_traj_done  (i_traj_done),
      .i_donor_idle (i_donor_idle),
      .i_split_in   (i_split_in),
      .i_correct    (correct_eval),
      .o_playing    (playing),
      .o_settled    (settled),
      .o_settle_last(settle_last),
      .o_kind       (play_kind),
      .o_idle       (idle),
      .o_last_pass  (last_pass),
      .o_part       (play_part),
      .o_part_end   (play_part_end),
      .o_partner    (play_partner),
      .o_ctx        (o_ctx),
      .o_state      (o_state)
  );

  assign o_go_cand = go_cand;

  // ==========================================================================
  // Boundary actions
  // ==========================================================================

  always_comb begin
    o_act.go          = go;
    o_act.go_win      = cand_win_r[go_cand];
    o_act.go_jdrop    = jdrop_r[go_cand];
    o_act.drop_all    = release_now;
    o_act.settle      = settle_last;
    o_act.split       = (play_kind == KIND_SPLIT);
    o_act.exit        = (play_kind == KIND_EXIT);
    o_act.part        = play_part;
    o_act.partner     = play_partner;
    o_act.part_end    = play_part_end;
    o_act.land        = land_r;
    o_act.donor_valid = (state_r == CMD_STAGE) && (cmd_r.op == LCMD_MERGE);
    o_act.donor       = cmd_r.partner;
  end

  // ==========================================================================
  // Request to the arbiter
  // ==========================================================================

  always_comb begin
    o_req.valid       = (state_r == CMD_STAGE) && !granted_r && !i_abort;
    o_req.tag         = tag_r;
    o_req.eligible    = settled;
    o_req.win0        = cand_win_r[0];
    o_req.two         = armed;
    o_req.win1        = cand_win_r[1];
    o_req.junc        = req_junc;
    o_req.donor_valid = (cmd_r.op == LCMD_MERGE);
    o_req.donor       = cmd_r.partner;
  end

  // A disarm in the tick of a drop wins over the drop
  assign o_withdraw = (state_r == CMD_STAGE) && (no_decision || lost);

  // ==========================================================================
  // Reservations and status seen by other lanes
  // ==========================================================================

  logic quiet;

  always_comb begin
    o_reserve = '0;
    if ((state_r == CMD_STAGE) && (cmd_r.op == LCMD_SPLIT)) begin
      o_reserve[cmd_r.partner] = 1'b1;
    end
    if ((state_r == CMD_STAGE) && (cmd_r.op == LCMD_MERGE) && !landed_r) begin
      o_reserve[cmd_r.partner] = 1'b1;
    end
    if (playing && (play_kind == KIND_SPLIT)) begin
      o_reserve[play_partner] = 1'b1;
    end
  end

  assign quiet = (state_r == CMD_EMPTY) && queue_empty && !playing && !i_reserved && !i_abort;
  assign o_free_idle = quiet && idle;
  assign o_free_hold = quiet && !idle;

  // Frozen lanes give up their references in the fan-out cycle of the abort,
  // so a swap that waits for them applies at the abort's own sample point
  always_comb begin
    o_bank_ref = '0;
    if ((state_r == CMD_FETCH) || (state_r == CMD_CHECK) || (state_r == CMD_STAGE)) begin
      o_bank_ref[bank_r] = 1'b1;
    end
    if (playing || o_correcting) begin
      o_bank_ref[o_ctx.bank] = 1'b1;
    end
    if (i_abort) begin
      o_bank_ref = '0;
    end
  end

  // ==========================================================================
  // Faults
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r <= 1'b0;
      fault_r       <= '{code: FLT_ILLEGAL_LANE, index: FAULT_INDEX_W'(LANE)};
    end else if (pop && refuse_pop) begin
      fault_valid_r <= 1'b1;
      fault_r       <= '{code: FLT_ILLEGAL_LANE, index: FAULT_INDEX_W'(LANE)};
    end else if (check_fail && !i_abort && !i_abort_clear) begin
      fault_valid_r <= 1'b1;
      fault_r       <= '{code: FLT_ILLEGAL_LANE, index: FAULT_INDEX_W'(LANE)};
    end else if (lost && !i_abort && !i_abort_clear) begin
      fault_valid_r <= 1'b1;
      fault_r       <= '{code: FLT_RESULT_LOST, index: FAULT_INDEX_W'(cmd_r.arm.channel)};
    end else if (no_decision && !go && !i_abort && !i_abort_clear) begin
      fault_valid_r <= 1'b1;
      fault_r       <= '{code: FLT_ARM_NO_DECISION, index: FAULT_INDEX_W'(LANE)};
    end else if (i_fault_take) begin
      fault_valid_r <= 1'b0;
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

  property p_go_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) go |-> sample;
  endproperty
  a_go_at_sample :
  assert property (p_go_at_sample);

  // The late flag is valid four cycles after the command is loaded and is
  // taken in PH_PREP, two cycles before the start
  property p_late_settled;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && pop |=> !go [* 6];
  endproperty
  a_late_settled :
  assert property (p_late_settled);

  property p_go_staged_granted;
    @(posedge i_clk) disable iff (!i_rst_n) go |-> (staged && granted_r && settled);
  endproperty
  a_go_staged_granted :
  assert property (p_go_staged_granted);

  property p_traj_done_paired;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort_clear)
      i_traj_stage_done |-> (traj_out_r != '0);
  endproperty
  a_traj_done_paired :
  assert property (p_traj_done_paired);

  property p_loc_done_paired;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort_clear) i_loc_stage_done |-> (loc_out_r != '0);
  endproperty
  a_loc_done_paired :
  assert property (p_loc_done_paired);

  property p_stage_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
      (traj_out_r <= OCC_W'(N_CANDS)) && (loc_out_r <= OCC_W'(N_CANDS));
  endproperty
  a_stage_bounded :
  assert property (p_stage_bounded);

  property p_fetch_when_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) i_fetch_take |-> o_fetch_req;
  endproperty
  a_fetch_when_quiet :
  assert property (p_fetch_when_quiet);

  property p_traj_done_in_fanout;
    @(posedge i_clk) disable iff (!i_rst_n) i_traj_done |-> i_fanout;
  endproperty
  a_traj_done_in_fanout :
  assert property (p_traj_done_in_fanout);

  // A lost decision drops the arm with the channel as the index
  property p_lost_dropped;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_fault_valid && (o_fault.code == FLT_RESULT_LOST) |->
        armed && (o_fault.index == FAULT_INDEX_W'(cmd_r.arm.channel)) && (state_r == CMD_EMPTY)
        && !o_req.valid;
  endproperty
  a_lost_dropped :
  assert property (p_lost_dropped);

  // A lost arm never requests and posts its loss at the check, unless it is
  // refused there
  property p_lost_arm_at_check;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (state_r == CMD_CHECK) && armed && cmd_r.arm.lost && legal && !i_abort
      && !i_abort_clear
        |=> o_fault_valid && (o_fault.code == FLT_RESULT_LOST) && (state_r == CMD_EMPTY);
  endproperty
  a_lost_arm_at_check :
  assert property (p_lost_arm_at_check);

  // An arm that loses its window while it waits leaves in the next cycle
  property p_lost_arm_leaves;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && watch && cmd_r.arm.lost && !i_abort && !i_abort_clear |=> (state_r == CMD_EMPTY);
  endproperty
  a_lost_arm_leaves :
  assert property (p_lost_arm_leaves);

  // The entry is looked up a cycle late, so the check needs a settled window
  property p_check_entry_current;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && (state_r == CMD_CHECK) |-> $stable(
        {cmd_r.arm.channel, cmd_r.arm.window}
    );
  endproperty
  a_check_entry_current :
  assert property (p_check_entry_current);

  // Ticks since the last descriptor word of the latest fetched command
  // reached the lane, and how that command plays
  localparam int unsigned SINCE_W = 8;

  logic [SINCE_W-1:0] since_last_r;
  logic               last_fast_r;
  logic               last_arm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_clear) begin
      since_last_r <= '1;
      last_fast_r  <= 1'b0;
      last_arm_r   <= 1'b0;
    end else if (i_rd_valid && i_rd_last && (state_r == CMD_FETCH)) begin
      since_last_r <= SINCE_W'(1);
      last_fast_r  <= (cmd_r.rate != '0);
      last_arm_r   <= armed;
    end else if (since_last_r != '1) begin
      since_last_r <= since_last_r + SINCE_W'(1);
    end
  end

  // Earliest start and port request after the last word, E + 17 + D and
  // E + 16 + D
  logic [SINCE_W-1:0] start_min;
  logic [SINCE_W-1:0] port_min;

  assign start_min = armed ? SINCE_W'(16 + STAGE_JUMP_TICKS_ARM) : SINCE_W'(16 + STAGE_JUMP_TICKS);
  assign port_min  = last_arm_r ? SINCE_W'(15 + STAGE_JUMP_TICKS_ARM)
                                : SINCE_W'(15 + STAGE_JUMP_TICKS);

  property p_jump_start_late;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort_clear)
      go && (cmd_r.rate != '0) |-> (since_last_r >= start_min);
  endproperty
  a_jump_start_late :
  assert property (p_jump_start_late);

  property p_jump_port_late;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort_clear)
      o_fetch_req && last_fast_r |-> (since_last_r >= port_min);
  endproperty
  a_jump_port_late :
  assert property (p_jump_port_late);

  // At r = 1 the timer is idle whenever a command is checked or staged
  property p_rate_one_untimed;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort_clear)
      ((state_r == CMD_CHECK) || (state_r == CMD_STAGE)) && (cmd_r.rate == '0)
        |-> !jump_wait_r && !jump_busy_r && (jump_count_r == '0);
  endproperty
  a_rate_one_untimed :
  assert property (p_rate_one_untimed);

  property p_jump_load_idle;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort_clear)
      jump_load |-> (jump_count_r == '0) && !jump_busy_r;
  endproperty
  a_jump_load_idle :
  assert property (p_jump_load_idle);

  property p_jump_wait_count;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort_clear) jump_wait_r == (jump_count_r != '0);
  endproperty
  a_jump_wait_count :
  assert property (p_jump_wait_count);
`endif

endmodule
