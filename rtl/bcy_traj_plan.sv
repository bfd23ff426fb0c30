// ============================================================================
// bcy_traj_plan.sv : step counts of one frame at r > 1
// ============================================================================

module bcy_traj_plan
  import bcy_pkg::*;
#(
    localparam int unsigned STEPS_W = 32,
    localparam int unsigned N_BUF   = 2
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,
    input  logic [ RATE_W-1:0]              i_rate,
    input  logic [STEPS_W-1:0]              i_left,
    input  logic [  SEG_W-1:0]              i_segs,
    input  logic [        1:0]              i_allow,
    input  logic [  N_BUF-1:0][STEPS_W-1:0] i_buf_steps,
    output logic                            o_load,
    output logic                            o_crossing,
    output logic [        1:0]              o_pop,
    output logic [ JUMP_W-1:0]              o_steps_old,
    output logic [ JUMP_W-1:0]              o_steps,
    output logic [STEPS_W-1:0]              o_left,
    output logic [  SEG_W-1:0]              o_segs,
    output logic                            o_last,
    output logic                            o_short
);

  typedef logic [JUMP_W-1:0] jump_t;
  typedef logic [STEPS_W-1:0] steps_t;

  function automatic logic below(input steps_t steps, input jump_t limit);
    return steps[STEPS_W-1:JUMP_W] == '0 && steps[JUMP_W-1:0] < limit;
  endfunction

  // ==========================================================================
  // Rules 1 to 4, first cycle
  // ==========================================================================

  jump_t rate;
  logic load;
  steps_t first_left;
  logic [SEG_W-1:0] first_segs;
  logic under;
  jump_t first_steps;
  logic crossing;
  steps_t next_left;
  jump_t rest;
  jump_t next_steps;

  assign rate        = jump_t'(i_rate) + jump_t'(1);
  assign load        = i_left == '0 && i_segs != '0;
  assign first_left  = load ? i_buf_steps[0] : i_left;
  assign first_segs  = load ? i_segs - SEG_W'(1) : i_segs;
  assign under       = below(first_left, rate);
  assign first_steps = under ? first_left[JUMP_W-1:0] : rate;
  assign crossing    = under && first_segs != '0 && i_allow > 2'(load);
  assign next_left   = load ? i_buf_steps[1] : i_buf_steps[0];
  assign rest        = rate - first_steps;
  assign next_steps  = below(next_left, rest) ? next_left[JUMP_W-1:0] : rest;

  steps_t             base_r;
  jump_t              taken_r;
  jump_t              total_r;
  jump_t              rate_r;
  logic   [SEG_W-1:0] segs_after_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_load       <= load;
      o_crossing   <= crossing;
      o_pop        <= 2'(load) + 2'(crossing);
      o_steps_old  <= crossing ? first_steps : '0;
      o_steps      <= crossing ? next_steps : first_steps;
      base_r       <= crossing ? next_left : first_left;
      taken_r      <= crossing ? next_steps : first_steps;
      total_r      <= first_steps + (crossing ? next_steps : '0);
      rate_r       <= rate;
      segs_after_r <= crossing ? first_segs - SEG_W'(1) : first_segs;
    end
  end

  // ==========================================================================
  // Steps left and frame kind, second cycle
  // ==========================================================================

  logic valid_r;
  logic last;

  assign last = segs_after_r == '0 && base_r == steps_t'(taken_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      o_left  <= base_r - steps_t'(taken_r);
      o_segs  <= segs_after_r;
      o_last  <= last;
      o_short <= total_r < rate_r && !last;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A frame never takes more than r steps, and at most two segments leave
  property p_jump_within_rate;
    @(posedge i_clk) disable iff (!i_rst_n) valid_r |-> total_r <= rate_r && o_pop <= 2'd2;
  endproperty
  a_jump_within_rate :
  assert property (p_jump_within_rate);
`endif

endmodule
