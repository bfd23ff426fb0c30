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
    output tick_t       o_tick_next,
    output tick_t       o_tick_ahead
);

  localparam int unsigned HALF_W = 32;

  localparam logic [HALF_W-1:0] LO_BEFORE_WRAP = {{(HALF_W - 1) {1'b1}}, 1'b0};

  // A load replaces the bits above the frame parity, so the frame schedule
  // and the frame buffer parity run on undisturbed
  localparam int unsigned KEEP_W = PHASE_W + 1;

  // ==========================================================================
  // Lead counter
  // ==========================================================================

  // The counter runs TICK_AHEAD + 1 ticks ahead of the frame time, and every
  // tick handed out is a copy of it on the delay line below. A load enters at
  // the head of the line, so each copy shows it in the cycle that its own
  // lead calls for and all of them agree with the tick.
  //
  // The high half adds a carry that was registered a cycle early, which keeps
  // every add at 32 bits.
  logic [HALF_W-1:0] count_lo_r;
  logic [HALF_W-1:0] count_hi_r;
  logic              count_wrap_r;
  logic [HALF_W-1:0] base_lo;
  logic [HALF_W-1:0] base_hi;
  logic              base_wrap;

  // Head of the delay line, loaded or counted
  assign base_lo = i_load ? {i_load_value[HALF_W-1:KEEP_W], count_lo_r[KEEP_W-1:0]} : count_lo_r;
  assign base_hi = i_load ? i_load_value[63:HALF_W] : count_hi_r;
  assign base_wrap = i_load ? ((&i_load_value[HALF_W-1:KEEP_W]) && (&count_lo_r[KEEP_W-1:0])) :
                              count_wrap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_lo_r   <= HALF_W'(TICK_AHEAD + 1);
      count_hi_r   <= '0;
      count_wrap_r <= 1'b0;
    end else begin
      count_lo_r   <= base_lo + HALF_W'(1);
      count_hi_r   <= base_hi + HALF_W'(base_wrap);
      count_wrap_r <= (base_lo == LO_BEFORE_WRAP);
    end
  end

  // ==========================================================================
  // Delay line
  // ==========================================================================

  // ahead_r[k - 1] holds tick + k
  tick_t [TICK_AHEAD-1:0] ahead_r;
  tick_t                  tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < TICK_AHEAD; k++) begin
        ahead_r[k] <= {HALF_W'(0), HALF_W'(k + 1)};
      end
      tick_r <= '0;
    end else begin
      ahead_r[TICK_AHEAD-1] <= {base_hi, base_lo};
      for (int k = 0; k < TICK_AHEAD - 1; k++) begin
        ahead_r[k] <= ahead_r[k+1];
      end
      tick_r <= ahead_r[0];
    end
  end

  assign o_tick_next  = ahead_r[0];
  assign o_tick_ahead = ahead_r[TICK_AHEAD-1];

  // ==========================================================================
  // Frame time
  // ==========================================================================

  logic [PHASE_W-1:0] phase_r;
  logic               sample_r;
  logic               fanout_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r  <= '0;
      sample_r <= 1'b1;
      fanout_r <= 1'b0;
    end else begin
      phase_r  <= ahead_r[0][PHASE_W-1:0];
      sample_r <= (ahead_r[0][PHASE_W-1:0] == PHASE_W'(PH_SAMPLE));
      fanout_r <= (ahead_r[0][PHASE_W-1:0] == PHASE_W'(PH_FANOUT));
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
  // The tick shows a load TICK_AHEAD + 1 cycles after its pulse
  logic  [TICK_AHEAD:0] load_line_r;
  tick_t [TICK_AHEAD:0] value_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_line_r <= '0;
    end else begin
      load_line_r <= {load_line_r[TICK_AHEAD-1:0], i_load};
    end
    value_line_r <= {value_line_r[TICK_AHEAD-1:0], i_load_value};
  end

  property p_tick_step;
    @(posedge i_clk) i_rst_n && !load_line_r[TICK_AHEAD-1] |=> (tick_r == $past(
        tick_r
    ) + 64'd1);
  endproperty
  a_tick_step :
  assert property (p_tick_step);

  property p_tick_load;
    @(posedge i_clk) i_rst_n && load_line_r[TICK_AHEAD-1] |=>
      (tick_r[63:KEEP_W] == value_line_r[TICK_AHEAD][63:KEEP_W]) &&
      (tick_r[KEEP_W-1:0] == $past(
        tick_r[KEEP_W-1:0]
    ) + KEEP_W'(1));
  endproperty
  a_tick_load :
  assert property (p_tick_load);

  property p_wrap_ahead;
    @(posedge i_clk) i_rst_n |-> (count_wrap_r == (count_lo_r == '1));
  endproperty
  a_wrap_ahead :
  assert property (p_wrap_ahead);

  // Every copy agrees with the tick it leads, through a load as well
  localparam int unsigned WARM_W = $clog2(TICK_AHEAD + 1);

  logic [WARM_W-1:0] warm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r <= '0;
    end else if (32'(warm_r) < TICK_AHEAD) begin
      warm_r <= warm_r + WARM_W'(1);
    end
  end

  property p_tick_ahead;
    @(posedge i_clk) i_rst_n && (32'(warm_r) == TICK_AHEAD) |-> (tick_r == $past(
        o_tick_ahead, TICK_AHEAD
    )) && (tick_r == $past(
        o_tick_next
    ));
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
