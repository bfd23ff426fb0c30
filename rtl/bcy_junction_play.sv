// ============================================================================
// bcy_junction_play.sv : playing primitive, settle frames and frame context
// ============================================================================

module bcy_junction_play
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sample,
    input logic i_abort,
    input logic i_abort_clear,

    // Start and release of the staged command
    input logic                                i_go,
    input logic                                i_release,
    input prim_kind_e                          i_go_kind,
    input elec_t                               i_go_win_lo,
    input logic       [    ROW_W:0]            i_go_stride,
    input logic       [N_PIPES-1:0][ROW_W-1:0] i_go_rows,
    input logic                                i_go_bank,
    input span_t                               i_go_part,
    input pos_t                                i_go_part_end,
    input lane_t                               i_go_partner,

    // Frame boundary
    input logic i_traj_done,
    input logic i_donor_idle,
    input logic i_split_in,
    input logic i_correct,

    // Playing primitive
    output logic        o_playing,
    output logic        o_settled,
    output logic        o_settle_last,
    output prim_kind_e  o_kind,
    output logic        o_idle,
    output logic        o_last_pass,
    output span_t       o_part,
    output pos_t        o_part_end,
    output lane_t       o_partner,
    output lane_ctx_t   o_ctx,
    output lane_state_e o_state
);

  typedef enum logic [2:0] {
    PLAY_IDLE,
    PLAY_RUN,
    PLAY_DONE,
    PLAY_SETTLE,
    PLAY_SETTLE_LAST
  } play_e;

  play_e                               play_r;
  play_e                               play_nxt;
  prim_kind_e                          act_kind_r;
  span_t                               act_part_r;
  pos_t                                act_part_end_r;
  lane_t                               act_partner_r;
  logic                                last_pass_r;
  logic                                idle_r;
  logic                                eval_r;
  logic                                ctx_bank_r;
  elec_t                               ctx_win_lo_r;
  logic       [    ROW_W:0]            ctx_stride_r;
  logic       [N_PIPES-1:0][ROW_W-1:0] ctx_rows_r;

  // ==========================================================================
  // Play state
  // ==========================================================================

  // Settle steps, with a default so that the equivalence reference has no x
  always_comb begin
    case (play_r)
      PLAY_DONE:        play_nxt = PLAY_SETTLE;
      PLAY_SETTLE:      play_nxt = PLAY_SETTLE_LAST;
      PLAY_SETTLE_LAST: play_nxt = PLAY_IDLE;
      default:          play_nxt = play_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_clear) begin
      play_r      <= PLAY_IDLE;
      act_kind_r  <= KIND_LINEAR;
      last_pass_r <= 1'b0;
      idle_r      <= 1'b1;
      eval_r      <= 1'b0;
    end else if (i_abort) begin
      play_r <= PLAY_IDLE;
      if (i_sample) begin
        eval_r <= 1'b0;
      end
    end else if (i_sample) begin
      if (i_go) begin
        play_r      <= PLAY_RUN;
        act_kind_r  <= i_go_kind;
        last_pass_r <= (i_go_kind == KIND_PASS);
        idle_r      <= 1'b0;
        eval_r      <= 1'b1;
      end else begin
        eval_r <= (play_r == PLAY_RUN) || (play_r == PLAY_DONE) || (play_r == PLAY_SETTLE)
               || i_correct;
        play_r <= play_nxt;
        if (i_release || i_donor_idle) begin
          idle_r      <= 1'b1;
          last_pass_r <= 1'b0;
        end
        if (i_split_in) begin
          idle_r      <= 1'b0;
          last_pass_r <= 1'b0;
        end
      end
    end else if (i_traj_done && (play_r == PLAY_RUN)) begin
      play_r <= PLAY_DONE;
    end
  end

  // ==========================================================================
  // Frame context and partition
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_bank_r     <= 1'b0;
      ctx_win_lo_r   <= '0;
      ctx_stride_r   <= '0;
      ctx_rows_r     <= '0;
      act_part_r     <= '0;
      act_part_end_r <= '0;
      act_partner_r  <= '0;
    end else if (i_go) begin
      ctx_bank_r     <= i_go_bank;
      ctx_win_lo_r   <= i_go_win_lo;
      ctx_stride_r   <= i_go_stride;
      ctx_rows_r     <= i_go_rows;
      act_part_r     <= i_go_part;
      act_part_end_r <= i_go_part_end;
      act_partner_r  <= i_go_partner;
    end
  end

  always_comb begin
    o_ctx.eval     = eval_r;
    o_ctx.bank     = ctx_bank_r;
    o_ctx.win_lo   = ctx_win_lo_r;
    o_ctx.stride   = ctx_stride_r;
    o_ctx.row_base = ctx_rows_r;
  end

  assign o_playing     = (play_r != PLAY_IDLE);
  assign o_settled     = (play_r == PLAY_IDLE) || (play_r == PLAY_SETTLE_LAST);
  assign o_settle_last = (play_r == PLAY_SETTLE_LAST);
  assign o_kind        = act_kind_r;
  assign o_idle        = idle_r;
  assign o_last_pass   = last_pass_r;
  assign o_part        = act_part_r;
  assign o_part_end    = act_part_end_r;
  assign o_partner     = act_partner_r;

  // ==========================================================================
  // Lane state
  // ==========================================================================

  always_comb begin
    if (i_abort) begin
      o_state = LANE_ABORT;
    end else if (play_r != PLAY_IDLE) begin
      case (act_kind_r)
        KIND_APPROACH: o_state = LANE_APPROACH;
        KIND_PASS:     o_state = LANE_PASS;
        KIND_EXIT:     o_state = LANE_EXIT;
        KIND_SPLIT:    o_state = LANE_SPLIT;
        KIND_MERGE:    o_state = LANE_MERGE;
        default:       o_state = LANE_MOVE;
      endcase
    end else if (idle_r) begin
      o_state = LANE_IDLE;
    end else begin
      o_state = LANE_HOLD;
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

  // Frames since the endpoint frame of the playing primitive, counted at
  // each sample point
  localparam int unsigned AFTER_W = $clog2(SETTLE_FRAMES + 2);

  logic               after_valid_r;
  logic [AFTER_W-1:0] after_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_abort_clear || i_go) begin
      after_valid_r <= 1'b0;
      after_r       <= '0;
    end else if (i_traj_done && (play_r == PLAY_RUN)) begin
      after_valid_r <= 1'b1;
      after_r       <= '0;
    end else if (i_sample && after_valid_r && (after_r != '1)) begin
      after_r <= after_r + AFTER_W'(1);
    end
  end

  // Correction frames at rest, as the evaluate flag took them
  logic correct_eval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_abort_clear) begin
      correct_eval_r <= 1'b0;
    end else if (i_sample) begin
      correct_eval_r <= i_correct && !i_go;
    end
  end

  // The window is evaluated in the endpoint frame and SETTLE_FRAMES more,
  // and the boundary actions, eligibility and the next start come with the
  // last of them. The lane holds the bank of its context while it plays.
  property p_settle_frames;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort || i_abort_clear)
      after_valid_r |->
        (eval_r == ((32'(after_r) <= SETTLE_FRAMES) || correct_eval_r))
        && (o_settle_last == (32'(after_r) == SETTLE_FRAMES))
        && (o_settled == (32'(after_r) >= SETTLE_FRAMES))
        && (o_playing || (32'(after_r) > SETTLE_FRAMES));
  endproperty
  a_settle_frames :
  assert property (p_settle_frames);

  property p_correct_at_rest;
    @(posedge i_clk) disable iff (!i_rst_n) i_correct |-> (play_r == PLAY_IDLE) && !idle_r;
  endproperty
  a_correct_at_rest :
  assert property (p_correct_at_rest);

  property p_go_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) i_go |-> i_sample;
  endproperty
  a_go_at_sample :
  assert property (p_go_at_sample);

  property p_ctx_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && !$past(
        i_sample
    ) && !$past(
        i_abort_clear
    ) |-> $stable(
        o_ctx
    );
  endproperty
  a_ctx_at_sample :
  assert property (p_ctx_at_sample);
`endif

endmodule
