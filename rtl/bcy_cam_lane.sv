// ============================================================================
// bcy_cam_lane.sv : trim, target and correction window of one lane
// ============================================================================

module bcy_cam_lane
  import bcy_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [PHASE_W-1:0] i_phase,
    input logic               i_sample,
    input logic               i_abort,

    // configuration, steady within a frame
    input pos_t i_trim_max,
    input pos_t i_trim_step,

    // window from the sequencer
    input  logic                     i_win_take,
    input  win_num_t                 i_win_number,
    input  logic     [WIN_LEN_W-1:0] i_win_length,
    output logic                     o_idle,

    // record match
    output logic                      o_open,
    output win_num_t                  o_window,
    input  logic                      i_rec_take,
    input  logic                      i_rec_found,
    input  logic signed [CAM_M_W-1:0] i_rec_m,

    // status from lane control, sample points only except the clear
    input logic i_correctable,
    input logic i_leave,
    input logic i_step,
    input logic i_play_done,
    input logic i_clear,
    input logic i_split_load,
    input pos_t i_split_trim,

    // software target write
    input logic i_target_wr,
    input pos_t i_target_value,

    // arithmetic pipeline
    output logic                       o_issue,
    output logic                       o_issue_refuse,
    output logic                       o_issue_found,
    output logic signed  [CAM_M_W-1:0] o_issue_m,
    input  logic                       i_early_valid,
    input  cam_outcome_e               i_early_outcome,
    input  logic                       i_write_valid,
    input  pos_t                       i_write_target,
    input  logic                       i_write_clamped,

    // result and fault requests
    output logic        o_result_valid,
    output cam_result_t o_result,
    input  logic        i_result_pop,
    output logic        o_fault_rejected,
    output logic        o_fault_refused,
    output logic        o_fault_timeout,

    // trim
    output pos_t o_trim,
    output pos_t o_target,
    output logic o_trim_differs
);

  localparam logic [PHASE_W-1:0] SLOT_PHASE = PHASE_W'(1 + LANE);

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_WAIT   = 3'd1,
    ST_OPEN   = 3'd2,
    ST_TAKEN  = 3'd3,
    ST_DECIDE = 3'd4,
    ST_CALC   = 3'd5,
    ST_SETTLE = 3'd6,
    ST_END    = 3'd7
  } state_e;

  function automatic pos_t clamp_trim(input pos_t value, input pos_t limit);
    if (value > limit) begin
      return limit;
    end else if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  logic slot;
  logic sample;

  assign slot   = (i_phase == SLOT_PHASE);
  assign sample = i_sample;

  // ==========================================================================
  // Window state
  // ==========================================================================

  state_e                       state_r;
  state_e                       state_nxt;
  win_num_t                     number_r;
  logic         [WIN_LEN_W-1:0] remain_r;
  logic         [WIN_LEN_W-1:0] remain_nxt;
  cam_outcome_e                 end_outcome_r;
  cam_outcome_e                 end_outcome_nxt;
  logic                         refuse_r;
  logic                         refuse_nxt;
  logic                         found_r;
  logic signed  [  CAM_M_W-1:0] m_r;
  logic                         make;
  cam_outcome_e                 make_outcome;
  logic                         result_valid_r;
  cam_outcome_e                 result_outcome_r;
  logic                         target_write;
  pos_t                         trim_r;

  always_comb begin
    state_nxt       = state_r;
    remain_nxt      = remain_r;
    end_outcome_nxt = end_outcome_r;
    refuse_nxt      = refuse_r;
    make            = 1'b0;
    make_outcome    = CAM_ABORTED;
    target_write    = 1'b0;

    if (i_abort) begin
      if (state_r != ST_IDLE || i_win_take) begin
        make         = 1'b1;
        make_outcome = CAM_ABORTED;
      end
      state_nxt = ST_IDLE;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (i_win_take) begin
            state_nxt = ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (sample) begin
            if (i_leave) begin
              state_nxt       = ST_END;
              end_outcome_nxt = CAM_REFUSED;
            end else begin
              state_nxt = ST_OPEN;
            end
          end
        end
        ST_OPEN: begin
          if (sample) begin
            if (i_rec_take) begin
              state_nxt  = ST_DECIDE;
              refuse_nxt = !i_correctable || i_leave;
            end else if (i_leave) begin
              state_nxt       = ST_END;
              end_outcome_nxt = CAM_REFUSED;
            end else if (remain_r <= WIN_LEN_W'(1)) begin
              state_nxt       = ST_END;
              end_outcome_nxt = CAM_TIMEOUT;
            end else begin
              remain_nxt = remain_r - WIN_LEN_W'(1);
            end
          end else if (i_rec_take) begin
            state_nxt = ST_TAKEN;
          end
        end
        ST_TAKEN: begin
          if (sample) begin
            state_nxt  = ST_DECIDE;
            refuse_nxt = !i_correctable || i_leave;
          end
        end
        ST_DECIDE: begin
          if (slot) begin
            state_nxt = ST_CALC;
          end
        end
        ST_CALC: begin
          if (i_early_valid) begin
            make         = 1'b1;
            make_outcome = i_early_outcome;
            state_nxt    = ST_IDLE;
          end else if (i_write_valid) begin
            target_write    = 1'b1;
            end_outcome_nxt = i_write_clamped ? CAM_CLAMPED : CAM_APPLIED;
            if (i_write_target == trim_r) begin
              make         = 1'b1;
              make_outcome = end_outcome_nxt;
              state_nxt    = ST_IDLE;
            end else begin
              state_nxt = ST_SETTLE;
            end
          end
        end
        ST_SETTLE: begin
          if (sample) begin
            if (i_leave) begin
              state_nxt       = ST_END;
              end_outcome_nxt = CAM_REFUSED;
            end else if (i_play_done) begin
              state_nxt = ST_END;
            end
          end
        end
        ST_END: begin
          if (slot) begin
            make         = 1'b1;
            make_outcome = end_outcome_r;
            state_nxt    = ST_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // A length of zero counts as one frame
  always_ff @(posedge i_clk) begin
    end_outcome_r <= end_outcome_nxt;
    refuse_r      <= refuse_nxt;
    remain_r      <= remain_nxt;
    if (i_win_take) begin
      number_r <= i_win_number;
      remain_r <= (i_win_length == '0) ? WIN_LEN_W'(1) : i_win_length;
    end
    if (i_rec_take) begin
      found_r <= i_rec_found;
      m_r     <= i_rec_m;
    end
  end

  assign o_idle         = (state_r == ST_IDLE) && !result_valid_r;
  assign o_open         = (state_r == ST_OPEN);
  assign o_window       = number_r;

  // ==========================================================================
  // Issue in the lane slot
  // ==========================================================================

  assign o_issue        = (state_r == ST_DECIDE) && slot && !i_abort;
  assign o_issue_refuse = refuse_r;
  assign o_issue_found  = found_r;
  assign o_issue_m      = m_r;

  // ==========================================================================
  // Result register and fault requests
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else if (make) begin
      result_valid_r <= 1'b1;
    end else if (i_result_pop) begin
      result_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (make) begin
      result_outcome_r <= make_outcome;
    end
  end

  assign o_result_valid   = result_valid_r;
  assign o_result         = '{lane: lane_t'(LANE), window: number_r, outcome: result_outcome_r};

  assign o_fault_rejected = make && (make_outcome == CAM_REJECTED);
  assign o_fault_refused  = make && (make_outcome == CAM_REFUSED);
  assign o_fault_timeout  = make && (make_outcome == CAM_TIMEOUT);

  // ==========================================================================
  // Trim and target
  // ==========================================================================

  pos_t target_r;
  pos_t trim_nxt;
  pos_t target_nxt;
  logic pending_r;
  logic pending_nxt;
  pos_t pending_value_r;
  pos_t step_gap;
  pos_t stepped;

  // The gap fits because both values stay within 8 um
  assign step_gap = target_r - trim_r;

  always_comb begin
    if ((step_gap <= i_trim_step) && (step_gap >= -i_trim_step)) begin
      stepped = target_r;
    end else if (step_gap > 0) begin
      stepped = trim_r + i_trim_step;
    end else begin
      stepped = trim_r - i_trim_step;
    end
  end

  always_comb begin
    trim_nxt    = trim_r;
    target_nxt  = target_r;
    pending_nxt = pending_r;

    if (sample) begin
      pending_nxt = 1'b0;
      if (i_split_load) begin
        trim_nxt   = i_split_trim;
        target_nxt = i_split_trim;
      end else if (!i_abort) begin
        if (i_step) begin
          trim_nxt = stepped;
        end
        if (pending_r) begin
          target_nxt = clamp_trim(pending_value_r, i_trim_max);
        end
      end
    end else if (target_write) begin
      target_nxt = i_write_target;
    end

    if (i_target_wr) begin
      pending_nxt = 1'b1;
    end

    if (i_clear) begin
      trim_nxt    = '0;
      target_nxt  = '0;
      pending_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_r    <= '0;
      target_r  <= '0;
      pending_r <= 1'b0;
    end else begin
      trim_r    <= trim_nxt;
      target_r  <= target_nxt;
      pending_r <= pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_target_wr) begin
      pending_value_r <= i_target_value;
    end
  end

  assign o_trim         = trim_r;
  assign o_target       = target_r;
  assign o_trim_differs = (trim_r != target_r);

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

  property p_result_held;
    @(posedge i_clk) disable iff (!i_rst_n) make |-> !result_valid_r;
  endproperty
  a_result_held :
  assert property (p_result_held);

  property p_trim_limit;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (target_write || (sample && pending_r && !i_abort && !i_split_load && !i_clear))
      |=>
        (target_r <= $past(
        i_trim_max
    )) && (target_r >= -$past(
        i_trim_max
    ));
  endproperty
  a_trim_limit :
  assert property (p_trim_limit);

  property p_step_toward;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && sample && i_step && !i_abort && !i_split_load && !i_clear && (step_gap >= 0) |=>
        (trim_r >= $past(
        trim_r
    )) && (trim_r <= $past(
        target_r
    ));
  endproperty
  a_step_toward :
  assert property (p_step_toward);

  property p_window_take_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_win_take |-> o_idle;
  endproperty
  a_window_take_idle :
  assert property (p_window_take_idle);

  property p_record_take_open;
    @(posedge i_clk) disable iff (!i_rst_n) i_rec_take |-> o_open && !i_abort;
  endproperty
  a_record_take_open :
  assert property (p_record_take_open);

  property p_calc_own_lane;
    @(posedge i_clk) disable iff (!i_rst_n)
      !reset_began_r && (i_early_valid || i_write_valid) && !i_abort && !$past(
        i_abort
    ) |-> state_r == ST_CALC;
  endproperty
  a_calc_own_lane :
  assert property (p_calc_own_lane);
`endif

endmodule
