// ============================================================================
// bcy_lane_fault.sv : per-lane fault counts onto one fault port
// ============================================================================

module bcy_lane_fault
  import bcy_pkg::*;
#(
    parameter fault_e CODE = FLT_ENDPOINT
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic   [N_LANES-1:0] i_post,
    output logic                 o_fault_valid,
    output fault_t               o_fault,
    input  logic                 i_fault_ready
);

  // A lane posts at most once per primitive, three frames apart, so three
  // waiting faults per lane cover the slowest round-robin service
  localparam int unsigned WAIT_W = 2;

  typedef logic [WAIT_W-1:0] wait_t;

  wait_t [N_LANES-1:0] count_r;
  wait_t [N_LANES-1:0] count_nxt;
  logic  [N_LANES-1:0] pend;
  logic                valid_r;
  logic                valid_nxt;
  lane_t               lane_r;
  lane_t               lane_nxt;
  logic                load;
  logic  [N_LANES-1:0] pick;
  lane_t               pick_lane;

  // ==========================================================================
  // Round robin from the lane after the last one sent
  // ==========================================================================

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      pend[l] = count_r[l] != '0;
    end
  end

  always_comb begin
    lane_t idx;
    pick      = '0;
    pick_lane = '0;
    for (int i = N_LANES; i >= 1; i--) begin
      idx = lane_r + lane_t'(i);
      if (pend[idx]) begin
        pick      = '0;
        pick[idx] = 1'b1;
        pick_lane = idx;
      end
    end
  end

  assign load = (!valid_r || i_fault_ready) && (pend != '0);

  // ==========================================================================
  // Counts and output register
  // ==========================================================================

  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      count_nxt[l] = count_r[l] + wait_t'(i_post[l]) - wait_t'(load && pick[l]);
    end
    valid_nxt = valid_r && !i_fault_ready;
    lane_nxt  = lane_r;
    if (load) begin
      valid_nxt = 1'b1;
      lane_nxt  = pick_lane;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      valid_r <= 1'b0;
      lane_r  <= '0;
    end else begin
      count_r <= count_nxt;
      valid_r <= valid_nxt;
      lane_r  <= lane_nxt;
    end
  end

  assign o_fault_valid = valid_r;
  assign o_fault.code  = CODE;
  assign o_fault.index = FAULT_INDEX_W'(lane_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_fault_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_fault_valid && !i_fault_ready |=> o_fault_valid && $stable(
        o_fault
    );
  endproperty
  a_fault_held :
  assert property (p_fault_held);

  for (genvar l = 0; l < N_LANES; l++) begin : g_check
    property p_no_fault_lost;
      @(posedge i_clk) disable iff (!i_rst_n) i_post[l] |-> count_r[l] != '1 || (load && pick[l]);
    endproperty
    a_no_fault_lost :
    assert property (p_no_fault_lost);
  end
`endif

endmodule
