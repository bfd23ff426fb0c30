// ============================================================================
// bcy_lane_fault.sv : per-lane fault counts onto one fault port
// ============================================================================

module bcy_lane_fault
  import bcy_pkg::*;
#(
    parameter int unsigned N_KINDS = 1,
    // Code of each kind, kind 0 offered first
    parameter logic [N_KINDS-1:0][$bits(fault_e)-1:0] CODES = FLT_ENDPOINT
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic   [         N_KINDS-1:0][N_LANES-1:0] i_post,
    output logic                                       o_fault_valid,
    output fault_t                                     o_fault,
    input  logic                                       i_fault_ready,
    output logic   [FAULT_SRC_DROP_W-1:0]              o_drops
);

  // Up to three faults wait per lane and kind. A lane start cannot wait for
  // its fault, so a post that finds its count full is dropped here and shown
  // on o_drops in the next cycle.
  localparam int unsigned WAIT_W = 2;

  typedef logic [WAIT_W-1:0] wait_t;

  wait_t [N_KINDS-1:0][N_LANES-1:0] count_r;
  wait_t [N_KINDS-1:0][N_LANES-1:0] count_nxt;
  logic  [N_KINDS-1:0][N_LANES-1:0] pend;
  logic  [N_KINDS-1:0]              waiting;
  lane_t [N_KINDS-1:0]              last_r;
  lane_t [N_KINDS-1:0]              last_nxt;
  logic  [N_KINDS-1:0][N_LANES-1:0] pick;
  lane_t [N_KINDS-1:0]              pick_lane;
  logic  [N_KINDS-1:0]              take;
  logic  [N_KINDS-1:0][N_LANES-1:0] full;
  logic  [N_KINDS-1:0][N_LANES-1:0] leave;
  logic  [N_KINDS-1:0][N_LANES-1:0] accept;
  logic                             valid_r;
  logic                             valid_nxt;
  logic                             load;

  // ==========================================================================
  // Round robin per kind from the lane after the last one sent
  // ==========================================================================

  always_comb begin
    lane_t idx;
    for (int k = 0; k < N_KINDS; k++) begin
      for (int l = 0; l < N_LANES; l++) begin
        pend[k][l] = count_r[k][l] != '0;
      end
      waiting[k]   = pend[k] != '0;
      pick[k]      = '0;
      pick_lane[k] = '0;
      for (int i = N_LANES; i >= 1; i--) begin
        idx = last_r[k] + lane_t'(i);
        if (pend[k][idx]) begin
          pick[k]      = '0;
          pick[k][idx] = 1'b1;
          pick_lane[k] = idx;
        end
      end
    end
  end

  // ==========================================================================
  // Kind order
  // ==========================================================================

  // The first kind with a waiting fault is loaded. A fault already in the
  // output register is never replaced before it is accepted, even by a kind
  // ahead of it.
  always_comb begin
    logic ahead;
    ahead = 1'b0;
    for (int k = 0; k < N_KINDS; k++) begin
      take[k] = waiting[k] && !ahead;
      ahead   = ahead || waiting[k];
    end
  end

  assign load = (!valid_r || i_fault_ready) && (waiting != '0);

  // ==========================================================================
  // Counts and round-robin state
  // ==========================================================================

  // A full count that sends a fault in the same cycle still takes the post
  always_comb begin
    for (int k = 0; k < N_KINDS; k++) begin
      for (int l = 0; l < N_LANES; l++) begin
        full[k][l]      = count_r[k][l] == '1;
        leave[k][l]     = load && take[k] && pick[k][l];
        accept[k][l]    = i_post[k][l] && (!full[k][l] || leave[k][l]);
        count_nxt[k][l] = count_r[k][l] + wait_t'(accept[k][l]) - wait_t'(leave[k][l]);
      end
      last_nxt[k] = (load && take[k]) ? pick_lane[k] : last_r[k];
    end
    valid_nxt = load || (valid_r && !i_fault_ready);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      valid_r <= 1'b0;
      last_r  <= '0;
    end else begin
      count_r <= count_nxt;
      valid_r <= valid_nxt;
      last_r  <= last_nxt;
    end
  end

  assign o_fault_valid = valid_r;

  // ==========================================================================
  // Drop count
  // ==========================================================================

  if (N_KINDS * N_LANES >= 2 ** FAULT_SRC_DROP_W) begin : g_drop_width_check
    $error("bcy_lane_fault: %0d counts overflow the drop count", N_KINDS * N_LANES);
  end

  logic [FAULT_SRC_DROP_W-1:0] full_posts;
  logic                        full_leave;
  logic [FAULT_SRC_DROP_W-1:0] drops_r;

  // The send depends on the arbiter's ready, which arrives late, so it only
  // selects between the two counts
  always_comb begin
    full_posts = '0;
    full_leave = 1'b0;
    for (int k = 0; k < N_KINDS; k++) begin
      for (int l = 0; l < N_LANES; l++) begin
        full_posts = full_posts + FAULT_SRC_DROP_W'(i_post[k][l] && full[k][l]);
        full_leave = full_leave || (i_post[k][l] && full[k][l] && leave[k][l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_r <= '0;
    end else if (full_leave) begin
      drops_r <= full_posts - FAULT_SRC_DROP_W'(1);
    end else begin
      drops_r <= full_posts;
    end
  end

  assign o_drops = drops_r;

  // ==========================================================================
  // Output register
  // ==========================================================================

  if (N_KINDS == 1) begin : g_one_kind

    // The last lane sent is the lane on offer
    assign o_fault.code  = fault_e'(CODES[0]);
    assign o_fault.index = FAULT_INDEX_W'(last_r[0]);

  end else begin : g_kinds

    fault_t fault_r;
    fault_t fault_nxt;

    always_comb begin
      fault_nxt = fault_r;
      for (int k = 0; k < N_KINDS; k++) begin
        if (load && take[k]) begin
          fault_nxt = '{code: fault_e'(CODES[k]), index: FAULT_INDEX_W'(pick_lane[k])};
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fault_r <= '{code: fault_e'(CODES[0]), index: '0};
      end else begin
        fault_r <= fault_nxt;
      end
    end

    assign o_fault = fault_r;

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n

  property p_fault_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_fault_valid && !i_fault_ready |=> o_fault_valid && $stable(
        o_fault
    );
  endproperty
  a_fault_held :
  assert property (p_fault_held);

  // Count and drops that each cycle's posts call for
  logic  [FAULT_SRC_DROP_W-1:0]              drops_seen;
  logic  [FAULT_SRC_DROP_W-1:0]              drops_seen_r;
  wait_t [         N_KINDS-1:0][N_LANES-1:0] count_want_r;

  always_comb begin
    drops_seen = '0;
    for (int k = 0; k < N_KINDS; k++) begin
      for (int l = 0; l < N_LANES; l++) begin
        if (i_post[k][l] && (count_r[k][l] == '1) && !leave[k][l]) begin
          drops_seen = drops_seen + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    drops_seen_r <= drops_seen;
    for (int k = 0; k < N_KINDS; k++) begin
      for (int l = 0; l < N_LANES; l++) begin
        count_want_r[k][l] <= count_r[k][l] + 1'b1 - wait_t'(leave[k][l]);
      end
    end
  end

  property p_drops_shown;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n |=> o_drops == drops_seen_r;
  endproperty
  a_drops_shown :
  assert property (p_drops_shown);

  for (genvar k = 0; k < N_KINDS; k++) begin : g_kind_check
    for (genvar l = 0; l < N_LANES; l++) begin : g_lane_check
      property p_post_counted;
        @(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && i_post[k][l] && (count_r[k][l] != '1 || leave[k][l]) |=>
            count_r[k][l] == count_want_r[k][l];
      endproperty
      a_post_counted :
      assert property (p_post_counted);

      property p_count_no_wrap;
        @(posedge i_clk) disable iff (!i_rst_n)
          i_rst_n && (count_r[k][l] == '1) |=> count_r[k][l] != '0;
      endproperty
      a_count_no_wrap :
      assert property (p_count_no_wrap);
    end
  end
`endif

endmodule
