// ============================================================================
// bcy_post_nbr.sv : neighbor value, coupling terms and resting decision
// ============================================================================

module bcy_post_nbr
  import bcy_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  htag_t                 i_tag,
    input  logic                  i_tag_ramp,
    input  logic                  i_tag_bank,
    input  hslot_t                i_hslot,
    output hval_t                 o_nbr,
    output couple_t [N_TERMS-1:0] o_terms,
    output logic                  o_rest,
    input  logic                  i_fill_set,
    input  logic                  i_fill_clear,
    input  logic    [ SLOT_W-1:0] i_fill_slot,
    input  logic                  i_cal_wr_valid,
    input  logic                  i_cal_wr_bank,
    input  logic    [ SLOT_W-1:0] i_cal_wr_slot,
    input  couple_t [N_TERMS-1:0] i_cal_wr_couple,
    input  code_t                 i_cal_wr_rest,
    output logic    [N_SLOTS-1:0] o_filled
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // The coupled flag is worked out at the calibration write and kept with
  // the terms, so that it survives a reset as the tables do
  typedef struct packed {
    logic                  coupled;
    code_t                 rest;
    couple_t [N_TERMS-1:0] couple;
  } mix_cal_t;

  // ==========================================================================
  // Electrode state
  // ==========================================================================

  // Set while the pre-emphasis depth of the slot is not zero
  logic [N_SLOTS-1:0] filled_r;
  logic [N_SLOTS-1:0] filled_nxt;

  always_comb begin
    filled_nxt = filled_r;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (i_fill_slot == SLOT_W'(s)) begin
        if (i_fill_set) begin
          filled_nxt[s] = 1'b1;
        end else if (i_fill_clear) begin
          filled_nxt[s] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else begin
      filled_r <= filled_nxt;
    end
  end

  // ==========================================================================
  // Calibration write
  // ==========================================================================

  logic     cal_we;
  logic     cal_wr_coupled;
  mix_cal_t cal_wr_word;

  assign cal_we = i_rst_n && i_cal_wr_valid;

  always_comb begin
    cal_wr_coupled = 1'b0;
    for (int t = 0; t < N_TERMS; t++) begin
      if (i_cal_wr_couple[t].coef != '0) begin
        cal_wr_coupled = 1'b1;
      end
    end
    cal_wr_word.coupled = cal_wr_coupled;
    cal_wr_word.rest    = i_cal_wr_rest;
    cal_wr_word.couple  = i_cal_wr_couple;
  end

  // ==========================================================================
  // Read one cycle ahead
  // ==========================================================================

  // A live evaluation reads the terms of its lane's bank. Every other record
  // reads bank P, whose rest value stands in for an empty history and whose
  // coupled flag decides the resting.
  logic     tag_own_bank;
  logic     tag_bank;
  logic     filled_sel;
  logic     cal_re;
  logic     last_re;
  mix_cal_t rd_cal;
  hval_t    rd_last;

  htag_t    tag_r;
  logic     ramp_r;
  logic     use_last_r;

  assign tag_own_bank = i_tag.eval && !i_tag_ramp;
  assign tag_bank     = tag_own_bank ? i_tag.bank : i_tag_bank;
  assign cal_re       = i_rst_n && i_tag.valid;
  assign last_re      = i_rst_n && i_tag.valid && !i_tag.eval;

  always_comb begin
    filled_sel = 1'b0;
    for (int s = 0; s < N_SLOTS; s++) begin
      if (i_tag.slot == SLOT_W'(s)) begin
        filled_sel = filled_r[s];
      end
    end
  end

  bcy_ram_1r1w #(
      .WIDTH($bits(mix_cal_t)),
      .DEPTH(POST_CAL_DEPTH)
  ) u_couple_ram (
      .i_clk  (i_clk),
      .i_we   (cal_we),
      .i_waddr(post_cal_addr(i_cal_wr_bank, i_cal_wr_slot)),
      .i_wdata(cal_wr_word),
      .i_re   (cal_re),
      .i_raddr(post_cal_addr(tag_bank, i_tag.slot)),
      .o_rdata(rd_cal)
  );

  // hl, the Horner value of each slot's last live evaluation. It is not
  // reset, because it is read only while the history is not empty.
  logic last_we;

  assign last_we = i_rst_n && i_hslot.valid && i_hslot.eval && !ramp_r;

  bcy_ram_1r1w #(
      .WIDTH(HVAL_W),
      .DEPTH(N_SLOTS)
  ) u_last_ram (
      .i_clk  (i_clk),
      .i_we   (last_we),
      .i_waddr(i_hslot.slot),
      .i_wdata(i_hslot.value),
      .i_re   (last_re),
      .i_raddr(i_tag.slot),
      .o_rdata(rd_last)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r      <= '0;
      ramp_r     <= 1'b0;
      use_last_r <= 1'b0;
    end else begin
      tag_r      <= i_tag;
      ramp_r     <= i_tag_ramp;
      use_last_r <= filled_sel;
    end
  end

  // ==========================================================================
  // Neighbor value and terms
  // ==========================================================================

  hval_t rest_value;

  assign rest_value = hval_t'(rd_cal.rest) <<< GUARD_BITS;

  always_comb begin
    if (i_hslot.eval) begin
      o_nbr = i_hslot.value;
    end else if (use_last_r) begin
      o_nbr = rd_last;
    end else begin
      o_nbr = rest_value;
    end
  end

  assign o_terms = rd_cal.couple;

  logic unused_tag;
  assign unused_tag = ^{i_hslot.rest, i_hslot.bank, tag_r.bank};

  // ==========================================================================
  // Resting decision
  // ==========================================================================

  // The word read for a record that is not evaluated is always bank P's
  logic rest_nxt;
  logic rest_r;

  assign rest_nxt = tag_r.valid && tag_r.rest && !ramp_r && use_last_r && rd_cal.coupled;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rest_r <= 1'b0;
    end else begin
      rest_r <= rest_nxt;
    end
  end

  assign o_rest   = rest_r;
  assign o_filled = filled_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // An owned slot is either evaluated or resting, never both
  property p_rest_not_eval;
    @(posedge i_clk) disable iff (!i_rst_n) i_tag.valid && i_tag.rest |-> !i_tag.eval;
  endproperty
  a_rest_not_eval :
  assert property (p_rest_not_eval);

  // The coupled flag written with the terms agrees with them
  logic any_coef;

  always_comb begin
    any_coef = 1'b0;
    for (int t = 0; t < N_TERMS; t++) begin
      if (rd_cal.couple[t].coef != '0) begin
        any_coef = 1'b1;
      end
    end
  end

  // Evaluated records only, because a bank that was never loaded holds
  // whatever the memory started with
  property p_coupled_matches;
    @(posedge i_clk) disable iff (!i_rst_n) tag_r.valid && tag_r.eval && !$isunknown(
        rd_cal
    ) |-> (rd_cal.coupled == any_coef);
  endproperty
  a_coupled_matches :
  assert property (p_coupled_matches);

  // A resting record needs a history and a coupled bank P
  property p_rest_coupled;
    @(posedge i_clk) disable iff (!i_rst_n)
      rest_nxt |-> filled_r[tag_r.slot] && !tag_r.eval && any_coef;
  endproperty
  a_rest_coupled :
  assert property (p_rest_coupled);

  property p_fill_once;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_fill_set && i_fill_clear);
  endproperty
  a_fill_once :
  assert property (p_fill_once);
`endif

endmodule
