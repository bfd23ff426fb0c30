// ============================================================================
// bcy_post_calc.sv : pre-emphasis, gain, offset and rounding datapath
// ============================================================================

module bcy_post_calc
  import bcy_pkg::*;
#(
    localparam int unsigned R_W = GAIN_W + FIR_W + WVAL_W + 3 - FIR_FRAC - GAIN_FRAC - GUARD_BITS
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_live,
    input  wval_t                         i_w,
    input  logic signed [  FIR_SUM_W-1:0] i_tap,
    input  logic signed [HIST_TERM_W-1:0] i_term,
    input  logic        [     GAIN_W-1:0] i_gain,
    input  code_t                         i_offset,
    output logic signed [        R_W-1:0] o_r
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // w is cut into five 6-bit pieces and a signed top piece of 7 bits, so
  // that each FIR product is a 23x7 array
  localparam int unsigned N_W_PIECES = 6;
  localparam int unsigned W_PIECE_W = (WVAL_W - 1) / N_W_PIECES;
  localparam int unsigned FP_W = FIR_SUM_W + W_PIECE_W + 1;

  // The three FIR products stay below 3 * 2^56 together, which needs 59
  // bits, so y needs 44 and keeps one spare sign bit for a_y_fits
  localparam int unsigned Y_W = FIR_W + WVAL_W + 2 - FIR_FRAC;

  // y is cut into three pieces of 15 bits for the gain products
  localparam int unsigned Y_PIECE_W = 15;
  localparam int unsigned Y_TOP_W = Y_W - 2 * Y_PIECE_W;
  localparam int unsigned GP_W = GAIN_W + Y_PIECE_W;

  // r = (gain * y + (offset << 27) + 2^26) >>> 27 folds z and its rounding
  localparam int unsigned R_SHIFT = GAIN_FRAC + GUARD_BITS;
  localparam int unsigned ACC_W = GAIN_W + Y_W + 1;

  // Full-width vectors of the carry-save sums
  typedef logic [ACC_W-1:0] acc_t;

  // ==========================================================================
  // FIR partial products
  // ==========================================================================

  typedef logic signed [W_PIECE_W:0] w_piece_t;
  typedef logic signed [FP_W-1:0] fir_prod_t;

  // The history term comes in resolved from bcy_post_hist, so the only
  // product after the mixing is the current tap times w
  w_piece_t                      w_piece     [N_W_PIECES];

  fir_prod_t                     fp_cur_r    [N_W_PIECES];
  logic signed [HIST_TERM_W-1:0] fp_term_r;
  logic        [     GAIN_W-1:0] fp_gain_r;
  code_t                         fp_offset_r;

  // Low pieces are unsigned, the top piece carries the sign
  always_comb begin
    for (int i = 0; i < N_W_PIECES - 1; i++) begin
      w_piece[i] = $signed({1'b0, i_w[i*W_PIECE_W+:W_PIECE_W]});
    end
    w_piece[N_W_PIECES-1] = $signed(i_w[WVAL_W-1-:W_PIECE_W+1]);
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_W_PIECES; i++) begin
      fp_cur_r[i] <= FP_W'(i_tap) * FP_W'(w_piece[i]);
    end
    fp_term_r   <= i_term;
    fp_gain_r   <= i_gain;
    fp_offset_r <= i_offset;
  end

  // ==========================================================================
  // FIR sum, carry-save and low carry
  // ==========================================================================

  acc_t  [N_W_PIECES:0] fir_term;
  acc_t                 fir_sum;
  acc_t                 fir_carry;
  logic  [  FIR_FRAC:0] fir_low;

  logic  [     Y_W-1:0] fs_sum_r;
  logic  [     Y_W-1:0] fs_carry_r;
  logic                 fs_cin_r;
  logic  [  GAIN_W-1:0] fs_gain_r;
  code_t                fs_offset_r;

  always_comb begin
    for (int i = 0; i < N_W_PIECES; i++) begin
      fir_term[i] = ACC_W'(fp_cur_r[i]) << (i * W_PIECE_W);
    end
    fir_term[N_W_PIECES] = ACC_W'(fp_term_r);
  end

  // Seven terms in four carry-save levels
  bcy_csa_tree #(
      .W   (ACC_W),
      .N_IN(N_W_PIECES + 1)
  ) u_fir_tree (
      .i_ops  (fir_term),
      .o_sum  (fir_sum),
      .o_carry(fir_carry)
  );

  assign fir_low = {1'b0, fir_sum[FIR_FRAC-1:0]} + {1'b0, fir_carry[FIR_FRAC-1:0]};

  // The sum fits Y_W + FIR_FRAC bits, the rest is sign
  logic unused_fir;
  assign unused_fir = ^{fir_sum[ACC_W-1:FIR_FRAC+Y_W], fir_carry[ACC_W-1:FIR_FRAC+Y_W]};

  always_ff @(posedge i_clk) begin
    fs_sum_r    <= fir_sum[FIR_FRAC+:Y_W];
    fs_carry_r  <= fir_carry[FIR_FRAC+:Y_W];
    fs_cin_r    <= fir_low[FIR_FRAC];
    fs_gain_r   <= fp_gain_r;
    fs_offset_r <= fp_offset_r;
  end

  // ==========================================================================
  // FIR result y
  // ==========================================================================

  logic signed [   Y_W-1:0] y_r;
  logic        [GAIN_W-1:0] y_gain_r;
  code_t                    y_offset_r;

  always_ff @(posedge i_clk) begin
    y_r        <= fs_sum_r + fs_carry_r + Y_W'(fs_cin_r);
    y_gain_r   <= fs_gain_r;
    y_offset_r <= fs_offset_r;
  end

  // ==========================================================================
  // Gain partial products
  // ==========================================================================

  logic signed [Y_TOP_W-1:0]           y_top;

  logic        [        1:0][GP_W-1:0] gp_low_r;
  logic signed [   GP_W-1:0]           gp_top_r;
  code_t                               gp_offset_r;

  assign y_top = $signed(y_r[Y_W-1:2*Y_PIECE_W]);

  always_ff @(posedge i_clk) begin
    gp_low_r[0] <= GP_W'(y_gain_r) * GP_W'(y_r[Y_PIECE_W-1:0]);
    gp_low_r[1] <= GP_W'(y_gain_r) * GP_W'(y_r[2*Y_PIECE_W-1:Y_PIECE_W]);
    gp_top_r    <= GP_W'($signed({1'b0, y_gain_r})) * GP_W'(y_top);
    gp_offset_r <= y_offset_r;
  end

  // ==========================================================================
  // Gain sum, offset and rounding
  // ==========================================================================

  acc_t [      3:0] gain_term;
  acc_t             gain_s2;
  acc_t             gain_c2;
  logic [R_SHIFT:0] gain_low;

  logic [  R_W-1:0] gs_sum_r;
  logic [  R_W-1:0] gs_carry_r;
  logic             gs_cin_r;

  // The half-LSB rounding bit sits just below the offset, in a free column
  assign gain_term[0] = ACC_W'(gp_low_r[0]);
  assign gain_term[1] = ACC_W'(gp_low_r[1]) << Y_PIECE_W;
  assign gain_term[2] = ACC_W'(gp_top_r) << (2 * Y_PIECE_W);
  assign gain_term[3] = (ACC_W'(gp_offset_r) << R_SHIFT) | (ACC_W'(1) << (R_SHIFT - 1));

  bcy_csa_tree #(
      .W   (ACC_W),
      .N_IN(4)
  ) u_gain_tree (
      .i_ops  (gain_term),
      .o_sum  (gain_s2),
      .o_carry(gain_c2)
  );

  assign gain_low = {1'b0, gain_s2[R_SHIFT-1:0]} + {1'b0, gain_c2[R_SHIFT-1:0]};

  always_ff @(posedge i_clk) begin
    gs_sum_r   <= gain_s2[R_SHIFT+:R_W];
    gs_carry_r <= gain_c2[R_SHIFT+:R_W];
    gs_cin_r   <= gain_low[R_SHIFT];
  end

  // ==========================================================================
  // Rounded value r
  // ==========================================================================

  logic signed [R_W-1:0] r_r;

  always_ff @(posedge i_clk) begin
    r_r <= gs_sum_r + gs_carry_r + R_W'(gs_cin_r);
  end

  assign o_r = r_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned Y_LAT = 3;

  // Evaluated records only, since held slots carry whatever the calibration
  // and history memories hold
  logic [Y_LAT-1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[Y_LAT-2:0], i_live};
    end
  end

  // |f0 * w + f1 * wp1 + f2 * wp2| stays below 3 * 2^56, so y keeps a spare
  // sign bit
  property p_y_fits;
    @(posedge i_clk) disable iff (!i_rst_n) live_r[Y_LAT-1] |-> (y_r[Y_W-1] == y_r[Y_W-2]);
  endproperty
  a_y_fits :
  assert property (p_y_fits);
`endif

endmodule
