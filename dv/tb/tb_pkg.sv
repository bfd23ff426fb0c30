// ============================================================================
// tb_pkg.sv : testbench constants, check counters and model imports
// ============================================================================

`timescale 1ps / 1ps

package tb_pkg;

  `include "bcy_model_dpi.svh"

  // ==========================================================================
  // Clock
  // ==========================================================================

  localparam int unsigned CLK_PERIOD_PS = 1739;
  localparam int unsigned CLK_LOW_PS = 870;
  localparam int unsigned CLK_HIGH_PS = CLK_PERIOD_PS - CLK_LOW_PS;

  // Detector rising edges are kept this far from either clock edge
  localparam longint EDGE_MARGIN_PS = 300;
  localparam longint MIN_PULSE_PS = 4000;

  // Line filter check (interface specification, section 4.6)
  localparam real LINE_TOLERANCE_LSB = 0.55;
  localparam longint LINE_SETTLE_FRAMES = 28;

  // ==========================================================================
  // Frame timing seen at the pins
  // ==========================================================================

  // Strobe of frame F at tick 16F + 41 + L, with L = 5 cycles of mixing
  localparam longint STROBE_TICK = 46;
  localparam longint STROBE_PHASE = STROBE_TICK % 16;
  localparam int unsigned SLACK_CYCLES = 5;
  localparam longint POLL_LIMIT = 100000;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ==========================================================================
  // Check counters
  // ==========================================================================

  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned max_fail;
  bit verbose;
  bit stop_requested;

  function automatic void counters_init();
    n_pass         = 0;
    n_fail         = 0;
    max_fail       = 50;
    verbose        = 1'b0;
    stop_requested = 1'b0;
  endfunction

  function automatic void pass();
    n_pass++;
  endfunction

  function automatic void fail(input string what);
    n_fail++;
    $display("%0t ERROR %s", $time, what);
    if (n_fail >= max_fail) begin
      stop_requested = 1'b1;
    end
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      pass();
    end else begin
      fail(what);
    end
  endfunction

  function automatic void note(input string what);
    if (verbose) begin
      $display("%0t %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // Popped results
  // ==========================================================================

  // Channel 32 + l is camera lane l, as the model numbers result sources
  localparam int CAM_SOURCE = 32;

  typedef struct {
    int channel;
    int window;
    int result;
  } popped_result_t;

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // One xorshift stream for the whole testbench, so a seed gives the same
  // stimulus in either simulator.
  longint unsigned rng_state;

  function automatic void rng_seed(input int unsigned seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ {32'h0, seed};
    if (rng_state == 0) begin
      rng_state = 64'h1;
    end
    repeat (4) begin
      void'(rnd32());
    end
  endfunction

  function automatic int unsigned rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  // Uniform in 0 .. range - 1
  function automatic int unsigned rnd(input int unsigned range);
    if (range <= 1) begin
      return 0;
    end
    return rnd32() % range;
  endfunction

  // True with probability percent / 100
  function automatic bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // ==========================================================================
  // Software register header
  // ==========================================================================

  import "DPI-C" function int bcy_regs_value(
    input string name,
    output longint value
  );

  function automatic longint header(input string name);
    longint value;
    if (bcy_regs_value(name, value) == 0) begin
      fail($sformatf("software header serves no %s", name));
    end
    return value;
  endfunction

  // Field NAME of a register value, by NAME_MASK and NAME_SHIFT
  function automatic logic [31:0] field(input logic [31:0] data, input string name);
    return (data & 32'(header({name, "_MASK"}))) >> header({name, "_SHIFT"});
  endfunction

  // ==========================================================================
  // Error tallies
  // ==========================================================================

  // Errors beyond the limit that are printed, the rest only counted
  localparam longint unsigned TALLY_PRINTS = 4;

  typedef struct {
    longint unsigned compared;
    longint unsigned over;
    real             worst;
  } tally_t;

  function automatic void tally_clear(output tally_t tally);
    tally.compared = 0;
    tally.over     = 0;
    tally.worst    = 0.0;
  endfunction

  function automatic real distance(input real value, input real expected);
    real error;
    error = value - expected;
    return error < 0.0 ? -error : error;
  endfunction

  // Counts one error against its limit. Returns 1 for the first errors
  // beyond the limit, which the caller reports. A NaN error counts as
  // beyond the limit, because every comparison with it is false.
  function automatic bit tally_add(inout tally_t tally, input real error, input real limit);
    tally.compared++;
    if (error > tally.worst) begin
      tally.worst = error;
    end
    if (real_is_nan(error) || error > limit) begin
      tally.over++;
      return tally.over <= TALLY_PRINTS;
    end
    return 1'b0;
  endfunction

  function automatic void tally_merge(inout tally_t total, input tally_t part);
    total.compared += part.compared;
    total.over += part.over;
    if (part.worst > total.worst) begin
      total.worst = part.worst;
    end
  endfunction

  // ==========================================================================
  // Table snoop
  // ==========================================================================

  // A calibration table write to a word below limit
  function automatic bit cal_write(input bcy_pkg::tbl_wr_t wr, input int limit, output int word,
                                   output bcy_pkg::cal_t record);
    word   = int'(wr.addr);
    record = bcy_pkg::cal_t'(wr.data);
    return wr.valid && wr.table_id == bcy_pkg::TBL_CAL && word < limit;
  endfunction

  // ==========================================================================
  // Formatting
  // ==========================================================================

  function automatic string hex32(input logic [31:0] value);
    return $sformatf("0x%08h", value);
  endfunction

  // A NaN test by its bits, because Verilator folds value != value to zero
  function automatic bit real_is_nan(input real value);
    logic [63:0] bits;
    bits = $realtobits(value);
    return (bits[62:52] == 11'h7ff) && (bits[51:0] != '0);
  endfunction

endpackage
