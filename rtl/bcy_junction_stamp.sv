// ============================================================================
// bcy_junction_stamp.sv : start and late compares of a lane command
// ============================================================================

module bcy_junction_stamp
  import bcy_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_load,
    input  tick_t i_time_stamp,
    input  tick_t i_sample_tick,
    output logic  o_due,
    output logic  o_late
);

  localparam int unsigned HALF_W = 32;
  localparam int unsigned AGE_W = 2;

  // ==========================================================================
  // Timestamp compare against the coming sample point
  // ==========================================================================

  // i_sample_tick leads the tick by two more than the distance to the sample
  // point, so ts_ok_r in PH_PREP holds the compare with the sample point's own
  // tick, a loaded one included

  logic             ts_hi_lt_r;
  logic             ts_hi_eq_r;
  logic             ts_lo_le_r;
  logic             ts_ok_r;
  logic [AGE_W-1:0] ts_age_r;

  always_ff @(posedge i_clk) begin
    ts_hi_lt_r <= i_time_stamp[63:HALF_W] < i_sample_tick[63:HALF_W];
    ts_hi_eq_r <= i_time_stamp[63:HALF_W] == i_sample_tick[63:HALF_W];
    ts_lo_le_r <= i_time_stamp[HALF_W-1:0] <= i_sample_tick[HALF_W-1:0];
    ts_ok_r    <= ts_hi_lt_r || (ts_hi_eq_r && ts_lo_le_r);
  end

  // The compare takes two cycles after the command is loaded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      ts_age_r <= '0;
    end else if (ts_age_r != '1) begin
      ts_age_r <= ts_age_r + AGE_W'(1);
    end
  end

  assign o_due = ts_ok_r && ts_age_r[1];

  // ==========================================================================
  // Late start compare
  // ==========================================================================

  // A start is late when its timestamp was already due one frame before the
  // coming sample point. The compare runs on the same lead tick as the start
  // compare and is taken with it in PH_PREP. The stamp plus one frame is
  // formed in two halves, and the carry out of the top half keeps a stamp in
  // the last frame before 2^64 from wrapping.
  logic [  HALF_W:0] late_lo_r;
  logic [  HALF_W:0] late_hi_r;
  logic [HALF_W-1:0] late_lo_pass_r;
  logic              late_hi_lt_r;
  logic              late_hi_eq_r;
  logic              late_lo_le_r;
  logic              late_r;

  always_ff @(posedge i_clk) begin
    late_lo_r      <= {1'b0, i_time_stamp[HALF_W-1:0]} + (HALF_W + 1)'(FRAME_CYCLES);
    late_hi_r      <= {1'b0, i_time_stamp[63:HALF_W]} + (HALF_W + 1)'(late_lo_r[HALF_W]);
    late_lo_pass_r <= late_lo_r[HALF_W-1:0];
    late_hi_lt_r   <= late_hi_r < {1'b0, i_sample_tick[63:HALF_W]};
    late_hi_eq_r   <= late_hi_r == {1'b0, i_sample_tick[63:HALF_W]};
    late_lo_le_r   <= late_lo_pass_r <= i_sample_tick[HALF_W-1:0];
    late_r         <= late_hi_lt_r || (late_hi_eq_r && late_lo_le_r);
  end

  assign o_late = late_r;

endmodule
