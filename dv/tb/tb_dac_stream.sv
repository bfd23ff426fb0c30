// ============================================================================
// tb_dac_stream.sv : one DAC array with backpressure and line filter
// ============================================================================

`timescale 1ps / 1ps

module tb_dac_stream
  import bcy_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned STREAM = 0
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic [           63:0]             i_tick,
    input  logic                               i_valid,
    output logic                               o_ready,
    input  logic [           31:0]             i_data,
    input  logic [     BEAT_W-1:0]             i_pair,
    input  logic                               i_update,
    output logic [N_STREAM_CH-1:0][CODE_W-1:0] o_code,

    // Settings
    input int unsigned                              i_mode,
    input int unsigned                              i_stall_pct,
    input longint                                   i_overrun_frame,
    input logic                                     i_overrun_enable,
    input logic        [1:0][N_STREAM_CH-1:0][63:0] i_pole1,
    input logic        [1:0][N_STREAM_CH-1:0][63:0] i_pole2,
    input logic        [1:0][N_STREAM_CH-1:0]       i_poles_known,
    input logic                                     i_bank,
    input longint                                   i_ready_tick,
    input logic                                     i_line_check,

    // Filter outputs as $realtobits and the skip rule of the last strobe,
    // for the board check
    output logic [N_STREAM_CH-1:0][63:0] o_line,
    output logic [N_STREAM_CH-1:0]       o_line_settled
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned FRAME_START = int'(STROBE_PHASE) + 1;

  // Cycles of an overrun frame's window with ready high
  localparam longint OVERRUN_OPEN = 4;

  // Line filter of the board, two real poles per channel in cascade, each
  // section with unit gain at DC: s = p * s + (1 - p) * input. The poles
  // are those the case drew for the record in play, which is in the bank
  // the model names for the frame, or the playing bank outside the model's
  // frames.
  real                                           line_mid       [N_STREAM_CH];
  real                                           line_out       [N_STREAM_CH];
  longint                                        line_quiet     [N_STREAM_CH];
  bit                                            line_unknown;

  // Filtered waveform against the generator's planned voltage
  tally_t                                        line_tally;
  longint unsigned                               line_coupled;

  // ==========================================================================
  // State
  // ==========================================================================

  logic            [N_STREAM_CH-1:0][CODE_W-1:0] input_reg;
  int unsigned                                   next_pair;
  bit                                            resync;
  int unsigned                                   budget;
  int unsigned                                   stall_now;

  // Per-window backpressure: most cycles of valid without ready, and the
  // count of windows inside and beyond the slack
  int unsigned                                   stall_max;
  int unsigned                                   windows_within;
  int unsigned                                   windows_beyond;
  longint unsigned                               beats;
  longint unsigned                               strobes;

  initial begin
    foreach (line_out[c]) begin
      line_mid[c]   = 0.0;
      line_out[c]   = 0.0;
      line_quiet[c] = 0;
    end
    line_unknown   = 1'b0;
    o_line         = '0;
    o_line_settled = '0;
    tally_clear(line_tally);
    line_coupled   = 0;
    input_reg      = '0;
    o_code         = '0;
    o_ready        = 1'b0;
    next_pair      = 0;
    resync         = 1'b0;
    budget         = SLACK_CYCLES;
    stall_now      = 0;
    stall_max      = 0;
    windows_within = 0;
    windows_beyond = 0;
    beats          = 0;
    strobes        = 0;
  end

  covergroup cg_stall with function sample (int unsigned stall_cycles);
    option.per_instance = 1;
    cp_stall: coverpoint stall_cycles {
      bins none = {0};
      bins under_slack = {[1 : SLACK_CYCLES - 1]};
      bins at_slack = {SLACK_CYCLES};
      bins beyond_slack = {[SLACK_CYCLES + 1 : $]};
    }
  endgroup

  cg_stall cov_stall = new();

  function automatic int line_bank(input int c, input longint frame);
    int bank;
    bank = bcy_model_cal_bank(int'(frame), c * N_STREAMS + STREAM);
    return bank < 0 ? int'(i_bank) : bank;
  endfunction

  function automatic void line_filter(input int c, input int bank);
    real pole1;
    real pole2;
    pole1       = $bitstoreal(i_pole1[bank][c]);
    pole2       = $bitstoreal(i_pole2[bank][c]);
    line_mid[c] = pole1 * line_mid[c] + (1.0 - pole1) * real'($signed(input_reg[c]));
    line_out[c] = pole2 * line_out[c] + (1.0 - pole2) * line_mid[c];
  endfunction

  // An electrode with a coupling term in play is compared only through the
  // board's coupling, by the board check
  function automatic bit coupled(input int frame, input int elec);
    for (int t = 0; t < int'(N_TERMS); t++) begin
      int offset;
      int coef;
      void'(bcy_model_term(frame, elec, t, offset, coef));
      if (coef != 0 && elec + offset >= 0 && elec + offset < int'(N_ELEC)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Compare the filtered voltage of frame F with the plan. A clamped code,
  // and a code evaluated with fewer than two previous Horner values, is not
  // shaped by the pre-emphasis, so its electrode is left out until the
  // filter has settled again.
  function automatic void line_compare(input int c, input longint frame, input int bank);
    int  elec;
    bit  shallow;
    real planned;
    real error;
    elec = c * N_STREAMS + STREAM;
    shallow = bcy_model_depth(int'(frame), elec) inside {[0 : 1]};
    if (shallow || bcy_model_clamped(int'(frame), elec) != 0) begin
      line_quiet[c] = frame + LINE_SETTLE_FRAMES;
    end
    o_line_settled[c] = frame >= line_quiet[c];
    planned = bcy_model_line(int'(frame), elec);
    if (real_is_nan(planned) || frame < line_quiet[c]) begin
      return;
    end
    if (coupled(int'(frame), elec)) begin
      line_coupled++;
      return;
    end
    if (!i_poles_known[bank][c]) begin
      if (!line_unknown) begin
        fail($sformatf(
             "frame %0d electrode %0d: the case lists no poles for the record in play", frame, elec
             ));
      end
      line_unknown = 1'b1;
      return;
    end
    error = distance(line_out[c], planned);
    if (tally_add(line_tally, error, LINE_TOLERANCE_LSB)) begin
      fail($sformatf(
           "frame %0d electrode %0d: line filter output %f is %f LSB from the planned %f",
           frame,
           elec,
           line_out[c],
           error,
           planned
           ));
    end
  endfunction

  // A strobe was due and withheld: the current frame is dropped, one beat
  // already offered may still complete, and the next frame starts at pair 0
  function automatic void withheld();
    resync = 1'b1;
  endfunction

  // ==========================================================================
  // Ready profile
  // ==========================================================================

  // Ready for the cycle after tick
  function automatic bit ready_next(input longint unsigned tick);
    longint unsigned next;
    int unsigned     phase;
    next  = tick + 1;
    phase = int'(next % 16);
    if (i_ready_tick > 0 && longint'(next) < i_ready_tick) begin
      return 1'b0;
    end
    case (i_mode)
      1: begin
        // Start of the beat window: a new budget of stall cycles
        if (phase == FRAME_START) begin
          budget = SLACK_CYCLES;
        end
        if (budget > 0 && chance(i_stall_pct)) begin
          budget--;
          return 1'b0;
        end
        return 1'b1;
      end
      2: begin
        // Stall the tail of one frame's window, which opens one cycle
        // after the previous strobe, so its last beats miss
        if (i_overrun_enable && i_overrun_frame >= 0 &&
            next >= 16 * (longint'(i_overrun_frame) - 1) + STROBE_TICK + 1 + OVERRUN_OPEN &&
            next <= 16 * longint'(i_overrun_frame) + STROBE_TICK - 1) begin
          return 1'b0;
        end
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  // ==========================================================================
  // Beats and strobe
  // ==========================================================================

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ready <= 1'b0;
      next_pair = 0;
      resync    = 1'b0;
      budget    = SLACK_CYCLES;
      stall_now = 0;
      foreach (line_out[c]) begin
        line_mid[c]   = 0.0;
        line_out[c]   = 0.0;
        line_quiet[c] = 0;
      end
      o_line         = '0;
      o_line_settled = '0;
      input_reg = '0;
      o_code <= '0;
    end else begin
      // Backpressure seen in this window
      if (i_valid && !o_ready) begin
        stall_now++;
      end

      if (i_valid && o_ready) begin
        beats++;
        // Only a withheld strobe lets a beat complete in the strobe cycle
        if (i_tick % 16 == STROBE_PHASE && i_update) begin
          fail($sformatf("stream %0d beat accepted in the strobe cycle, tick %0d", STREAM, i_tick));
        end
        if (resync && i_pair == 0) begin
          resync    = 1'b0;
          next_pair = 0;
        end
        if (int'(i_pair) != next_pair) begin
          fail($sformatf(
               "stream %0d pair %0d, expected %0d, tick %0d", STREAM, i_pair, next_pair, i_tick));
        end
        next_pair = int'(i_pair) + 1;
        input_reg[2*i_pair] = i_data[15:0];
        input_reg[2*i_pair+1] = i_data[31:16];
      end

      if (i_update) begin
        strobes++;
        if (!resync) begin
          check(next_pair == N_BEATS, $sformatf(
                "stream %0d strobe after %0d beats, tick %0d", STREAM, next_pair, i_tick));
        end else begin
          fail($sformatf(
               "stream %0d strobe before the frame after an underrun restarted, tick %0d",
               STREAM,
               i_tick
               ));
        end
        next_pair = 0;
        for (int c = 0; c < N_STREAM_CH; c++) begin
          longint frame;
          int     bank;
          frame = (longint'(i_tick) - STROBE_TICK) / 16;
          bank  = i_tick >= STROBE_TICK ? line_bank(c, frame) : int'(i_bank);
          line_filter(c, bank);
          o_line[c]         = $realtobits(line_out[c]);
          o_line_settled[c] = 1'b0;
          if (i_line_check && i_tick >= STROBE_TICK) begin
            line_compare(c, frame, bank);
          end
        end
        o_code <= input_reg;

        cov_stall.sample(stall_now);
        if (stall_now > stall_max) begin
          stall_max = stall_now;
        end
        if (stall_now > SLACK_CYCLES) begin
          windows_beyond++;
        end else if (stall_now > 0) begin
          windows_within++;
        end
        stall_now = 0;
      end

      o_ready <= ready_next(i_tick);
    end
  end

`ifndef SYNTHESIS

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n
  a_beat_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ) && $stable(
      i_pair
  ))
  else fail($sformatf("stream %0d beat changed or dropped before ready", STREAM));

`endif

endmodule
