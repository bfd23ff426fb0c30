// ============================================================================
// bcy_junction_arm.sv : arm decision from the named window
// ============================================================================

module bcy_junction_arm
  import bcy_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input win_ref_t i_ref,

    // staged arm
    input logic i_watch,
    input logic i_check,
    input logic i_held,

    // readout decisions
    input result_t [N_DET-1:0][N_RESULT_SLOTS-1:0] i_results,
    input logic    [N_DET-1:0]                     i_bcast_valid,
    input result_t [N_DET-1:0]                     i_bcast,

    // outcome
    output logic    o_decide,
    output logic    o_no_decision,
    output logic    o_lost,
    output result_e o_result
);

  // ==========================================================================
  // Entry and broadcast
  // ==========================================================================

  result_t level_r;
  logic    readable;
  logic    bcast_hit;
  logic    level_hit;
  logic    entry_lost;
  logic    known;
  result_e known_result;
  logic    decide;
  logic    no_decision;
  logic    lost;

  always_ff @(posedge i_clk) begin
    level_r <= i_results[i_ref.channel][i_ref.window[RESULT_SLOT_W-1:0]];
  end

  // The entry is read only once the named window has been seen to leave the
  // window buffer, and then only for equality
  assign readable = i_ref.seen && !i_ref.lost;
  assign level_hit = (level_r.window == i_ref.window);
  assign entry_lost = i_ref.lost || (i_ref.seen && !level_hit);

  assign bcast_hit = readable && i_bcast_valid[i_ref.channel]
                  && (i_bcast[i_ref.channel].window == i_ref.window);

  assign known = bcast_hit || (readable && level_hit);
  assign known_result = bcast_hit ? i_bcast[i_ref.channel].result : level_r.result;

  // ==========================================================================
  // Decision
  // ==========================================================================

  always_comb begin
    decide      = 1'b0;
    no_decision = 1'b0;
    lost        = 1'b0;
    if (i_watch) begin
      if (known) begin
        case (known_result)
          RES_NONE, RES_PENDING: ;
          RES_BRIGHT, RES_DARK: decide = 1'b1;
          default: no_decision = 1'b1;
        endcase
      end else begin
        lost = entry_lost;
      end
    end else if (i_check) begin
      lost = entry_lost;
    end
  end

  assign o_decide      = decide;
  assign o_no_decision = no_decision;
  assign o_lost        = lost;
  assign o_result      = known_result;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Once seen, the entry holds the named window until a later one takes it
  property p_seen_entry_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_held && readable |-> level_hit;
  endproperty
  a_seen_entry_held :
  assert property (p_seen_entry_held);
`endif

endmodule
