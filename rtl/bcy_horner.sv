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
    output htag_t       [N_PIPES-1:0] o_htag,
    output hslot_t      [N_PIPES-1:0] o_hslot
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned COEF_WORD_W = 2 * $bits(coef_row_t);
  localparam int unsigned WORD_ADDR_W = $clog2(COEF_WORDS);
  localparam int unsigned FIRST_OUT = PH_FANOUT + HORNER_LAT;
  localparam int unsigned FIRST_TAG = PH_FANOUT + HTAG_LAT;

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

  // Entry stage, then one copy per pipeline next to its four macros
  logic                                    wr_take;
  logic                                    wr_valid_r;
  logic                                    wr_bank_r;
  logic [     PIPE_W-1:0]                  wr_pipe_r;
  logic [WORD_ADDR_W-1:0]                  wr_word_r;
  logic [COEF_WORD_W-1:0]                  wr_data_r;
  logic [    N_PIPES-1:0]                  pipe_take;
  logic [    N_PIPES-1:0]                  pipe_wr_valid_r;
  logic [    N_PIPES-1:0]                  pipe_wr_bank_r;
  logic [    N_PIPES-1:0][WORD_ADDR_W-1:0] pipe_wr_word_r;
  logic [    N_PIPES-1:0][COEF_WORD_W-1:0] pipe_wr_data_r;

  assign wr_take = i_tbl_wr.valid && (i_tbl_wr.table_id == TBL_COEF);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= wr_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_take) begin
      wr_bank_r <= i_tbl_wr.bank;
      wr_pipe_r <= i_tbl_wr.addr[WORD_ADDR_W+:PIPE_W];
      wr_word_r <= i_tbl_wr.addr[WORD_ADDR_W-1:0];
      wr_data_r <= i_tbl_wr.data[COEF_WORD_W-1:0];
    end
  end

  for (genvar p = 0; p < N_PIPES; p++) begin : g_pipe_wr
    assign pipe_take[p] = wr_valid_r && (wr_pipe_r == PIPE_W'(p));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pipe_wr_valid_r[p] <= 1'b0;
      end else begin
        pipe_wr_valid_r[p] <= pipe_take[p];
      end
    end

    always_ff @(posedge i_clk) begin
      if (pipe_take[p]) begin
        pipe_wr_bank_r[p] <= wr_bank_r;
        pipe_wr_word_r[p] <= wr_word_r;
        pipe_wr_data_r[p] <= wr_data_r;
      end
    end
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
        .i_wr_valid(pipe_wr_valid_r[p]),
        .i_wr_bank (pipe_wr_bank_r[p]),
        .i_wr_word (pipe_wr_word_r[p]),
        .i_wr_data (pipe_wr_data_r[p]),
        .o_htag    (o_htag[p]),
        .o_hslot   (o_hslot[p])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned WARM_W = $clog2(FIRST_OUT + 1);

  // Cycles since reset, saturating, so that a tick loaded below FIRST_OUT
  // does not switch the schedule check off
  logic [WARM_W-1:0] warm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r <= '0;
    end else if (warm_r != WARM_W'(FIRST_OUT)) begin
      warm_r <= warm_r + WARM_W'(1);
    end
  end

  logic              hslot_due;
  logic [SLOT_W-1:0] hslot_due_slot;

  assign hslot_due_slot = SLOT_W'(i_time.phase - PHASE_W'(FIRST_OUT));
  assign hslot_due      = (warm_r == WARM_W'(FIRST_OUT)) && (hslot_due_slot < SLOT_W'(N_SLOTS));

  logic              htag_due;
  logic [SLOT_W-1:0] htag_due_slot;

  assign htag_due_slot = SLOT_W'(i_time.phase - PHASE_W'(FIRST_TAG));
  assign htag_due      = (warm_r == WARM_W'(FIRST_OUT)) && (htag_due_slot < SLOT_W'(N_SLOTS));

  for (genvar p = 0; p < N_PIPES; p++) begin : g_check
    property p_htag_schedule;
      @(posedge i_clk) disable iff (!i_rst_n)
        (warm_r == WARM_W'(FIRST_OUT)) |-> (o_htag[p].valid == htag_due);
    endproperty
    a_htag_schedule :
    assert property (p_htag_schedule);

    property p_htag_slot;
      @(posedge i_clk) disable iff (!i_rst_n) o_htag[p].valid |-> (o_htag[p].slot == htag_due_slot);
    endproperty
    a_htag_slot :
    assert property (p_htag_slot);

    // The tag names the record that leaves HORNER_LAT - HTAG_LAT cycles later
    htag_t record_tag;

    always_comb begin
      record_tag.valid = o_hslot[p].valid;
      record_tag.eval  = o_hslot[p].eval;
      record_tag.rest  = o_hslot[p].rest;
      record_tag.bank  = o_hslot[p].bank;
      record_tag.slot  = o_hslot[p].slot;
    end

    property p_htag_record;
      @(posedge i_clk) disable iff (!i_rst_n)
        (warm_r == WARM_W'(FIRST_OUT)) |-> (record_tag == $past(
          o_htag[p], HORNER_LAT - HTAG_LAT
      ));
    endproperty
    a_htag_record :
    assert property (p_htag_record);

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

  // A coefficient write reaches its pipeline's macros two cycles after it
  // enters, within the stages that the DMA counts
  localparam int unsigned WR_STAGES = 2;

  // Reset history, one bit for each edge of look-back
  // Look-back checks are held off while any bit of reset_began_r is set,
  // because their past values still hold the state from before the reset.
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n.
  logic                 rst_n_q;
  logic [WR_STAGES-1:0] reset_began_r;

  always_ff @(posedge i_clk) begin
    rst_n_q       <= i_rst_n;
    reset_began_r <= {reset_began_r[WR_STAGES-2:0], !i_rst_n && rst_n_q};
  end

  if (WR_STAGES + 1 > TBL_WR_STAGES) begin : g_wr_depth_check
    $error(
        "bcy_horner: %0d write stages exceed the %0d the DMA counts", WR_STAGES + 1, TBL_WR_STAGES
    );
  end

  logic [1+WORD_ADDR_W+COEF_WORD_W-1:0] in_payload;
  logic [1+WORD_ADDR_W+COEF_WORD_W-1:0] pipe_payload[N_PIPES];

  assign in_payload = {
    i_tbl_wr.bank, i_tbl_wr.addr[WORD_ADDR_W-1:0], i_tbl_wr.data[COEF_WORD_W-1:0]
  };

  for (genvar p = 0; p < N_PIPES; p++) begin : g_wr_check
    assign pipe_payload[p] = {pipe_wr_bank_r[p], pipe_wr_word_r[p], pipe_wr_data_r[p]};

    property p_wr_arrives;
      @(posedge i_clk) disable iff (!i_rst_n)
        (reset_began_r == '0) |-> pipe_wr_valid_r[p] == $past(
          wr_take && (i_tbl_wr.addr[WORD_ADDR_W+:PIPE_W] == PIPE_W'(p)), WR_STAGES
      );
    endproperty
    a_wr_arrives :
    assert property (p_wr_arrives);

    property p_wr_payload;
      @(posedge i_clk) disable iff (!i_rst_n)
        (reset_began_r == '0) && pipe_wr_valid_r[p] |-> (pipe_payload[p] == $past(
          in_payload, WR_STAGES
      ));
    endproperty
    a_wr_payload :
    assert property (p_wr_payload);
  end

  property p_wr_one_pipe;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        pipe_wr_valid_r
    );
  endproperty
  a_wr_one_pipe :
  assert property (p_wr_one_pipe);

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
