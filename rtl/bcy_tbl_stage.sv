// ============================================================================
// bcy_tbl_stage.sv : one register stage of the table write bus
// ============================================================================

module bcy_tbl_stage
  import bcy_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  tbl_wr_t i_tbl_wr,
    input  logic    i_take,
    output tbl_wr_t o_tbl_wr
);

  logic    take;
  tbl_wr_t stage_r;

  assign take = i_tbl_wr.valid && i_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r.valid <= 1'b0;
    end else begin
      stage_r.valid <= take;
    end
  end

  // Payload loads only with a write this stage keeps
  always_ff @(posedge i_clk) begin
    if (take) begin
      stage_r.table_id <= i_tbl_wr.table_id;
      stage_r.bank     <= i_tbl_wr.bank;
      stage_r.addr     <= i_tbl_wr.addr;
      stage_r.data     <= i_tbl_wr.data;
    end
  end

  assign o_tbl_wr = stage_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reset history
  // Look-back checks are held off while reset_began_r is set, because their
  // past values still hold the state from before the reset. disable iff sees
  // the reset released on its last edge, so checks that span edges are also
  // gated by the sampled i_rst_n.
  logic rst_n_q;
  logic reset_began_r;

  always_ff @(posedge i_clk) begin
    rst_n_q       <= i_rst_n;
    reset_began_r <= !i_rst_n && rst_n_q;
  end

  property p_valid_forward;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r |-> o_tbl_wr.valid == $past(
        take
    );
  endproperty
  a_valid_forward :
  assert property (p_valid_forward);

  property p_payload_forward;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && o_tbl_wr.valid |-> (o_tbl_wr == $past(
        i_tbl_wr
    ));
  endproperty
  a_payload_forward :
  assert property (p_payload_forward);
`endif

endmodule
