// ============================================================================
// bcy_post_mix.sv : crosstalk mixing of neighbor values
// ============================================================================

module bcy_post_mix
  import bcy_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  logic    [ SLOT_W-1:0]              i_slot,
    input  hval_t   [N_PIPES-1:0]              i_nbr,
    input  couple_t [N_PIPES-1:0][N_TERMS-1:0] i_terms,
    output logic                               o_valid,
    output logic    [ SLOT_W-1:0]              o_slot,
    output wval_t   [N_PIPES-1:0]              o_w
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // Slots s - 1, s and s + 1 side by side, electrode 16s + p at N_PIPES + p
  localparam int unsigned N_WINDOW = 3 * N_PIPES;
  localparam int unsigned N_CODES = 2 ** OFFSET_CODE_W;

  // Registers: input, window and term select here, then three in
  // bcy_post_mix_sum
  localparam int unsigned WINDOW_STAGE = 1;
  localparam int unsigned SUM_LAT = 3;

  typedef logic [N_TERMS-1:0][COUPLE_W-1:0] coefs_t;

  function automatic int code_offset(input int code);
    return (code < int'(OFFSET_MAX)) ? code + 1 : code - int'(N_CODES);
  endfunction

  // ==========================================================================
  // Valid and slot
  // ==========================================================================

  logic [MIX_LAT:0]             valid_r;
  logic [MIX_LAT:0][SLOT_W-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[MIX_LAT-1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r <= {slot_r[MIX_LAT-1:0], i_slot};
  end

  assign o_valid = valid_r[MIX_LAT];
  assign o_slot  = slot_r[MIX_LAT];

  // ==========================================================================
  // Three-slot window
  // ==========================================================================

  // Slot s is mixed one cycle after slot s + 1 arrives. Next to slot 0 and
  // slot 11 the window holds values of idle cycles, which the range mask
  // below removes.
  hval_t   [N_PIPES-1:0]              nbr_next_r;
  hval_t   [N_PIPES-1:0]              nbr_cur_r;
  hval_t   [N_PIPES-1:0]              nbr_prev_r;
  couple_t [N_PIPES-1:0][N_TERMS-1:0] terms_in_r;
  couple_t [N_PIPES-1:0][N_TERMS-1:0] terms_win_r;

  always_ff @(posedge i_clk) begin
    nbr_next_r  <= i_nbr;
    nbr_cur_r   <= nbr_next_r;
    nbr_prev_r  <= nbr_cur_r;
    terms_in_r  <= i_terms;
    terms_win_r <= terms_in_r;
  end

  hval_t window[N_WINDOW];

  always_comb begin
    for (int p = 0; p < N_PIPES; p++) begin
      window[p]           = nbr_prev_r[p];
      window[N_PIPES+p]   = nbr_cur_r[p];
      window[2*N_PIPES+p] = nbr_next_r[p];
    end
  end

  // ==========================================================================
  // Term select
  // ==========================================================================

  // Codes whose neighbor of pipeline p lies in the slot before or after
  logic   [N_PIPES-1:0][N_CODES-1:0] reach_back;
  logic   [N_PIPES-1:0][N_CODES-1:0] reach_ahead;
  hval_t  [N_PIPES-1:0][N_CODES-1:0] candidate;
  logic                              first_slot;
  logic                              last_slot;
  logic   [N_PIPES-1:0][N_TERMS-1:0] term_out;

  hval_t  [N_PIPES-1:0]              sel_own_r;
  hval_t  [N_PIPES-1:0][N_TERMS-1:0] sel_nbr_r;
  coefs_t [N_PIPES-1:0]              sel_coef_r;

  assign first_slot = (slot_r[WINDOW_STAGE] == SLOT_W'(0));
  assign last_slot  = (slot_r[WINDOW_STAGE] == SLOT_W'(N_SLOTS - 1));

  always_comb begin
    for (int p = 0; p < N_PIPES; p++) begin
      for (int k = 0; k < N_CODES; k++) begin
        reach_back[p][k]  = (p + code_offset(k) < 0);
        reach_ahead[p][k] = (p + code_offset(k) >= int'(N_PIPES));
        candidate[p][k]   = window[int'(N_PIPES)+p+code_offset(k)];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < N_PIPES; p++) begin
      for (int t = 0; t < N_TERMS; t++) begin
        term_out[p][t] = (first_slot && reach_back[p][terms_win_r[p][t].offset])
                      || (last_slot && reach_ahead[p][terms_win_r[p][t].offset]);
      end
    end
  end

  // Terms outside the electrode range select zero, so that a stale or
  // unknown window value never reaches the sum
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < N_PIPES; p++) begin
      sel_own_r[p] <= nbr_cur_r[p];
      for (int t = 0; t < N_TERMS; t++) begin
        sel_nbr_r[p][t]  <= term_out[p][t] ? '0 : candidate[p][terms_win_r[p][t].offset];
        sel_coef_r[p][t] <= terms_win_r[p][t].coef;
      end
    end
  end

  // ==========================================================================
  // Products and sum
  // ==========================================================================

  for (genvar p = 0; p < N_PIPES; p++) begin : g_pipe
    bcy_post_mix_sum u_sum (
        .i_clk (i_clk),
        .i_own (sel_own_r[p]),
        .i_nbr (sel_nbr_r[p]),
        .i_coef(sel_coef_r[p]),
        .o_w   (o_w[p])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reset history, one bit for each edge of look-back
  // Look-back checks are held off while any bit of reset_began_r is set,
  // because their past values still hold the state from before the reset.
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n.
  logic             rst_n_q;
  logic [MIX_LAT:0] reset_began_r;

  always_ff @(posedge i_clk) begin
    rst_n_q       <= i_rst_n;
    reset_began_r <= {reset_began_r[MIX_LAT-1:0], !i_rst_n && rst_n_q};
  end

  // Inputs of the last MIX_LAT + 2 cycles, newest first, so that the slot
  // leaving now and both neighbor slots are still held
  localparam int unsigned CHECK_DEPTH = MIX_LAT + 2;
  localparam int unsigned CHECK_OWN = MIX_LAT;

  typedef hval_t [CHECK_DEPTH-1:0][N_PIPES-1:0] check_nbr_t;

  check_nbr_t                                             check_nbr_r;
  couple_t    [CHECK_DEPTH-1:0][N_PIPES-1:0][N_TERMS-1:0] check_terms_r;

  always_ff @(posedge i_clk) begin
    check_nbr_r   <= {check_nbr_r[CHECK_DEPTH-2:0], i_nbr};
    check_terms_r <= {check_terms_r[CHECK_DEPTH-2:0], i_terms};
  end

  // w = n + (S >>> 17) straight from the formula, on electrode numbers
  function automatic logic signed [63:0] formula_w(
      input int slot, input int pipe, input couple_t [N_TERMS-1:0] terms, input check_nbr_t nbr);
    logic signed [63:0] sum;
    int                 electrode;
    int                 neighbor;
    int                 age;

    electrode = int'(N_PIPES) * slot + pipe;
    sum       = '0;
    for (int t = 0; t < N_TERMS; t++) begin
      if ($isunknown(terms[t].offset)) begin
        return 'x;
      end
      neighbor = electrode + code_offset(int'(terms[t].offset));
      if (neighbor >= 0 && neighbor < int'(N_ELEC)) begin
        age = int'(CHECK_OWN) - ((neighbor >> PIPE_W) - slot);
        sum = sum + 64'(terms[t].coef) * 64'(nbr[age][neighbor&(int'(N_PIPES)-1)]);
      end
    end
    return 64'(nbr[CHECK_OWN][pipe]) + (sum >>> COUPLE_FRAC);
  endfunction

  logic signed [63:0] check_w[N_PIPES];

  always_comb begin
    for (int p = 0; p < N_PIPES; p++) begin
      check_w[p] = formula_w(int'(o_slot), p, check_terms_r[CHECK_OWN][p], check_nbr_r);
    end
  end

  for (genvar p = 0; p < N_PIPES; p++) begin : g_pipe_checks
    // Skipped only where the formula itself is unknown
    property p_w_formula;
      @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $isunknown(
          check_w[p]
      ) || (64'(o_w[p]) == check_w[p]);
    endproperty
    a_w_formula :
    assert property (p_w_formula);
  end

  if (WINDOW_STAGE + 2 + SUM_LAT != MIX_LAT + 1) begin : g_latency_check
    $error("bcy_post_mix stages do not add up to MIX_LAT + 1");
  end

  // Cycles since reset, so that no delayed sample reaches back into it
  logic [MIX_LAT:0] awake_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_r <= '0;
    end else begin
      awake_r <= {awake_r[MIX_LAT-1:0], 1'b1};
    end
  end

  // Both directions, so that the cycles before the first edge add nothing
  property p_valid_delay;
    @(posedge i_clk) disable iff (!i_rst_n) awake_r[MIX_LAT] && $past(
        i_valid, MIX_LAT + 1
    ) |-> o_valid;
  endproperty
  a_valid_delay :
  assert property (p_valid_delay);

  property p_valid_cause;
    @(posedge i_clk) disable iff (!i_rst_n) (reset_began_r == '0) && o_valid |-> $past(
        i_valid, MIX_LAT + 1
    );
  endproperty
  a_valid_cause :
  assert property (p_valid_cause);

  property p_slot_delay;
    @(posedge i_clk) disable iff (!i_rst_n) (reset_began_r == '0) && o_valid |-> o_slot == $past(
        i_slot, MIX_LAT + 1
    );
  endproperty
  a_slot_delay :
  assert property (p_slot_delay);

  // Slot s + 1 must follow slot s in the next cycle, or the window is wrong
  property p_slot_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_slot < SLOT_W'(N_SLOTS);
  endproperty
  a_slot_range :
  assert property (p_slot_range);

  property p_slot_next;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_valid && (i_slot < SLOT_W'(N_SLOTS - 1)) |=> i_valid && (i_slot == $past(
        i_slot
    ) + SLOT_W'(1));
  endproperty
  a_slot_next :
  assert property (p_slot_next);

  property p_slot_first;
    @(posedge i_clk) disable iff (!i_rst_n)
      !reset_began_r[0] && i_valid && (i_slot != '0) |-> $past(
        i_valid
    ) && ($past(
        i_slot
    ) + SLOT_W'(1) == i_slot);
  endproperty
  a_slot_first :
  assert property (p_slot_first);
`endif

endmodule
