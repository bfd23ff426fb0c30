// ============================================================================
// bcy_junction_correct.sv : correction play and bank-current bit of a lane
// ============================================================================

module bcy_junction_correct
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sample,
    input logic i_bank,
    input logic i_abort,
    input logic i_abort_clear,

    // Lane status
    input logic i_stage,
    input logic i_go,
    input logic i_idle,
    input logic i_rest,
    input logic i_trim_differs,

    // Correction play
    output logic o_correctable,
    output logic o_correcting,
    output logic o_busy,
    output logic o_step,
    output logic o_play_done,
    output logic o_stranded,
    output logic o_eval
);

  localparam int unsigned SETTLE_W = $clog2(SETTLE_FRAMES + 1);

  // ==========================================================================
  // Bank-current bits
  // ==========================================================================

  // The staged bit follows the command from its pop, the playing bit the
  // primitive from its start. A second swap must not make either current
  // again, so the bank is never compared with the latched one.
  logic bank_seen_r;
  logic swap;
  logic staged_current_r;
  logic play_current_r;

  assign swap = (i_bank != bank_seen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_seen_r      <= 1'b0;
      staged_current_r <= 1'b0;
      play_current_r   <= 1'b0;
    end else begin
      bank_seen_r <= i_bank;
      if (i_stage) begin
        staged_current_r <= 1'b1;
      end else if (swap) begin
        staged_current_r <= 1'b0;
      end
      if (i_go) begin
        play_current_r <= staged_current_r && !swap;
      end else if (swap || i_idle) begin
        play_current_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Play and settle frames
  // ==========================================================================

  logic                correcting_r;
  logic [SETTLE_W-1:0] settle_r;
  logic                start;
  logic                settled_play;

  assign o_correctable = i_rest && play_current_r && !correcting_r;
  assign start         = i_sample && !i_abort && o_correctable && i_trim_differs;
  assign settled_play  = correcting_r && !i_trim_differs && (32'(settle_r) == SETTLE_FRAMES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_abort_clear) begin
      correcting_r <= 1'b0;
      settle_r     <= '0;
    end else if (i_sample) begin
      if (start) begin
        correcting_r <= 1'b1;
        settle_r     <= '0;
      end else if (correcting_r) begin
        if (i_trim_differs) begin
          settle_r <= '0;
        end else if (settled_play) begin
          correcting_r <= 1'b0;
        end else begin
          settle_r <= settle_r + SETTLE_W'(1);
        end
      end
    end
  end

  // A new target in the settle frames moves the trim again and restarts
  // the count
  assign o_correcting = correcting_r;
  assign o_busy       = correcting_r || start;
  assign o_step       = i_sample && !i_abort && (start || (correcting_r && i_trim_differs));
  assign o_play_done  = i_sample && !i_abort && settled_play;
  assign o_eval       = start || (correcting_r && !settled_play);

  // A resting lane whose tables went stale with T* still ahead of T cannot
  // play until it has staged a new primitive. It leaves at every such sample
  // point, so that a window settling on a record never waits for a play.
  assign o_stranded = i_sample && !i_abort && i_rest && !play_current_r && !correcting_r
                   && i_trim_differs;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n

  property p_step_in_play;
    @(posedge i_clk) disable iff (!i_rst_n) o_step |-> i_sample && (correcting_r || start);
  endproperty
  a_step_in_play :
  assert property (p_step_in_play);

  property p_no_stage_while_correcting;
    @(posedge i_clk) disable iff (!i_rst_n) correcting_r |-> !i_stage && !i_go;
  endproperty
  a_no_stage_while_correcting :
  assert property (p_no_stage_while_correcting);

  property p_play_needs_current;
    @(posedge i_clk) disable iff (!i_rst_n) start |-> play_current_r && i_rest;
  endproperty
  a_play_needs_current :
  assert property (p_play_needs_current);

  property p_done_ends_play;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_play_done |=> !correcting_r;
  endproperty
  a_done_ends_play :
  assert property (p_done_ends_play);

  // Pulses that bcy_cam only looks at in sample-point cycles
  property p_pulses_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) (o_step || o_play_done || o_stranded) |-> i_sample;
  endproperty
  a_pulses_at_sample :
  assert property (p_pulses_at_sample);
`endif

endmodule
