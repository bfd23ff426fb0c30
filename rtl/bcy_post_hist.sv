// ============================================================================
// bcy_post_hist.sv : pre-emphasis history and its term of one pipeline
// ============================================================================

module bcy_post_hist
  import bcy_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  htag_t                         i_tag,
    input  logic                          i_tag_ramp,
    input  logic                          i_tag_rest,
    input  logic                          i_tag_bank,
    input  logic                          i_wr_live,
    input  logic                          i_wr_clear,
    input  logic        [     SLOT_W-1:0] i_wr_slot,
    input  wval_t                         i_wr_value,
    input  logic                          i_cal_wr_valid,
    input  logic                          i_cal_wr_bank,
    input  logic        [     SLOT_W-1:0] i_cal_wr_slot,
    input  logic signed [      FIR_W-1:0] i_cal_wr_fir0,
    input  logic signed [      FIR_W-1:0] i_cal_wr_fir1,
    input  logic signed [      FIR_W-1:0] i_cal_wr_fir2,
    output logic signed [  FIR_SUM_W-1:0] o_tap,
    output logic signed [HIST_TERM_W-1:0] o_term,
    output logic        [    N_SLOTS-1:0] o_filled
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // Each history value is cut into eight 4-bit pieces and a signed top piece
  // of 5 bits, so that every product is a 21x5 array
  localparam int unsigned N_PIECES = 9;
  localparam int unsigned PIECE_W = (WVAL_W - 1) / N_PIECES;
  localparam int unsigned PROD_W = FIR_W + PIECE_W + 1;

  typedef struct packed {
    logic signed [FIR_W-1:0] fir2;
    logic signed [FIR_W-1:0] fir1;
    logic signed [FIR_W-1:0] fir0;
  } taps_t;

  // Previous mixed values held by an electrode
  typedef enum logic [1:0] {
    DEPTH_NONE = 2'd0,
    DEPTH_ONE  = 2'd1,
    DEPTH_TWO  = 2'd2
  } depth_e;

  typedef logic signed [PIECE_W:0] piece_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic [HIST_TERM_W-1:0] term_t;

  // ==========================================================================
  // Depth and history write
  // ==========================================================================

  // The two values of a slot alternate between arrays a and b. newer_b_r
  // names the array that holds hp1, and a new value overwrites hp2.
  depth_e [N_SLOTS-1:0] depth_r;
  depth_e [N_SLOTS-1:0] depth_nxt;
  logic   [N_SLOTS-1:0] newer_b_r;
  logic   [N_SLOTS-1:0] newer_b_nxt;
  logic                 wr_to_b;
  logic                 hist_we_a;
  logic                 hist_we_b;

  always_comb begin
    wr_to_b     = 1'b0;
    depth_nxt   = depth_r;
    newer_b_nxt = newer_b_r;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (i_wr_slot == SLOT_W'(s)) begin
        wr_to_b = !newer_b_r[s];
        if (i_wr_live) begin
          depth_nxt[s]   = (depth_r[s] == DEPTH_NONE) ? DEPTH_ONE : DEPTH_TWO;
          newer_b_nxt[s] = !newer_b_r[s];
        end else if (i_wr_clear) begin
          depth_nxt[s] = DEPTH_NONE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      depth_r   <= {N_SLOTS{DEPTH_NONE}};
      newer_b_r <= '0;
    end else begin
      depth_r   <= depth_nxt;
      newer_b_r <= newer_b_nxt;
    end
  end

  // Enables are held off in reset, because the tags are not reset before the
  // first edge and a stray slot above 11 would address past the arrays
  assign hist_we_a = i_rst_n && i_wr_live && !wr_to_b;
  assign hist_we_b = i_rst_n && i_wr_live && wr_to_b;

  always_comb begin
    for (int s = 0; s < N_SLOTS; s++) begin
      o_filled[s] = depth_r[s] != DEPTH_NONE;
    end
  end

  // ==========================================================================
  // Read ahead
  // ==========================================================================

  // A resting record reads the taps of bank P
  logic   read_en;
  logic   read_bank;
  logic   cal_we;
  taps_t  cal_wr_taps;
  taps_t  rd_taps;
  wval_t  rd_hist_a;
  wval_t  rd_hist_b;
  depth_e depth_sel;
  logic   newer_b_sel;

  depth_e rd_depth_r;
  logic   rd_newer_b_r;

  assign read_en   = i_rst_n && i_tag.valid && (i_tag.eval || i_tag_rest) && !i_tag_ramp;
  assign read_bank = i_tag.eval ? i_tag.bank : i_tag_bank;
  assign cal_we    = i_rst_n && i_cal_wr_valid;

  logic unused_rest;
  assign unused_rest = i_tag.rest;

  assign cal_wr_taps.fir2 = i_cal_wr_fir2;
  assign cal_wr_taps.fir1 = i_cal_wr_fir1;
  assign cal_wr_taps.fir0 = i_cal_wr_fir0;

  bcy_ram_1r1w #(
      .WIDTH($bits(taps_t)),
      .DEPTH(POST_CAL_DEPTH)
  ) u_tap_ram (
      .i_clk  (i_clk),
      .i_we   (cal_we),
      .i_waddr(post_cal_addr(i_cal_wr_bank, i_cal_wr_slot)),
      .i_wdata(cal_wr_taps),
      .i_re   (read_en),
      .i_raddr(post_cal_addr(read_bank, i_tag.slot)),
      .o_rdata(rd_taps)
  );

  bcy_ram_1r1w #(
      .WIDTH(WVAL_W),
      .DEPTH(N_SLOTS)
  ) u_hist_a_ram (
      .i_clk  (i_clk),
      .i_we   (hist_we_a),
      .i_waddr(i_wr_slot),
      .i_wdata(i_wr_value),
      .i_re   (read_en),
      .i_raddr(i_tag.slot),
      .o_rdata(rd_hist_a)
  );

  bcy_ram_1r1w #(
      .WIDTH(WVAL_W),
      .DEPTH(N_SLOTS)
  ) u_hist_b_ram (
      .i_clk  (i_clk),
      .i_we   (hist_we_b),
      .i_waddr(i_wr_slot),
      .i_wdata(i_wr_value),
      .i_re   (read_en),
      .i_raddr(i_tag.slot),
      .o_rdata(rd_hist_b)
  );

  always_comb begin
    depth_sel   = DEPTH_NONE;
    newer_b_sel = 1'b0;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (i_tag.slot == SLOT_W'(s)) begin
        depth_sel   = depth_r[s];
        newer_b_sel = newer_b_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_depth_r   <= DEPTH_NONE;
      rd_newer_b_r <= 1'b0;
    end else begin
      rd_depth_r   <= depth_sel;
      rd_newer_b_r <= newer_b_sel;
    end
  end

  // ==========================================================================
  // Operands by depth
  // ==========================================================================

  // Depth 0 folds hp1 = hp2 = h into the current tap, and depth 1 uses hp1
  // for hp2. Both are exact, so the term matches the formula at every depth.
  // Missing values are selected away rather than multiplied by zero, so an
  // unwritten history never reaches the sum.
  wval_t                       hp_newer;
  wval_t                       hp_older;
  logic signed [FIR_SUM_W-1:0] tap_sum;

  logic signed [    FIR_W-1:0] op_fir1_r;
  logic signed [    FIR_W-1:0] op_fir2_r;
  wval_t                       op_hp1_r;
  wval_t                       op_hp2_r;
  logic signed [FIR_SUM_W-1:0] op_tap_r;

  assign hp_newer = rd_newer_b_r ? rd_hist_b : rd_hist_a;
  assign hp_older = rd_newer_b_r ? rd_hist_a : rd_hist_b;
  assign tap_sum  = FIR_SUM_W'(rd_taps.fir0) + FIR_SUM_W'(rd_taps.fir1) + FIR_SUM_W'(rd_taps.fir2);

  always_ff @(posedge i_clk) begin
    op_fir1_r <= rd_taps.fir1;
    op_fir2_r <= rd_taps.fir2;
    case (rd_depth_r)
      DEPTH_NONE: begin
        op_hp1_r <= '0;
        op_hp2_r <= '0;
        op_tap_r <= tap_sum;
      end
      DEPTH_ONE: begin
        op_hp1_r <= hp_newer;
        op_hp2_r <= hp_newer;
        op_tap_r <= FIR_SUM_W'(rd_taps.fir0);
      end
      default: begin
        op_hp1_r <= hp_newer;
        op_hp2_r <= hp_older;
        op_tap_r <= FIR_SUM_W'(rd_taps.fir0);
      end
    endcase
  end

  // ==========================================================================
  // Partial products
  // ==========================================================================

  piece_t                      hp1_piece[N_PIECES];
  piece_t                      hp2_piece[N_PIECES];

  prod_t                       pp_hp1_r [N_PIECES];
  prod_t                       pp_hp2_r [N_PIECES];
  logic signed [FIR_SUM_W-1:0] pp_tap_r;

  // Low pieces are unsigned, the top piece carries the sign
  always_comb begin
    for (int i = 0; i < N_PIECES - 1; i++) begin
      hp1_piece[i] = $signed({1'b0, op_hp1_r[i*PIECE_W+:PIECE_W]});
      hp2_piece[i] = $signed({1'b0, op_hp2_r[i*PIECE_W+:PIECE_W]});
    end
    hp1_piece[N_PIECES-1] = $signed(op_hp1_r[WVAL_W-1-:PIECE_W+1]);
    hp2_piece[N_PIECES-1] = $signed(op_hp2_r[WVAL_W-1-:PIECE_W+1]);
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_PIECES; i++) begin
      pp_hp1_r[i] <= PROD_W'(op_fir1_r) * PROD_W'(hp1_piece[i]);
      pp_hp2_r[i] <= PROD_W'(op_fir2_r) * PROD_W'(hp2_piece[i]);
    end
    pp_tap_r <= op_tap_r;
  end

  // ==========================================================================
  // Carry-save sum
  // ==========================================================================

  term_t       [2*N_PIECES-1:0] cs_in;
  term_t                        cs_sum;
  term_t                        cs_carry;
  term_t                        cs_sum_r;
  term_t                        cs_carry_r;
  logic signed [ FIR_SUM_W-1:0] cs_tap_r;

  always_comb begin
    for (int i = 0; i < N_PIECES; i++) begin
      cs_in[i]          = HIST_TERM_W'(pp_hp1_r[i]) << (i * PIECE_W);
      cs_in[i+N_PIECES] = HIST_TERM_W'(pp_hp2_r[i]) << (i * PIECE_W);
    end
  end

  // Eighteen terms in six carry-save levels
  bcy_csa_tree #(
      .W   (HIST_TERM_W),
      .N_IN(2 * N_PIECES)
  ) u_tree (
      .i_ops  (cs_in),
      .o_sum  (cs_sum),
      .o_carry(cs_carry)
  );

  always_ff @(posedge i_clk) begin
    cs_sum_r   <= cs_sum;
    cs_carry_r <= cs_carry;
    cs_tap_r   <= pp_tap_r;
  end

  // ==========================================================================
  // History term
  // ==========================================================================

  // |f1 * hp1 + f2 * hp2| is at most 2^57, so the sum modulo 2^59 is exact
  logic signed [HIST_TERM_W-1:0] term_r;
  logic signed [  FIR_SUM_W-1:0] tap_r;

  always_ff @(posedge i_clk) begin
    term_r <= cs_sum_r + cs_carry_r;
    tap_r  <= cs_tap_r;
  end

  assign o_term = term_r;
  assign o_tap  = tap_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The write of a slot comes one cycle after its record's input stage
  localparam int unsigned WRITE_LAG = HIST_LEAD + 1;

  // Tags of the reads made in the last WRITE_LAG cycles, newest first
  logic [WRITE_LAG-1:0]             look_valid_r;
  logic [WRITE_LAG-1:0][SLOT_W-1:0] look_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= '0;
      look_slot_r  <= '0;
    end else begin
      look_valid_r <= {look_valid_r[WRITE_LAG-2:0], i_tag.valid};
      look_slot_r  <= {look_slot_r[WRITE_LAG-2:0], i_tag.slot};
    end
  end

  logic read_before_write;

  always_comb begin
    read_before_write = 1'b0;
    for (int k = 0; k < WRITE_LAG; k++) begin
      if (look_valid_r[k] && (look_slot_r[k] == i_tag.slot)) begin
        read_before_write = 1'b1;
      end
    end
  end

  // A slot's history is read only after the write of its previous frame,
  // which comes with the value of a read made WRITE_LAG cycles before
  property p_read_after_write;
    @(posedge i_clk) disable iff (!i_rst_n) i_tag.valid |-> !read_before_write;
  endproperty
  a_read_after_write :
  assert property (p_read_after_write);

  property p_write_matches_read;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_live || i_wr_clear)
      |-> look_valid_r[WRITE_LAG-1] && (look_slot_r[WRITE_LAG-1] == i_wr_slot);
  endproperty
  a_write_matches_read :
  assert property (p_write_matches_read);

  logic depth_bad;

  always_comb begin
    depth_bad = 1'b0;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (!(depth_r[s] inside {DEPTH_NONE, DEPTH_ONE, DEPTH_TWO})) begin
        depth_bad = 1'b1;
      end
    end
  end

  property p_depth_known;
    @(posedge i_clk) disable iff (!i_rst_n) !depth_bad;
  endproperty
  a_depth_known :
  assert property (p_depth_known);
`endif

endmodule
