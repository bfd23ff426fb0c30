// ============================================================================
// bcy_horner_pipe.sv : one Horner pipeline and its coefficient banks
// ============================================================================

module bcy_horner_pipe
  import bcy_pkg::*;
#(
    parameter  int unsigned PIPE        = 0,
    localparam int unsigned WORD_ADDR_W = $clog2(COEF_WORDS),
    localparam int unsigned COEF_WORD_W = 2 * $bits(coef_row_t)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_issue,
    input  logic      [     SLOT_W-1:0] i_slot,
    input  owner_t    [    N_SLOTS-1:0] i_owner,
    input  lane_ctx_t [    N_LANES-1:0] i_lane_ctx,
    input  loc_t      [    N_LANES-1:0] i_loc,
    input  logic                        i_wr_valid,
    input  logic                        i_wr_bank,
    input  logic      [WORD_ADDR_W-1:0] i_wr_word,
    input  logic      [COEF_WORD_W-1:0] i_wr_data,
    output htag_t                       o_htag,
    output hslot_t                      o_hslot
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned N_BANKS = 2;
  localparam int unsigned ROW_BITS = $bits(coef_row_t);
  localparam int unsigned RANK_W = SLOT_W + 1;
  localparam int unsigned RANK_OFFSET = N_PIPES - 1 - PIPE;

  // u is split in two halves so that each multiply stage is a 30x10 array
  localparam int unsigned U_HALF = U_W / 2;
  localparam int unsigned PART_W = U_HALF + 1;

  // Coefficients enter at Q.8 and are aligned to the Q.12 guard format
  localparam int unsigned ALIGN = GUARD_BITS - COEF_FRAC;
  localparam int unsigned SHIFT_D = COEF_FRAC + U_W - GUARD_BITS;

  // Widths of t3 + (c << 4), t2 + (b << 4) and h. Full-scale coefficients
  // bound them by 2^28, 1.5 * 2^28 and 2^29.
  localparam int unsigned S3_W = 29;
  localparam int unsigned S2_W = 30;
  localparam int unsigned H_W = 30;

  localparam int unsigned PROD1_W = COEF_W + PART_W;
  localparam int unsigned SUM1_W = COEF_W + U_W + 2;
  localparam int unsigned PROD2_W = S3_W + PART_W;
  localparam int unsigned SUM2_W = S3_W + U_W + 2;
  localparam int unsigned PROD3_W = S2_W + PART_W;
  localparam int unsigned SUM3_W = S2_W + U_W + 2;

  typedef htag_t tag_t;

  // ==========================================================================
  // Owner select (issue cycle)
  // ==========================================================================

  owner_t              sel_owner_nxt;
  owner_t              sel_owner_r;
  logic                sel_valid_r;
  logic   [SLOT_W-1:0] sel_slot_r;

  always_comb begin
    sel_owner_nxt = '0;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (i_slot == SLOT_W'(s)) begin
        sel_owner_nxt = i_owner[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
      sel_slot_r  <= '0;
      sel_owner_r <= '0;
    end else begin
      sel_valid_r <= i_issue;
      sel_slot_r  <= i_slot;
      sel_owner_r <= i_issue ? sel_owner_nxt : '0;
    end
  end

  // ==========================================================================
  // Lane context and location
  // ==========================================================================

  lane_ctx_t              lane_ctx;
  loc_t                   lane_loc;
  tag_t                   ctx_tag_nxt;
  logic      [  ELEC_W:0] rank_sum;

  tag_t                   ctx_tag_r;
  logic      [RANK_W-1:0] ctx_rank_base_r;
  logic      [ ROW_W-1:0] ctx_stride_r;
  logic      [ ROW_W-1:0] ctx_row_base_r;
  knot_t                  ctx_k_r;
  frac_t                  ctx_u_r;

  assign lane_ctx = i_lane_ctx[sel_owner_r.lane];
  assign lane_loc = i_loc[sel_owner_r.lane];
  assign rank_sum = {1'b0, lane_ctx.win_lo} + (ELEC_W + 1)'(RANK_OFFSET);

  logic unused_ctx;
  assign unused_ctx = ^{lane_loc.outside, rank_sum[PIPE_W-1:0]};

  always_comb begin
    ctx_tag_nxt       = '0;
    ctx_tag_nxt.valid = sel_valid_r;
    ctx_tag_nxt.slot  = sel_slot_r;
    if (sel_owner_r.valid) begin
      ctx_tag_nxt.eval = sel_valid_r && lane_ctx.eval;
      ctx_tag_nxt.rest = sel_valid_r && !lane_ctx.eval;
      ctx_tag_nxt.bank = lane_ctx.bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_tag_r <= '0;
    end else begin
      ctx_tag_r <= ctx_tag_nxt;
    end
  end

  assign o_htag = ctx_tag_r;

  // Stride N + 1 only matters modulo the row count
  always_ff @(posedge i_clk) begin
    ctx_rank_base_r <= rank_sum[ELEC_W:PIPE_W];
    ctx_stride_r    <= lane_ctx.stride[ROW_W-1:0];
    ctx_row_base_r  <= lane_ctx.row_base[PIPE];
    ctx_k_r         <= lane_loc.k;
    ctx_u_r         <= lane_loc.u;
  end

  // ==========================================================================
  // Row address
  // ==========================================================================

  logic  [RANK_W-1:0] rank;
  logic  [ ROW_W-1:0] row_nxt;

  tag_t               row_tag_r;
  logic  [ ROW_W-1:0] row_r;
  frac_t              row_u_r;

  assign rank    = RANK_W'(ctx_tag_r.slot) - ctx_rank_base_r;
  assign row_nxt = ctx_row_base_r + ROW_W'(rank) * ctx_stride_r + ctx_k_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_tag_r <= '0;
    end else begin
      row_tag_r <= ctx_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r   <= row_nxt;
    row_u_r <= ctx_u_r;
  end

  // ==========================================================================
  // Coefficient banks
  // ==========================================================================

  // A table write wins the port. The DMA never loads a bank that a lane
  // references, so a lost read is a fault upstream and is asserted below.
  logic  [N_BANKS-1:0]                  bank_wr;
  logic  [N_BANKS-1:0]                  bank_rd;
  logic  [N_BANKS-1:0][COEF_WORD_W-1:0] bank_rdata;

  tag_t                                 rd_tag_r;
  logic                                 rd_half_r;
  frac_t                                rd_u_r;

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    assign bank_wr[b] = i_wr_valid && (i_wr_bank == 1'(b));
    assign bank_rd[b] = row_tag_r.eval && (row_tag_r.bank == 1'(b));

    bcy_ram_1rw #(
        .WIDTH(COEF_WORD_W),
        .DEPTH(COEF_WORDS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_wr[b] || bank_rd[b]),
        .i_we   (bank_wr[b]),
        .i_addr (bank_wr[b] ? i_wr_word : row_r[ROW_W-1:1]),
        .i_wdata(i_wr_data),
        .o_rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_tag_r <= '0;
    end else begin
      rd_tag_r <= row_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_half_r <= row_r[0];
    rd_u_r    <= row_u_r;
  end

  // ==========================================================================
  // Row select
  // ==========================================================================

  logic      [COEF_WORD_W-1:0] word_sel;
  coef_row_t                   coef_nxt;

  tag_t                        cf_tag_r;
  coef_row_t                   cf_row_r;
  frac_t                       cf_u_r;

  assign word_sel = bank_rdata[rd_tag_r.bank];

  // Rows that are not evaluated run through as zero
  always_comb begin
    coef_nxt = '0;
    if (rd_tag_r.eval) begin
      coef_nxt = rd_half_r ? word_sel[COEF_WORD_W-1:ROW_BITS] : word_sel[ROW_BITS-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cf_tag_r <= '0;
    end else begin
      cf_tag_r <= rd_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cf_row_r <= coef_nxt;
    cf_u_r   <= rd_u_r;
  end

  // ==========================================================================
  // Multiply d * u
  // ==========================================================================

  logic signed [ PART_W-1:0] cf_u_lo;
  logic signed [ PART_W-1:0] cf_u_hi;

  tag_t                      m1p_tag_r;
  logic signed [PROD1_W-1:0] m1p_lo_r;
  logic signed [PROD1_W-1:0] m1p_hi_r;
  coef_t                     m1p_c_r;
  coef_t                     m1p_b_r;
  coef_t                     m1p_a_r;
  frac_t                     m1p_u_r;

  assign cf_u_lo = $signed({1'b0, cf_u_r[U_HALF-1:0]});
  assign cf_u_hi = $signed({1'b0, cf_u_r[U_W-1:U_HALF]});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1p_tag_r <= '0;
    end else begin
      m1p_tag_r <= cf_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m1p_lo_r <= PROD1_W'(cf_row_r.d) * PROD1_W'(cf_u_lo);
    m1p_hi_r <= PROD1_W'(cf_row_r.d) * PROD1_W'(cf_u_hi);
    m1p_c_r  <= cf_row_r.c;
    m1p_b_r  <= cf_row_r.b;
    m1p_a_r  <= cf_row_r.a;
    m1p_u_r  <= cf_u_r;
  end

  // ==========================================================================
  // t3 + (c << 4)
  // ==========================================================================

  // Adding c << 20 before the shift gives floor(d * u / 2^16) + (c << 4)
  logic signed [SUM1_W-1:0] sum1;

  tag_t                     m1s_tag_r;
  logic signed [  S3_W-1:0] m1s_r;
  coef_t                    m1s_b_r;
  coef_t                    m1s_a_r;
  frac_t                    m1s_u_r;

  assign sum1 = (SUM1_W'(m1p_hi_r) <<< U_HALF) + SUM1_W'(m1p_lo_r)
              + (SUM1_W'(m1p_c_r) <<< (ALIGN + SHIFT_D));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1s_tag_r <= '0;
    end else begin
      m1s_tag_r <= m1p_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m1s_r   <= sum1[SHIFT_D+:S3_W];
    m1s_b_r <= m1p_b_r;
    m1s_a_r <= m1p_a_r;
    m1s_u_r <= m1p_u_r;
  end

  // ==========================================================================
  // Multiply by u, second step
  // ==========================================================================

  tag_t                      m2p_tag_r;
  logic signed [PROD2_W-1:0] m2p_lo_r;
  logic signed [PROD2_W-1:0] m2p_hi_r;
  coef_t                     m2p_b_r;
  coef_t                     m2p_a_r;
  frac_t                     m2p_u_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m2p_tag_r <= '0;
    end else begin
      m2p_tag_r <= m1s_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m2p_lo_r <= PROD2_W'(m1s_r) * PROD2_W'($signed({1'b0, m1s_u_r[U_HALF-1:0]}));
    m2p_hi_r <= PROD2_W'(m1s_r) * PROD2_W'($signed({1'b0, m1s_u_r[U_W-1:U_HALF]}));
    m2p_b_r  <= m1s_b_r;
    m2p_a_r  <= m1s_a_r;
    m2p_u_r  <= m1s_u_r;
  end

  // ==========================================================================
  // t2 + (b << 4)
  // ==========================================================================

  logic signed [SUM2_W-1:0] sum2;

  tag_t                     m2s_tag_r;
  logic signed [  S2_W-1:0] m2s_r;
  coef_t                    m2s_a_r;
  frac_t                    m2s_u_r;

  assign sum2 = (SUM2_W'(m2p_hi_r) <<< U_HALF) + SUM2_W'(m2p_lo_r)
              + (SUM2_W'(m2p_b_r) <<< (ALIGN + U_W));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m2s_tag_r <= '0;
    end else begin
      m2s_tag_r <= m2p_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m2s_r   <= sum2[U_W+:S2_W];
    m2s_a_r <= m2p_a_r;
    m2s_u_r <= m2p_u_r;
  end

  // ==========================================================================
  // Multiply by u, third step
  // ==========================================================================

  tag_t                      m3p_tag_r;
  logic signed [PROD3_W-1:0] m3p_lo_r;
  logic signed [PROD3_W-1:0] m3p_hi_r;
  coef_t                     m3p_a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m3p_tag_r <= '0;
    end else begin
      m3p_tag_r <= m2s_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m3p_lo_r <= PROD3_W'(m2s_r) * PROD3_W'($signed({1'b0, m2s_u_r[U_HALF-1:0]}));
    m3p_hi_r <= PROD3_W'(m2s_r) * PROD3_W'($signed({1'b0, m2s_u_r[U_W-1:U_HALF]}));
    m3p_a_r  <= m2s_a_r;
  end

  // ==========================================================================
  // h = t1 + (a << 4)
  // ==========================================================================

  logic signed [SUM3_W-1:0] sum3;

  tag_t                     m3s_tag_r;
  logic signed [   H_W-1:0] m3s_r;

  assign sum3 = (SUM3_W'(m3p_hi_r) <<< U_HALF) + SUM3_W'(m3p_lo_r)
              + (SUM3_W'(m3p_a_r) <<< (ALIGN + U_W));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m3s_tag_r <= '0;
    end else begin
      m3s_tag_r <= m3p_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m3s_r <= sum3[U_W+:H_W];
  end

  // Bits below each shift only carry into the kept part
  logic unused_sums;
  assign unused_sums = ^{sum1[SHIFT_D-1:0], sum2[U_W-1:0], sum3[U_W-1:0]};

  // ==========================================================================
  // Output
  // ==========================================================================

  hslot_t hslot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hslot_r <= '0;
    end else begin
      hslot_r.valid <= m3s_tag_r.valid;
      hslot_r.eval  <= m3s_tag_r.eval;
      hslot_r.rest  <= m3s_tag_r.rest;
      hslot_r.bank  <= m3s_tag_r.bank;
      hslot_r.slot  <= m3s_tag_r.slot;
      hslot_r.value <= HVAL_W'(m3s_r);
    end
  end

  assign o_hslot = hslot_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank_check
    property p_no_read_write_collision;
      @(posedge i_clk) disable iff (!i_rst_n) bank_wr[b] |-> !bank_rd[b];
    endproperty
    a_no_read_write_collision :
    assert property (p_no_read_write_collision);
  end

  // An owned electrode lies at or above its lane's window start
  property p_rank_in_window;
    @(posedge i_clk) disable iff (!i_rst_n)
      ctx_tag_r.eval |-> (RANK_W'(ctx_tag_r.slot) >= ctx_rank_base_r);
  endproperty
  a_rank_in_window :
  assert property (p_rank_in_window);

  property p_issue_slot_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue |-> (i_slot < SLOT_W'(N_SLOTS));
  endproperty
  a_issue_slot_in_range :
  assert property (p_issue_slot_in_range);

  // Intermediate sums fit their widths
  property p_sum1_fits;
    @(posedge i_clk) disable iff (!i_rst_n)
      m1p_tag_r.eval |-> (&sum1[SUM1_W-1:SHIFT_D+S3_W-1] || !(|sum1[SUM1_W-1:SHIFT_D+S3_W-1]));
  endproperty
  a_sum1_fits :
  assert property (p_sum1_fits);

  property p_sum2_fits;
    @(posedge i_clk) disable iff (!i_rst_n)
      m2p_tag_r.eval |-> (&sum2[SUM2_W-1:U_W+S2_W-1] || !(|sum2[SUM2_W-1:U_W+S2_W-1]));
  endproperty
  a_sum2_fits :
  assert property (p_sum2_fits);

  property p_sum3_fits;
    @(posedge i_clk) disable iff (!i_rst_n)
      m3p_tag_r.eval |-> (&sum3[SUM3_W-1:U_W+H_W-1] || !(|sum3[SUM3_W-1:U_W+H_W-1]));
  endproperty
  a_sum3_fits :
  assert property (p_sum3_fits);
`endif

endmodule
