// ============================================================================
// bcy_traj_fault.sv : endpoint and short-segment faults onto one port
// ============================================================================

module bcy_traj_fault
  import bcy_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic   [N_LANES-1:0] i_endpoint,
    input  logic   [N_LANES-1:0] i_short,
    output logic                 o_fault_valid,
    output fault_t               o_fault,
    input  logic                 i_fault_ready
);

  // A lane posts each kind at most once per primitive, three frames apart,
  // so three waiting faults per lane and kind cover the slowest service
  localparam int unsigned WAIT_W = 2;
  localparam int unsigned N_KINDS = 2;
  localparam int unsigned KIND_ENDPOINT = 0;
  localparam int unsigned KIND_SHORT = 1;

  typedef logic [WAIT_W-1:0] wait_t;

  wait_t  [N_KINDS-1:0][N_LANES-1:0] count_r;
  wait_t  [N_KINDS-1:0][N_LANES-1:0] count_nxt;
  logic   [N_KINDS-1:0][N_LANES-1:0] post;
  logic   [N_KINDS-1:0][N_LANES-1:0] pend;
  lane_t  [N_KINDS-1:0]              last_r;
  lane_t  [N_KINDS-1:0]              last_nxt;
  logic   [N_KINDS-1:0][N_LANES-1:0] pick;
  lane_t  [N_KINDS-1:0]              pick_lane;
  logic                              valid_r;
  logic                              valid_nxt;
  fault_t                            fault_r;
  fault_t                            fault_nxt;
  logic                              load;
  logic                              load_kind;

  assign post[KIND_ENDPOINT] = i_endpoint;
  assign post[KIND_SHORT]    = i_short;

  // ==========================================================================
  // Round robin per kind from the lane after the last one sent
  // ==========================================================================

  always_comb begin
    lane_t idx;
    for (int k = 0; k < N_KINDS; k++) begin
      for (int l = 0; l < N_LANES; l++) begin
        pend[k][l] = count_r[k][l] != '0;
      end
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

  assign load      = (!valid_r || i_fault_ready) && (pend != '0);
  assign load_kind = pend[KIND_ENDPOINT] == '0;

  // ==========================================================================
  // Counts and output register
  // ==========================================================================

  always_comb begin
    for (int k = 0; k < N_KINDS; k++) begin
      for (int l = 0; l < N_LANES; l++) begin
        count_nxt[k][l] = count_r[k][l] + wait_t'(post[k][l])
                        - wait_t'(load && load_kind == k[0] && pick[k][l]);
      end
    end
    valid_nxt = valid_r && !i_fault_ready;
    fault_nxt = fault_r;
    last_nxt  = last_r;
    if (load) begin
      valid_nxt           = 1'b1;
      fault_nxt.code      = load_kind ? FLT_SHORT_SEGMENT : FLT_ENDPOINT;
      fault_nxt.index     = FAULT_INDEX_W'(pick_lane[load_kind]);
      last_nxt[load_kind] = pick_lane[load_kind];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      valid_r <= 1'b0;
      fault_r <= '{code: FLT_ENDPOINT, index: '0};
      last_r  <= '0;
    end else begin
      count_r <= count_nxt;
      valid_r <= valid_nxt;
      fault_r <= fault_nxt;
      last_r  <= last_nxt;
    end
  end

  assign o_fault_valid = valid_r;
  assign o_fault       = fault_r;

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

  for (genvar k = 0; k < N_KINDS; k++) begin : g_kind
    for (genvar l = 0; l < N_LANES; l++) begin : g_lane
      property p_no_fault_lost;
        @(posedge i_clk) disable iff (!i_rst_n)
          post[k][l] |-> count_r[k][l] != '1 || (load && load_kind == k[0] && pick[k][l]);
      endproperty
      a_no_fault_lost :
      assert property (p_no_fault_lost);
    end
  end
`endif

endmodule
