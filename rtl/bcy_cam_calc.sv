// ============================================================================
// bcy_cam_calc.sv : camera record check and trim target pipeline
// ============================================================================

module bcy_cam_calc
  import bcy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // configuration, steady within a frame
    input logic [GAIN_W-1:0] i_gain,
    input pos_t              i_err_max,
    input pos_t              i_trim_max,

    // issue from the lane slot
    input logic                      i_issue,
    input lane_t                     i_issue_lane,
    input logic                      i_issue_refuse,
    input logic                      i_issue_found,
    input logic signed [CAM_M_W-1:0] i_issue_m,
    input pos_t                      i_issue_x,

    // refusal or rejection, one cycle after issue
    output logic         o_early_valid,
    output lane_t        o_early_lane,
    output cam_outcome_e o_early_outcome,

    // target write, four cycles after issue
    output logic  o_write_valid,
    output lane_t o_write_lane,
    input  pos_t  i_write_trim,
    output pos_t  o_write_target,
    output logic  o_write_clamped
);

  localparam int unsigned POS_W = $bits(pos_t);
  localparam int unsigned ERR_W = POS_W + 1;
  localparam int unsigned MUL_W = 53;
  localparam int unsigned PIECE_W = 13;
  localparam int unsigned N_PIECES = 4;
  localparam int unsigned TOP_W = MUL_W - (N_PIECES - 1) * PIECE_W;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned N_BYTES = GAIN_W / BYTE_W;
  localparam int unsigned PART_W = BYTE_W + TOP_W + 1;
  localparam int unsigned SUM_W = BYTE_W + MUL_W + 1;
  localparam int unsigned PROD_W = GAIN_W + MUL_W + 1;
  localparam int unsigned CORR_W = PROD_W - CAM_GAIN_FRAC;
  localparam int unsigned TRIM_CALC_W = POS_W + 2;

  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic signed [TOP_W:0] piece_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [TRIM_CALC_W-1:0] trim_calc_t;

  // ==========================================================================
  // Check stage: error against the planned position
  // ==========================================================================

  pos_t  m_pos;
  logic  check_valid_r;
  lane_t check_lane_r;
  logic  check_refuse_r;
  logic  check_found_r;
  err_t  check_err_r;

  assign m_pos = pos_t'(i_issue_m) <<< CAM_M_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    check_lane_r   <= i_issue_lane;
    check_refuse_r <= i_issue_refuse;
    check_found_r  <= i_issue_found;
    check_err_r    <= err_t'(m_pos) - err_t'(i_issue_x);
  end

  // ==========================================================================
  // Product stage: decision and partial products
  // ==========================================================================

  err_t                                     err_mag;
  logic                                     err_over;
  logic signed [   MUL_W-1:0]               err_mul;
  piece_t      [N_PIECES-1:0]               pieces;
  part_t       [ N_BYTES-1:0][N_PIECES-1:0] parts;
  logic                                     prod_valid_r;
  lane_t                                    prod_lane_r;
  part_t       [ N_BYTES-1:0][N_PIECES-1:0] parts_r;

  assign err_mag  = check_err_r[ERR_W-1] ? -check_err_r : check_err_r;
  assign err_over = err_mag > err_t'(i_err_max);
  assign err_mul  = check_err_r[MUL_W-1:0];

  // Low pieces are unsigned digits and the top piece carries the sign, so
  // the sum of the shifted pieces is the signed value exactly
  always_comb begin
    for (int i = 0; i < N_PIECES - 1; i++) begin
      pieces[i] = piece_t'({1'b0, err_mul[i*PIECE_W+:PIECE_W]});
    end
    pieces[N_PIECES-1] = piece_t'($signed(err_mul[MUL_W-1-:TOP_W]));
    for (int b = 0; b < N_BYTES; b++) begin
      for (int i = 0; i < N_PIECES; i++) begin
        parts[b][i] = part_t'($signed({1'b0, i_gain[b*BYTE_W+:BYTE_W]})) * part_t'(pieces[i]);
      end
    end
  end

  assign o_early_valid = check_valid_r && (check_refuse_r || !check_found_r || err_over);
  assign o_early_lane = check_lane_r;
  assign o_early_outcome = check_refuse_r ? CAM_REFUSED : CAM_REJECTED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= check_valid_r && !o_early_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_lane_r <= check_lane_r;
    parts_r     <= parts;
  end

  // ==========================================================================
  // Sum stage: one sum per gain byte
  // ==========================================================================

  sum_t  [N_BYTES-1:0] sums;
  logic                sum_valid_r;
  lane_t               sum_lane_r;
  sum_t  [N_BYTES-1:0] sums_r;

  always_comb begin
    for (int b = 0; b < N_BYTES; b++) begin
      sums[b] = '0;
      for (int i = 0; i < N_PIECES; i++) begin
        sums[b] = sums[b] + (sum_t'(parts_r[b][i]) <<< (i * PIECE_W));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_lane_r <= prod_lane_r;
    sums_r     <= sums;
  end

  // ==========================================================================
  // Shift stage: floor of K * e / 2^15
  // ==========================================================================

  prod_t product;
  logic  corr_valid_r;
  lane_t corr_lane_r;
  corr_t corr_r;

  always_comb begin
    product = '0;
    for (int b = 0; b < N_BYTES; b++) begin
      product = product + (prod_t'(sums_r[b]) <<< (b * BYTE_W));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_valid_r <= 1'b0;
    end else begin
      corr_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    corr_lane_r <= sum_lane_r;
    corr_r      <= corr_t'(product >>> CAM_GAIN_FRAC);
  end

  // ==========================================================================
  // Write stage: new target, clamped
  // ==========================================================================

  trim_calc_t target_raw;
  trim_calc_t limit;

  assign target_raw = trim_calc_t'(i_write_trim) - trim_calc_t'(corr_r);
  assign limit      = trim_calc_t'(i_trim_max);

  always_comb begin
    o_write_clamped = 1'b1;
    if (target_raw > limit) begin
      o_write_target = i_trim_max;
    end else if (target_raw < -limit) begin
      o_write_target = -i_trim_max;
    end else begin
      o_write_target  = pos_t'(target_raw);
      o_write_clamped = 1'b0;
    end
  end

  assign o_write_valid = corr_valid_r;
  assign o_write_lane  = corr_lane_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_accepted_error_fits;
    @(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r && !o_early_valid |-> err_t'(err_mul) == check_err_r;
  endproperty
  a_accepted_error_fits :
  assert property (p_accepted_error_fits);

  property p_limits_positive;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !i_err_max[POS_W-1] && !i_trim_max[POS_W-1];
  endproperty
  a_limits_positive :
  assert property (p_limits_positive);

  prod_t product_check;
  prod_t product_expected;

  always_comb begin
    product_check = '0;
    for (int b = 0; b < N_BYTES; b++) begin
      product_check = product_check + (prod_t'(sums[b]) <<< (b * BYTE_W));
    end
  end

  always_ff @(posedge i_clk) begin
    product_expected <= prod_t'(err_mul) * prod_t'($signed({1'b0, i_gain}));
  end

  property p_exact_product;
    @(posedge i_clk) disable iff (!i_rst_n) prod_valid_r |-> product_check == product_expected;
  endproperty
  a_exact_product :
  assert property (p_exact_product);
`endif

endmodule
