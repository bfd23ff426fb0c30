// ============================================================================
// bcy_traj_props.sv : wait of a refill at the segment port
// ============================================================================

module bcy_traj_props
  import bcy_pkg::*;
#(
    parameter int unsigned NUM_LANES = N_LANES,
    parameter int unsigned NUM_BANKS = 2
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_sample,
    input logic  [NUM_LANES-1:0] i_go,
    input logic  [NUM_LANES-1:0] i_fetch_req,
    input logic  [NUM_LANES-1:0] i_fetch_bank,
    input logic  [NUM_LANES-1:0] i_fetch_grant,
    input logic  [NUM_BANKS-1:0] i_bank_wr,
    // Round-robin pointers, read by the helper of the proof only
    /* verilator lint_off UNUSEDSIGNAL */
    input lane_t [NUM_BANKS-1:0] i_fetch_next
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned WAIT_W = 4;

  // A refill waits at most one cycle for each other lane and none for a
  // staging read
  localparam int unsigned REFILL_WAIT = NUM_LANES - 1;

  typedef logic [WAIT_W-1:0] wait_t;

  // ==========================================================================
  // Wait of each lane's refill
  // ==========================================================================

  // A go ends the lane's request and may raise a new one on another bank in
  // the next cycle, so the count starts again there
  logic  [NUM_LANES-1:0] go_now;
  logic  [NUM_LANES-1:0] held;
  wait_t [NUM_LANES-1:0] wait_r;
  logic  [NUM_LANES-1:0] held_r;
  logic  [NUM_LANES-1:0] bank_r;

  assign go_now = i_sample ? i_go : '0;
  assign held   = i_fetch_req & ~i_fetch_grant & ~go_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      held_r <= '0;
      bank_r <= '0;
    end else begin
      held_r <= held;
      bank_r <= i_fetch_bank;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!held[l]) begin
          wait_r[l] <= '0;
        end else if (wait_r[l] != '1) begin
          wait_r[l] <= wait_r[l] + wait_t'(1);
        end
      end
    end
  end

  logic [NUM_LANES-1:0] bank_moved;
  logic [NUM_LANES-1:0] write_clash;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      bank_moved[l]  = held_r[l] && i_fetch_req[l] && i_fetch_bank[l] != bank_r[l];
      write_clash[l] = i_fetch_req[l] && i_bank_wr[i_fetch_bank[l]];
    end
  end

  // ==========================================================================
  // Requesters of the proof
  // ==========================================================================

  // The lanes and staging reads are cut from the unit and request freely.
  // Loads fill only a bank that no lane references, so no table write meets
  // a refill request.
`ifdef FORMAL
  // Lanes the round-robin pointer of a bank reaches before a lane
  function automatic wait_t ahead_of(input lane_t next, input lane_t lane);
    lane_t distance;
    distance = lane - next;
    return wait_t'(distance);
  endfunction

  logic [NUM_LANES-1:0] refill_late;
  logic [NUM_LANES-1:0] order_broken;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      refill_late[l]  = i_fetch_req[l] && !i_fetch_grant[l]
                     && 32'(wait_r[l]) >= REFILL_WAIT;
      order_broken[l] = wait_r[l] != '0 && (!held_r[l]
                     || 32'(wait_r[l]) + 32'(ahead_of(i_fetch_next[bank_r[l]], lane_t'(l)))
                        > REFILL_WAIT);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      m_refill_bank : assume (bank_moved == '0);
      m_refill_no_write : assume (write_clash == '0);
    end
  end

  a_refill_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill_late == '0);

  h_refill_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_broken == '0);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_cover
    c_refill_wait_max :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fetch_grant[l] && 32'(wait_r[l]) == REFILL_WAIT);
  end
`else
  a_refill_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_moved == '0);

  a_refill_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_clash == '0);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    a_refill_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fetch_req[l] && 32'(wait_r[l]) >= REFILL_WAIT |-> i_fetch_grant[l]);
  end
`endif

endmodule

bind bcy_traj bcy_traj_props u_traj_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_sample     (i_time.sample),
    .i_go         (i_go),
    .i_fetch_req  (fetch_req),
    .i_fetch_bank (fetch_bank),
    .i_fetch_grant(fetch_grant),
    .i_bank_wr    (bank_wr),
    .i_fetch_next (fetch_next_r)
);
