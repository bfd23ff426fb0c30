// ============================================================================
// bcy_lane_fault_props.sv : fault port, waiting limit and drop count
// ============================================================================

module bcy_lane_fault_props
  import bcy_pkg::*;
#(
    parameter int unsigned N_KINDS = 1,
    parameter logic [N_KINDS-1:0][$bits(fault_e)-1:0] CODES = FLT_ENDPOINT
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic   [         N_KINDS-1:0][N_LANES-1:0] i_post,
    input logic                                       i_fault_valid,
    input fault_t                                     i_fault,
    input logic                                       i_fault_ready,
    input logic   [FAULT_SRC_DROP_W-1:0]              i_drops
);

  localparam int unsigned MAX_WAIT = 3;
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned TOTAL_W = 6;

  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [TOTAL_W-1:0] total_t;

  // ==========================================================================
  // Offer register
  // ==========================================================================

  logic   valid_r;
  logic   taken_r;
  fault_t fault_r;
  logic   fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      taken_r <= 1'b0;
      fault_r <= '0;
    end else begin
      valid_r <= i_fault_valid;
      taken_r <= i_fault_valid && i_fault_ready;
      fault_r <= i_fault;
    end
  end

  // A fault that appears on the port was loaded in the cycle before
  assign fresh = i_fault_valid && (!valid_r || taken_r);

  logic [N_KINDS-1:0][N_LANES-1:0] shown;
  logic [N_KINDS-1:0][N_LANES-1:0] loaded;
  logic                            legal;

  always_comb begin
    legal = 1'b0;
    for (int k = 0; k < N_KINDS; k++) begin
      if (i_fault.code == fault_e'(CODES[k])) begin
        legal = 1'b1;
      end
      for (int l = 0; l < N_LANES; l++) begin
        shown[k][l] = i_fault_valid && (i_fault.code == fault_e'(CODES[k]))
                   && (32'(i_fault.index) == l);
      end
    end
    legal  = legal && (32'(i_fault.index) < N_LANES);
    loaded = fresh ? shown : '0;
  end

  // ==========================================================================
  // Waiting faults
  // ==========================================================================

  // The model runs one cycle behind the port, because a load shows only as
  // the offer of the next cycle. Both wait_r and post_r belong to the last
  // cycle, and wait_now is the count of this one.
  logic        [N_KINDS-1:0][N_LANES-1:0] post_r;
  wait_t       [N_KINDS-1:0][N_LANES-1:0] wait_r;
  wait_t       [N_KINDS-1:0][N_LANES-1:0] wait_now;
  logic        [N_KINDS-1:0][N_LANES-1:0] dropped;
  logic        [N_KINDS-1:0][N_LANES-1:0] phantom;
  logic        [N_KINDS-1:0][N_LANES-1:0] over;
  int unsigned                            drop_count;

  always_comb begin
    drop_count = 0;
    for (int k = 0; k < N_KINDS; k++) begin
      for (int l = 0; l < N_LANES; l++) begin
        dropped[k][l] = post_r[k][l] && (32'(wait_r[k][l]) == MAX_WAIT) && !loaded[k][l];
        phantom[k][l] = loaded[k][l] && (wait_r[k][l] == '0) && !post_r[k][l];
        wait_now[k][l] = wait_r[k][l] + wait_t'(post_r[k][l]) - wait_t'(dropped[k][l])
                       - wait_t'(loaded[k][l]);
        over[k][l] = 32'(wait_now[k][l]) > MAX_WAIT;
        drop_count = drop_count + 32'(dropped[k][l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_r <= '0;
      wait_r <= '0;
    end else begin
      post_r <= i_post;
      wait_r <= wait_now;
    end
  end

  // ==========================================================================
  // Counts from reset
  // ==========================================================================

  // Posts and accepts count the cycles before this one, drops those before
  // the last one. The sums are compared modulo 2^TOTAL_W.
  total_t [N_KINDS-1:0][N_LANES-1:0] posts_r;
  total_t [N_KINDS-1:0][N_LANES-1:0] accepts_r;
  total_t [N_KINDS-1:0][N_LANES-1:0] drops_r;
  logic   [N_KINDS-1:0][N_LANES-1:0] unbalanced;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      posts_r   <= '0;
      accepts_r <= '0;
      drops_r   <= '0;
    end else begin
      for (int k = 0; k < N_KINDS; k++) begin
        for (int l = 0; l < N_LANES; l++) begin
          posts_r[k][l]   <= posts_r[k][l] + total_t'(i_post[k][l]);
          accepts_r[k][l] <= accepts_r[k][l] + total_t'(shown[k][l] && i_fault_ready);
          drops_r[k][l]   <= drops_r[k][l] + total_t'(dropped[k][l]);
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < N_KINDS; k++) begin
      for (int l = 0; l < N_LANES; l++) begin
        unbalanced[k][l] = posts_r[k][l] != accepts_r[k][l] + drops_r[k][l]
            + total_t'(dropped[k][l]) + total_t'(wait_now[k][l]) + total_t'(shown[k][l]);
      end
    end
  end

  // ==========================================================================
  // Load order
  // ==========================================================================

  // Lane last loaded of each kind, lane 0 after reset
  lane_t [N_KINDS-1:0] last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else begin
      for (int k = 0; k < N_KINDS; k++) begin
        for (int l = 0; l < N_LANES; l++) begin
          if (loaded[k][l]) begin
            last_r[k] <= lane_t'(l);
          end
        end
      end
    end
  end

  // A load passed over a fault that waited in the load cycle of an earlier
  // kind, or of a lane that the round robin reaches first
  logic [N_KINDS-1:0][N_LANES-1:0] kind_skipped;
  logic [N_KINDS-1:0][N_LANES-1:0] lane_skipped;

  always_comb begin
    for (int k = 0; k < N_KINDS; k++) begin
      for (int l = 0; l < N_LANES; l++) begin
        lane_t turn;
        lane_t other;
        turn = lane_t'(l) - last_r[k] - lane_t'(1);
        kind_skipped[k][l] = 1'b0;
        lane_skipped[k][l] = 1'b0;
        for (int j = 0; j < k; j++) begin
          if (wait_r[j] != '0) begin
            kind_skipped[k][l] = loaded[k][l];
          end
        end
        for (int m = 0; m < N_LANES; m++) begin
          other = lane_t'(m) - last_r[k] - lane_t'(1);
          if ((other < turn) && (wait_r[k][m] != '0)) begin
            lane_skipped[k][l] = loaded[k][l];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_offer_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phantom == '0);

  a_wait_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) over == '0);

  a_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_drops) == drop_count);

  a_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unbalanced == '0);

  a_kind_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kind_skipped == '0);

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_skipped == '0);

`ifdef FORMAL
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !valid_r || taken_r || (i_fault_valid && (i_fault == fault_r)));

  a_offer_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fault_valid || legal);
`else
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && !taken_r |-> i_fault_valid && (i_fault == fault_r));

  a_offer_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fault_valid |-> legal);
`endif

endmodule

bind bcy_lane_fault bcy_lane_fault_props #(
    .N_KINDS(N_KINDS),
    .CODES  (CODES)
) u_lane_fault_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_post       (i_post),
    .i_fault_valid(o_fault_valid),
    .i_fault      (o_fault),
    .i_fault_ready(i_fault_ready),
    .i_drops      (o_drops)
);
