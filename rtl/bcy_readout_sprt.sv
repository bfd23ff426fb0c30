// ============================================================================
// bcy_readout_sprt.sv : LLR updates and thresholds of one channel
// ============================================================================

module bcy_readout_sprt
  import bcy_pkg::*;
#(
    localparam int unsigned N_CTX = 2
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic        [WEIGHT_W-1:0]              i_w1,
    input  logic        [WEIGHT_W-1:0]              i_w0,
    input  logic signed [   LLR_W-1:0]              i_thr_bright,
    input  logic signed [   LLR_W-1:0]              i_thr_dark,
    input  logic                                    i_abort,
    input  logic        [   N_CTX-1:0]              i_open,
    input  logic        [   N_CTX-1:0]              i_live,
    input  logic        [   N_CTX-1:0]              i_aborted,
    input  logic        [   N_CTX-1:0]              i_closing,
    input  logic        [   N_CTX-1:0][COUNT_W-1:0] i_count,
    input  logic        [   N_CTX-1:0]              i_gate_open,
    input  logic        [   N_CTX-1:0]              i_last,
    output result_e                                 o_result,
    output logic                                    o_timeout,
    output logic                                    o_ctx,
    output logic                                    o_last
);

  // Two guard bits above the LLR before saturation
  localparam int unsigned SUM_W = LLR_W + 2;

  localparam logic signed [SUM_W-1:0] LLR_MAX = SUM_W'((1 << (LLR_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] LLR_MIN = -SUM_W'(1 << (LLR_W - 1));

  // ==========================================================================
  // Zone copy
  // ==========================================================================

  // The weights feed a multiplier and the thresholds a compare, so both start
  // at a flop. The copy trails a commit by one cycle.
  logic        [WEIGHT_W-1:0] w1_r;
  logic        [WEIGHT_W-1:0] w0_r;
  logic signed [   LLR_W-1:0] thr_bright_r;
  logic signed [   LLR_W-1:0] thr_dark_r;

  always_ff @(posedge i_clk) begin
    w1_r         <= i_w1;
    w0_r         <= i_w0;
    thr_bright_r <= i_thr_bright;
    thr_dark_r   <= i_thr_dark;
  end

  // ==========================================================================
  // Captures
  // ==========================================================================

  // A closing interval is captured, and the capture enters the pipeline in
  // the next cycle. When both contexts close in one tick, context 1 waits a
  // cycle in the second capture register, and is dropped there if it was
  // aborted, because the abort can free it and a new window fill it before
  // the capture moves on.
  //
  // The context's LLR is captured with its count, which keeps the context
  // select off the subtract. It cannot change before the capture is used,
  // because a context updates it only from its own previous capture.
  typedef struct packed {
    logic                    ctx;
    logic [COUNT_W-1:0]      count;
    logic                    open;
    logic                    last;
    logic signed [LLR_W-1:0] llr;
  } capture_t;

  logic signed [N_CTX-1:0][LLR_W-1:0] llr_r;
  logic        [N_CTX-1:0]            any_open_r;
  capture_t    [N_CTX-1:0]            closed;
  logic                               cap_valid_r;
  capture_t                           cap_r;
  logic                               cap2_valid_r;
  capture_t                           cap2_r;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      closed[c] = '{
          ctx: 1'(c),
          count: i_count[c],
          open: i_gate_open[c],
          last: i_last[c],
          llr: llr_r[c]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r  <= 1'b0;
      cap2_valid_r <= 1'b0;
    end else begin
      cap_valid_r  <= (i_closing != '0) || (cap2_valid_r && !i_aborted[1]);
      cap2_valid_r <= (i_closing == '1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_closing[0]) begin
      cap_r <= closed[0];
    end else if (i_closing[1]) begin
      cap_r <= closed[1];
    end else begin
      cap_r <= cap2_r;
    end
    cap2_r <= closed[1];
  end

  // ==========================================================================
  // LLR pipeline
  // ==========================================================================

  // Product over two 8x8 halves beside LLR - W0, then the saturated sum, then
  // the thresholds
  logic                        s1_take;
  logic                        s1_valid_r;
  logic                        s1_ctx_r;
  logic                        s1_open_r;
  logic                        s1_last_r;
  logic        [2*COUNT_W-1:0] s1_prod_lo_r;
  logic        [2*COUNT_W-1:0] s1_prod_hi_r;
  logic signed [    SUM_W-1:0] s1_base_r;
  logic signed [    SUM_W-1:0] s2_sum;
  logic signed [    LLR_W-1:0] s2_sat;
  logic                        s2_valid_r;
  logic                        s2_ctx_r;
  logic                        s2_open_r;
  logic                        s2_last_r;
  logic                        s2_any_r;
  logic signed [    LLR_W-1:0] s2_llr_r;
  logic                        s3_live;
  result_e                     s3_result;

  assign s1_take = cap_valid_r && !i_aborted[cap_r.ctx] && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s1_take;
      s2_valid_r <= s1_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_ctx_r     <= cap_r.ctx;
    s1_open_r    <= cap_r.open;
    s1_last_r    <= cap_r.last;
    s1_prod_lo_r <= cap_r.count * w1_r[COUNT_W-1:0];
    s1_prod_hi_r <= cap_r.count * w1_r[WEIGHT_W-1:COUNT_W];
    s1_base_r    <= SUM_W'($signed(cap_r.llr)) - $signed(SUM_W'(w0_r));
  end

  assign s2_sum = s1_base_r + $signed(
      {2'b00, s1_prod_hi_r, COUNT_W'(0)}
  ) + $signed(
      SUM_W'(s1_prod_lo_r)
  );

  always_comb begin
    if (s2_sum > LLR_MAX) begin
      s2_sat = LLR_MAX[LLR_W-1:0];
    end else if (s2_sum < LLR_MIN) begin
      s2_sat = LLR_MIN[LLR_W-1:0];
    end else begin
      s2_sat = s2_sum[LLR_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ctx_r  <= s1_ctx_r;
    s2_open_r <= s1_open_r;
    s2_last_r <= s1_last_r;
    s2_any_r  <= any_open_r[s1_ctx_r] || s1_open_r;
    s2_llr_r  <= s1_open_r ? s2_sat : llr_r[s1_ctx_r];
  end

  // Per-context LLR
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CTX; c++) begin
      if (i_open[c]) begin
        llr_r[c]      <= '0;
        any_open_r[c] <= 1'b0;
      end else if (s1_valid_r && (s1_ctx_r == 1'(c)) && s1_open_r) begin
        llr_r[c]      <= s2_sat;
        any_open_r[c] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Thresholds
  // ==========================================================================

  // Checked only after an update, bright first
  assign s3_live = s2_valid_r && !i_abort && !i_aborted[s2_ctx_r] && i_live[s2_ctx_r];

  always_comb begin
    s3_result = RES_NONE;
    if (s3_live) begin
      if (s2_open_r && (s2_llr_r >= thr_bright_r)) begin
        s3_result = RES_BRIGHT;
      end else if (s2_open_r && (s2_llr_r <= thr_dark_r)) begin
        s3_result = RES_DARK;
      end else if (s2_last_r) begin
        s3_result = s2_any_r ? RES_UNDECIDED : RES_TIMEOUT;
      end
    end
  end

  // TIMEOUT needs no threshold compare, because an open interval also sets
  // s2_any_r. The readout offers its fault from this flag to keep the compare
  // off the fault arbiter path.
  assign o_result  = s3_result;
  assign o_timeout = s3_live && s2_last_r && !s2_any_r;
  assign o_ctx     = s2_ctx_r;
  assign o_last    = s2_last_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_capture_taken;
    @(posedge i_clk) i_rst_n && (i_closing != '0) |-> !cap2_valid_r;
  endproperty
  a_capture_taken :
  assert property (p_capture_taken);

  property p_timeout_result;
    @(posedge i_clk) i_rst_n |-> o_timeout == (o_result == RES_TIMEOUT);
  endproperty
  a_timeout_result :
  assert property (p_timeout_result);
`endif

endmodule
