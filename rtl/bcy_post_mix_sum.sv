// ============================================================================
// bcy_post_mix_sum.sv : four coupling products and the mixed value
// ============================================================================

module bcy_post_mix_sum
  import bcy_pkg::*;
(
    input  logic                              i_clk,
    input  hval_t                             i_own,
    input  hval_t [N_TERMS-1:0]               i_nbr,
    input  logic  [N_TERMS-1:0][COUPLE_W-1:0] i_coef,
    output wval_t                             o_w
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // (own << 17) + S stays within 54 bits, and w is its top 37 bits
  localparam int unsigned ACC_W = WVAL_W + COUPLE_FRAC;

  // Radix-4 Booth digits of the coefficient, each selecting 0, n or 2n
  localparam int unsigned N_DIGITS = COUPLE_W / 2;
  localparam int unsigned MULT_W = HVAL_W + 1;
  localparam int unsigned N_PP = N_TERMS * N_DIGITS;

  // Partial products, then the bias, the own value and two vectors of digit
  // signs
  localparam int unsigned N_OPS = N_PP + 4;

  // The carry-propagate add is split at bit 27
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;
  localparam int unsigned LOW_KEEP_W = LOW_W - COUPLE_FRAC;

  typedef logic [ACC_W-1:0] acc_t;
  typedef logic signed [MULT_W-1:0] mult_t;

  // Every signed operand enters with its sign bit inverted and without sign
  // extension, and this constant removes the 2^(msb) each inversion adds.
  // It keeps the columns above an operand free of sign copies.
  function automatic acc_t sign_bias();
    acc_t bias;
    bias = acc_t'(0) - (acc_t'(1) << (HVAL_W - 1 + COUPLE_FRAC));
    for (int t = 0; t < N_TERMS; t++) begin
      for (int j = 0; j < N_DIGITS; j++) begin
        bias = bias - (acc_t'(1) << (MULT_W - 1 + 2 * j));
      end
    end
    return bias;
  endfunction

  localparam acc_t SIGN_BIAS = sign_bias();

  // ==========================================================================
  // Booth partial products
  // ==========================================================================

  logic  [N_TERMS-1:0][  COUPLE_W:0]      coef_ext;
  logic  [N_TERMS-1:0][N_DIGITS-1:0][2:0] digit;
  logic  [N_TERMS-1:0][N_DIGITS-1:0]      digit_one;
  logic  [N_TERMS-1:0][N_DIGITS-1:0]      digit_two;
  logic  [N_TERMS-1:0][N_DIGITS-1:0]      digit_neg;
  mult_t [N_TERMS-1:0][N_DIGITS-1:0]      mult;
  logic  [N_TERMS-1:0][   ACC_W-1:0]      neg_bits;
  acc_t  [  N_OPS-1:0]                    cs_in;

  always_comb begin
    neg_bits = '0;
    for (int t = 0; t < N_TERMS; t++) begin
      coef_ext[t] = {i_coef[t], 1'b0};
      for (int j = 0; j < N_DIGITS; j++) begin
        digit[t][j]     = coef_ext[t][2*j+:3];
        digit_one[t][j] = digit[t][j][1] ^ digit[t][j][0];
        digit_two[t][j] = (digit[t][j] == 3'b011) || (digit[t][j] == 3'b100);
        digit_neg[t][j] = digit[t][j][2] && !(digit[t][j][1] && digit[t][j][0]);

        if (digit_one[t][j]) begin
          mult[t][j] = MULT_W'(i_nbr[t]);
        end else if (digit_two[t][j]) begin
          mult[t][j] = {i_nbr[t], 1'b0};
        end else begin
          mult[t][j] = '0;
        end
        if (digit_neg[t][j]) begin
          mult[t][j] = ~mult[t][j];
        end

        cs_in[t*N_DIGITS+j] = acc_t'({~mult[t][j][MULT_W-1], mult[t][j][MULT_W-2:0]}) << (2 * j);
        neg_bits[t][2*j]    = digit_neg[t][j];
      end
    end

    // The +1 of each negated digit sits in the free low columns of the
    // bias and of the own value
    cs_in[N_PP]   = SIGN_BIAS | neg_bits[0];
    cs_in[N_PP+1] = (acc_t'({~i_own[HVAL_W-1], i_own[HVAL_W-2:0]}) << COUPLE_FRAC) | neg_bits[1];
    cs_in[N_PP+2] = neg_bits[2];
    cs_in[N_PP+3] = neg_bits[3];
  end

  // ==========================================================================
  // Carry-save sum
  // ==========================================================================

  acc_t cs_sum;
  acc_t cs_carry;
  acc_t cs_sum_r;
  acc_t cs_carry_r;

  // Thirty-six terms in eight carry-save levels
  bcy_csa_tree #(
      .W   (ACC_W),
      .N_IN(N_OPS)
  ) u_tree (
      .i_ops  (cs_in),
      .o_sum  (cs_sum),
      .o_carry(cs_carry)
  );

  always_ff @(posedge i_clk) begin
    cs_sum_r   <= cs_sum;
    cs_carry_r <= cs_carry;
  end

  // ==========================================================================
  // Low half of the add
  // ==========================================================================

  // Bits below COUPLE_FRAC only feed the carry, which is the floor shift
  logic [       LOW_W:0] low_add;

  logic [LOW_KEEP_W-1:0] low_w_r;
  logic                  low_cin_r;
  logic [    HIGH_W-1:0] high_sum_r;
  logic [    HIGH_W-1:0] high_carry_r;

  assign low_add = {1'b0, cs_sum_r[LOW_W-1:0]} + {1'b0, cs_carry_r[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    low_w_r      <= low_add[LOW_W-1:COUPLE_FRAC];
    low_cin_r    <= low_add[LOW_W];
    high_sum_r   <= cs_sum_r[ACC_W-1:LOW_W];
    high_carry_r <= cs_carry_r[ACC_W-1:LOW_W];
  end

  // ==========================================================================
  // Mixed value w
  // ==========================================================================

  logic  [HIGH_W-1:0] high_add;

  wval_t              w_r;

  assign high_add = high_sum_r + high_carry_r + HIGH_W'(low_cin_r);

  always_ff @(posedge i_clk) begin
    w_r <= {high_add, low_w_r};
  end

  assign o_w = w_r;

endmodule
