// ============================================================================
// bcy_horner.sv : sixteen Horner pipelines with coefficient banks
// ============================================================================

module bcy_horner
  import bcy_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  frame_time_t               i_time,
    input  tbl_wr_t                   i_tbl_wr,
    input  owner_t      [ N_ELEC-1:0] i_owner,
    input  lane_ctx_t   [N_LANES-1:0] i_lane_ctx,
    input  loc_t        [N_LANES-1:0] i_loc,
    output hslot_t      [N_PIPES-1:0] o_hslot
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned COEF_WORD_W = 2 * $bits(coef_row_t);
  localparam int unsigned WORD_ADDR_W = $clog2(COEF_WORDS);
  localparam int unsigned FIRST_OUT = PH_FANOUT + HORNER_LAT;

  // ==========================================================================
  // Issue slot
  // ==========================================================================

  // Decoded a cycle ahead from the phase, because the slot selects owners in
  // all 16 pipelines. The phase advances by one every cycle.
  logic              issue_r;
  logic [SLOT_W-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
      slot_r  <= '0;
    end else begin
      issue_r <= (i_time.phase + PHASE_W'(1) >= PHASE_W'(PH_FANOUT))
              && (i_time.phase + PHASE_W'(1) < PHASE_W'(PH_FANOUT + N_SLOTS));
      slot_r <= SLOT_W'(i_time.phase + PHASE_W'(1) - PHASE_W'(PH_FANOUT));
    end
  end

  logic unused_time;
  assign unused_time = ^{i_time.sample, i_time.fanout};

  // ==========================================================================
  // Table write
  // ==========================================================================

  // Registered once here, because the word fans out to all 64 macros
  logic                   wr_valid_r;
  logic                   wr_bank_r;
  logic [     PIPE_W-1:0] wr_pipe_r;
  logic [WORD_ADDR_W-1:0] wr_word_r;
  logic [COEF_WORD_W-1:0] wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= i_tbl_wr.valid && (i_tbl_wr.table_id == TBL_COEF);
    end
  end

  always_ff @(posedge i_clk) begin
    wr_bank_r <= i_tbl_wr.bank;
    wr_pipe_r <= i_tbl_wr.addr[WORD_ADDR_W+:PIPE_W];
    wr_word_r <= i_tbl_wr.addr[WORD_ADDR_W-1:0];
    wr_data_r <= i_tbl_wr.data[COEF_WORD_W-1:0];
  end

  // ==========================================================================
  // Pipelines
  // ==========================================================================

  for (genvar p = 0; p < N_PIPES; p++) begin : g_pipe
    owner_t [N_SLOTS-1:0] pipe_owner;

    for (genvar s = 0; s < N_SLOTS; s++) begin : g_owner
      assign pipe_owner[s] = i_owner[s*N_PIPES+p];
    end

    bcy_horner_pipe #(
        .PIPE(p)
    ) u_pipe (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_issue   (issue_r),
        .i_slot    (slot_r),
        .i_owner   (pipe_owner),
        .i_lane_ctx(i_lane_ctx),
        .i_loc     (i_loc),
        .i_wr_valid(wr_valid_r && (wr_pipe_r == PIPE_W'(p))),
        .i_wr_bank (wr_bank_r),
        .i_wr_word (wr_word_r),
        .i_wr_data (wr_data_r),
        .o_hslot   (o_hslot[p])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic              hslot_due;
  logic [SLOT_W-1:0] hslot_due_slot;

  assign hslot_due_slot = SLOT_W'(i_time.phase - PHASE_W'(FIRST_OUT));
  assign hslot_due      = (i_time.tick >= 64'(FIRST_OUT)) && (hslot_due_slot < SLOT_W'(N_SLOTS));

  for (genvar p = 0; p < N_PIPES; p++) begin : g_check
    property p_hslot_schedule;
      @(posedge i_clk) disable iff (!i_rst_n) o_hslot[p].valid == hslot_due;
    endproperty
    a_hslot_schedule :
    assert property (p_hslot_schedule);

    property p_hslot_slot;
      @(posedge i_clk) disable iff (!i_rst_n)
        o_hslot[p].valid |-> (o_hslot[p].slot == hslot_due_slot);
    endproperty
    a_hslot_slot :
    assert property (p_hslot_slot);
  end

  property p_issue_schedule;
    @(posedge i_clk) disable iff (!i_rst_n)
      issue_r == ((i_time.phase >= PHASE_W'(PH_FANOUT))
                 && (i_time.phase < PHASE_W'(PH_FANOUT + N_SLOTS)));
  endproperty
  a_issue_schedule :
  assert property (p_issue_schedule);

  property p_phase_follows_tick;
    @(posedge i_clk) disable iff (!i_rst_n) i_time.phase == i_time.tick[PHASE_W-1:0];
  endproperty
  a_phase_follows_tick :
  assert property (p_phase_follows_tick);
`endif

endmodule
