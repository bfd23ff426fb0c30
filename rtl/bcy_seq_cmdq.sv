// ============================================================================
// bcy_seq_cmdq.sv : two-entry sequencer command output buffer
// ============================================================================

module bcy_seq_cmdq #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready,
    output logic             o_skid_valid,
    output logic [WIDTH-1:0] o_skid_data,
    input  logic [WIDTH-1:0] i_head_next,
    input  logic [WIDTH-1:0] i_skid_next
);

  // ==========================================================================
  // Head and skid entries
  // ==========================================================================

  // The head drives the port. The skid entry lets the sequencer push while
  // the head waits, so the full flag comes from a register and never from
  // the ready input. An entry that stays or moves takes its next value from
  // i_head_next or i_skid_next, which the owner drives with the entry itself
  // or with fields it keeps up to date.
  logic             head_valid_r;
  logic             head_valid_nxt;
  logic [WIDTH-1:0] head_r;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_r;
  logic             accept;
  logic             head_free;
  logic             head_load;
  logic             skid_load;

  assign o_valid      = head_valid_r && !i_flush;
  assign o_data       = head_r;
  assign o_full       = skid_valid_r;
  assign o_skid_valid = skid_valid_r;
  assign o_skid_data  = skid_r;

  assign accept       = o_valid && i_ready;
  assign head_free    = !head_valid_r || accept;
  assign head_load    = head_free && (skid_valid_r || i_push);
  assign skid_load    = i_push && !(head_free && !skid_valid_r);

  always_comb begin
    head_valid_nxt = head_valid_r;
    skid_valid_nxt = skid_valid_r;
    if (i_flush) begin
      head_valid_nxt = 1'b0;
      skid_valid_nxt = 1'b0;
    end else if (head_free) begin
      head_valid_nxt = skid_valid_r || i_push;
      skid_valid_nxt = skid_valid_r && i_push;
    end else if (i_push) begin
      skid_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      head_valid_r <= head_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= skid_valid_r ? i_skid_next : i_data;
    end else begin
      head_r <= i_head_next;
    end
    if (skid_load) begin
      skid_r <= i_data;
    end else begin
      skid_r <= i_skid_next;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) i_rst_n && i_push |-> !skid_valid_r;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_skid_behind_head;
    @(posedge i_clk) i_rst_n && skid_valid_r |-> head_valid_r;
  endproperty
  a_skid_behind_head :
  assert property (p_skid_behind_head);

  // A waiting head changes only as its owner updates it
  property p_valid_held;
    @(posedge i_clk) i_rst_n && o_valid && !i_ready |=> i_flush || (o_valid && (o_data == $past(
        i_head_next
    )));
  endproperty
  a_valid_held :
  assert property (p_valid_held);
`endif

endmodule
