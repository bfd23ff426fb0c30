// ============================================================================
// bcy_seq_timebase.sv : tick counter, tick load and frame phase
// ============================================================================

module bcy_seq_timebase
  import bcy_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_load,
    // Bits below the frame parity are kept, not loaded
    /* verilator lint_off UNUSEDSIGNAL */
    input  tick_t       i_load_value,
    /* verilator lint_on UNUSEDSIGNAL */
    output frame_time_t o_time,
    output tick_t       o_tick_next
);

  localparam int unsigned HALF_W = 32;

  localparam logic [HALF_W-1:0] LO_BEFORE_WRAP = {{(HALF_W - 1) {1'b1}}, 1'b0};

  // A load replaces the bits above the frame parity, so the frame schedule
  // and the frame buffer parity run on undisturbed
  localparam int unsigned KEEP_W = PHASE_W + 1;

  // ==========================================================================
  // Next-tick counter
  // ==========================================================================

  // The counter runs one tick ahead, so the frame time below is a plain copy.
  // The high half adds a carry that was registered a cycle early, which keeps
  // every add at 32 bits.
  logic [HALF_W-1:0] next_lo_r;
  logic [HALF_W-1:0] next_hi_r;
  logic              next_wrap_r;
  logic [HALF_W-1:0] base_lo;
  logic [HALF_W-1:0] base_hi;
  logic              base_wrap;

  // Tick of the coming cycle, loaded or counted
  assign base_lo = i_load ? {i_load_value[HALF_W-1:KEEP_W], next_lo_r[KEEP_W-1:0]} : next_lo_r;
  assign base_hi = i_load ? i_load_value[63:HALF_W] : next_hi_r;
  assign base_wrap = i_load ? ((&i_load_value[HALF_W-1:KEEP_W]) && (&next_lo_r[KEEP_W-1:0])) :
                              next_wrap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_lo_r   <= HALF_W'(1);
      next_hi_r   <= '0;
      next_wrap_r <= 1'b0;
    end else begin
      next_lo_r   <= base_lo + HALF_W'(1);
      next_hi_r   <= base_hi + HALF_W'(base_wrap);
      next_wrap_r <= (base_lo == LO_BEFORE_WRAP);
    end
  end

  assign o_tick_next = {next_hi_r, next_lo_r};

  // ==========================================================================
  // Frame time
  // ==========================================================================

  tick_t               tick_r;
  logic  [PHASE_W-1:0] phase_r;
  logic                sample_r;
  logic                fanout_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r   <= '0;
      phase_r  <= '0;
      sample_r <= 1'b1;
      fanout_r <= 1'b0;
    end else begin
      tick_r   <= {base_hi, base_lo};
      phase_r  <= next_lo_r[PHASE_W-1:0];
      sample_r <= (next_lo_r[PHASE_W-1:0] == PHASE_W'(PH_SAMPLE));
      fanout_r <= (next_lo_r[PHASE_W-1:0] == PHASE_W'(PH_FANOUT));
    end
  end

  assign o_time.tick   = tick_r;
  assign o_time.phase  = phase_r;
  assign o_time.sample = sample_r;
  assign o_time.fanout = fanout_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_tick_step;
    @(posedge i_clk) i_rst_n && !i_load |=> (tick_r == $past(
        tick_r
    ) + 64'd1);
  endproperty
  a_tick_step :
  assert property (p_tick_step);

  property p_tick_load;
    @(posedge i_clk) i_rst_n && i_load |=> (tick_r[63:KEEP_W] == $past(
        i_load_value[63:KEEP_W]
    )) && (tick_r[KEEP_W-1:0] == $past(
        tick_r[KEEP_W-1:0]
    ) + KEEP_W'(1));
  endproperty
  a_tick_load :
  assert property (p_tick_load);

  property p_wrap_ahead;
    @(posedge i_clk) i_rst_n |-> (next_wrap_r == (next_lo_r == '1));
  endproperty
  a_wrap_ahead :
  assert property (p_wrap_ahead);

  property p_tick_ahead;
    @(posedge i_clk) i_rst_n |-> (o_tick_next == tick_r + 64'd1);
  endproperty
  a_tick_ahead :
  assert property (p_tick_ahead);

  property p_phase;
    @(posedge i_clk) i_rst_n |-> (phase_r == tick_r[PHASE_W-1:0]);
  endproperty
  a_phase :
  assert property (p_phase);

  property p_sample;
    @(posedge i_clk) i_rst_n |-> (sample_r == (phase_r == PHASE_W'(PH_SAMPLE)));
  endproperty
  a_sample :
  assert property (p_sample);

  property p_fanout;
    @(posedge i_clk) i_rst_n |-> (fanout_r == (phase_r == PHASE_W'(PH_FANOUT)));
  endproperty
  a_fanout :
  assert property (p_fanout);
`endif

endmodule
