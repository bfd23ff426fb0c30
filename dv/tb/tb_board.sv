// ============================================================================
// tb_board.sv : board crosstalk check behind the line filter
// ============================================================================

`timescale 1ps / 1ps

module tb_board
  import bcy_pkg::*;
  import tb_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [63:0] i_tick,
    input logic        i_update,

    // Line filter outputs as $realtobits, and whether each passes the line
    // check's own skip rule in the frame just strobed
    input logic [N_ELEC-1:0][63:0] i_line,
    input logic [N_ELEC-1:0]       i_settled,

    input logic    i_bank,
    input tbl_wr_t i_tbl_wr,
    input logic    i_enable,
    input logic    i_stop
);

  import "DPI-C" function void tb_board_clear();
  import "DPI-C" function void tb_board_term(
    input int  row,
    input int  column,
    input real coef
  );
  import "DPI-C" function int tb_board_invert();
  import "DPI-C" function void tb_board_sample(
    input int  column,
    input real value,
    input real gain,
    input int  settled
  );
  import "DPI-C" function int tb_board_row_settled(input int row);
  import "DPI-C" function real tb_board_row_offset(input int row);
  import "DPI-C" function real tb_board_row_weight(input int row);

  // ==========================================================================
  // Results
  // ==========================================================================

  localparam real COUPLE_SCALE = real'(longint'(1) << COUPLE_FRAC);
  localparam real GAIN_SCALE = real'(longint'(1) << GAIN_FRAC);

  tally_t                                        samples;
  longint unsigned                               frames_full;
  longint unsigned                               inversions;
  real                                           worst_share;
  real                                           widest;
  bit                                            coupled;
  bit                                            singular;

  // ==========================================================================
  // State
  // ==========================================================================

  logic            [1:0][N_ELEC-1:0][GAIN_W-1:0] cal_gain;
  logic            [1:0][N_ELEC-1:0][CODE_W-1:0] cal_offset;

  // Terms the matrix was built from
  int                                            term_offset [N_ELEC][N_TERMS];
  int                                            term_coef   [N_ELEC][N_TERMS];
  bit                                            terms_known;

  initial begin
    cal_gain    = '0;
    cal_offset  = '0;
    terms_known = 1'b0;
    tally_clear(samples);
    frames_full = 0;
    inversions  = 0;
    worst_share = 0.0;
    widest      = 1.0;
    coupled     = 1'b0;
    singular    = 1'b0;
  end

  // ==========================================================================
  // Calibration snoop
  // ==========================================================================

`ifndef TB_PORTS_ONLY
  always @(posedge i_clk) begin
    int   word;
    cal_t cal;
    if (i_rst_n && cal_write(i_tbl_wr, int'(N_ELEC), word, cal)) begin
      cal_gain[i_tbl_wr.bank][word]   = cal.gain;
      cal_offset[i_tbl_wr.bank][word] = cal.offset;
    end
  end
`endif

  // ==========================================================================
  // Matrix of the terms in play
  // ==========================================================================

  function automatic bit terms_changed(input int frame);
    bit changed;
    changed = !terms_known;
    for (int e = 0; e < int'(N_ELEC); e++) begin
      for (int t = 0; t < int'(N_TERMS); t++) begin
        int offset;
        int coef;
        void'(bcy_model_term(frame, e, t, offset, coef));
        if (offset != term_offset[e][t] || coef != term_coef[e][t]) begin
          changed = 1'b1;
        end
        term_offset[e][t] = offset;
        term_coef[e][t]   = coef;
      end
    end
    terms_known = 1'b1;
    return changed;
  endfunction

  function automatic void build_matrix(input int frame);
    tb_board_clear();
    for (int e = 0; e < int'(N_ELEC); e++) begin
      for (int t = 0; t < int'(N_TERMS); t++) begin
        int neighbor;
        neighbor = e + term_offset[e][t];
        if (term_coef[e][t] != 0 && neighbor >= 0 && neighbor < int'(N_ELEC)) begin
          tb_board_term(e, neighbor, real'(term_coef[e][t]) / COUPLE_SCALE);
          coupled = 1'b1;
        end
      end
    end
    inversions++;
    if (tb_board_invert() != 0) begin
      if (!singular) begin
        fail($sformatf("frame %0d: I + C of the terms in play is singular", frame));
      end
      singular = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Frame check
  // ==========================================================================

  function automatic bit all_owned(input int frame);
    for (int e = 0; e < int'(N_ELEC); e++) begin
      if (bcy_model_evaluated(frame, e) == 0 && bcy_model_rested(frame, e) == 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int bank_of(input int frame, input int e);
    int bank;
    bank = bcy_model_cal_bank(frame, e);
    return bank < 0 ? int'(i_bank) : bank;
  endfunction

  function automatic void check_frame(input longint frame);
    real line[N_ELEC];
    real gain[N_ELEC];
    if (frame < 0 || frame >= longint'(bcy_model_frames()) || !all_owned(int'(frame))) begin
      return;
    end
    frames_full++;
    if (terms_changed(int'(frame))) begin
      build_matrix(int'(frame));
    end

    // Filtered outputs back into planned units
    for (int e = 0; e < int'(N_ELEC); e++) begin
      int  bank;
      real offset;
      bank    = bank_of(int'(frame), e);
      gain[e] = real'(cal_gain[bank][e]) / GAIN_SCALE;
      offset  = real'($signed(cal_offset[bank][e]));
      line[e] = $bitstoreal(i_line[e]);
      tb_board_sample(e, gain[e] != 0.0 ? (line[e] - offset) / gain[e] : 0.0, gain[e],
                      int'(i_settled[e] && gain[e] != 0.0));
    end

    // Coupled value against the plan. The value is formed as the filtered
    // output plus a correction, so an uncoupled row gives the line check's
    // own figure exactly.
    for (int e = 0; e < int'(N_ELEC); e++) begin
      real planned;
      real value;
      real error;
      real tolerance;
      planned = bcy_model_line(int'(frame), e);
      if (real_is_nan(planned) || tb_board_row_settled(e) == 0) begin
        continue;
      end
      value     = line[e] + gain[e] * tb_board_row_offset(e);
      tolerance = LINE_TOLERANCE_LSB * tb_board_row_weight(e);
      error     = distance(value, planned);
      if (error / tolerance > worst_share) begin
        worst_share = error / tolerance;
      end
      if (tolerance / LINE_TOLERANCE_LSB > widest) begin
        widest = tolerance / LINE_TOLERANCE_LSB;
      end
      if (tally_add(samples, error, tolerance)) begin
        fail($sformatf(
             "frame %0d electrode %0d: coupled board value %f is %f LSB from the planned %f, limit %f",
             frame,
             e,
             value,
             error,
             planned,
             tolerance
             ));
      end
    end
  endfunction

  // Filters and skip windows of the streams change on the strobe edge, so
  // they are read one picosecond later
  task automatic take_strobe(input longint now);
    #1;
    check_frame((now - STROBE_TICK) / 16);
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      terms_known = 1'b0;
    end else if (i_enable && !i_stop && i_update && longint'(i_tick) >= STROBE_TICK) begin
      fork
        take_strobe(longint'(i_tick));
      join_none
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  function automatic void report();
    $display(
        "board: %0d samples compared in %0d frames with every electrode owned, %0d beyond the limit, worst %0.4f LSB, %0.3f of its limit",
        samples.compared, frames_full, samples.over, samples.worst, worst_share);
    $display("board: %0d matrices inverted, widest limit %0.4f times %0.2f LSB, %s", inversions,
             widest, LINE_TOLERANCE_LSB, coupled ? "coupled" : "no coupling term in play");
    if (coupled) begin
      check(samples.compared > 0, "coupling in play and no board sample compared");
    end
    check(samples.over == 0, $sformatf("%0d coupled board values beyond their limit", samples.over
          ));
    check(!singular, "a singular coupling matrix was met");
  endfunction

endmodule
