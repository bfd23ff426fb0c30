// ============================================================================
// bcy_junction_queue.sv : two-entry command queue of one lane
// ============================================================================

module bcy_junction_queue
  import bcy_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_abort_clear,
    input win_mark_t i_mark,

    // push and pop
    input  logic      i_push,
    input  lane_cmd_t i_cmd,
    input  logic      i_pop,
    output logic      o_full,
    output logic      o_empty,
    output lane_op_e  o_head_op,
    output lane_cmd_t o_head_next
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned OCC_W = 2;

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  lane_cmd_t [QUEUE_DEPTH-1:0] queue_r;
  lane_cmd_t [QUEUE_DEPTH-1:0] queue_next;
  lane_cmd_t                   push_cmd;
  logic      [      OCC_W-1:0] count_r;

  assign o_full  = (count_r == OCC_W'(QUEUE_DEPTH));
  assign o_empty = (count_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_clear) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + OCC_W'(i_push) - OCC_W'(i_pop);
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  // Queued arms follow the marks, also in the cycle they arrive or move
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_next[i] = follow_arm(queue_r[i], i_mark);
    end
    push_cmd = follow_arm(i_cmd, i_mark);
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_next;
    if (i_pop) begin
      queue_r[0] <= queue_next[1];
    end
    if (i_push) begin
      if (count_r == OCC_W'(i_pop)) begin
        queue_r[0] <= push_cmd;
      end else begin
        queue_r[1] <= push_cmd;
      end
    end
  end

  assign o_head_op   = queue_r[0].op;
  assign o_head_next = queue_next[0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_push_has_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full;
  endproperty
  a_push_has_room :
  assert property (p_push_has_room);

  property p_queue_occupancy;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= OCC_W'(QUEUE_DEPTH);
  endproperty
  a_queue_occupancy :
  assert property (p_queue_occupancy);

  property p_pop_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (count_r != '0);
  endproperty
  a_pop_nonempty :
  assert property (p_pop_nonempty);
`endif

endmodule
