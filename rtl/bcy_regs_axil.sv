// ============================================================================
// bcy_regs_axil.sv : AXI4-Lite slave channels of the register file
// ============================================================================

module bcy_regs_axil
  import bcy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                  i_s_awvalid,
    output logic                  o_s_awready,
    input  logic [REG_ADDR_W-1:0] i_s_awaddr,
    input  logic                  i_s_wvalid,
    output logic                  o_s_wready,
    input  logic [          31:0] i_s_wdata,
    output logic                  o_s_bvalid,
    input  logic                  i_s_bready,
    output logic [           1:0] o_s_bresp,
    input  logic                  i_s_arvalid,
    output logic                  o_s_arready,
    input  logic [REG_ADDR_W-1:0] i_s_araddr,
    output logic                  o_s_rvalid,
    input  logic                  i_s_rready,
    output logic [          31:0] o_s_rdata,
    output logic [           1:0] o_s_rresp,

    // Register file access
    output logic                  o_wr_valid,
    output logic [REG_ADDR_W-1:0] o_wr_addr,
    output logic [          31:0] o_wr_data,
    input  logic                  i_wr_err,
    output logic                  o_rd_valid,
    output logic [REG_ADDR_W-1:0] o_rd_addr,
    input  logic                  i_rd_ack,
    input  logic [          31:0] i_rd_data,
    input  logic                  i_rd_err
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Write address and data
  // ==========================================================================

  // Each channel holds one transfer until the write is performed, so AW and W
  // can arrive in either order.
  logic                  aw_full_r;
  logic [REG_ADDR_W-1:0] aw_addr_r;
  logic                  w_full_r;
  logic [          31:0] w_data_r;
  logic                  aw_take;
  logic                  w_take;
  logic                  b_valid_r;
  logic [           1:0] b_resp_r;
  logic                  perform;

  assign o_s_awready = i_rst_n && !aw_full_r;
  assign o_s_wready  = i_rst_n && !w_full_r;
  assign aw_take     = i_s_awvalid && o_s_awready;
  assign w_take      = i_s_wvalid && o_s_wready;
  assign perform     = aw_full_r && w_full_r && !b_valid_r;

  // Each flag loads its take whenever it changes. Set and clear arms would
  // never meet, and the equivalence reference would leave the next value x
  // outside both.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
    end else begin
      if (aw_take || perform) begin
        aw_full_r <= aw_take;
      end
      if (w_take || perform) begin
        w_full_r <= w_take;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_s_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_s_wdata;
    end
  end

  assign o_wr_valid = perform;
  assign o_wr_addr  = aw_addr_r;
  assign o_wr_data  = w_data_r;

  // ==========================================================================
  // Write response
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_resp_r  <= RESP_OKAY;
    end else if (perform) begin
      b_valid_r <= 1'b1;
      b_resp_r  <= i_wr_err ? RESP_SLVERR : RESP_OKAY;
    end else if (i_s_bready) begin
      b_valid_r <= 1'b0;
    end
  end

  assign o_s_bvalid = b_valid_r;
  assign o_s_bresp  = b_resp_r;

  // ==========================================================================
  // Read
  // ==========================================================================

  // A read is sampled by the register file in the cycle after its address
  // handshake, and its data returns one cycle later.
  logic                  rd_busy_r;
  logic                  rd_start_r;
  logic [REG_ADDR_W-1:0] rd_addr_r;
  logic                  r_valid_r;
  logic [          31:0] r_data_r;
  logic [           1:0] r_resp_r;
  logic                  ar_take;

  assign o_s_arready = i_rst_n && !rd_busy_r;
  assign ar_take     = i_s_arvalid && o_s_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r  <= 1'b0;
      rd_start_r <= 1'b0;
    end else begin
      rd_start_r <= ar_take;
      if (ar_take) begin
        rd_busy_r <= 1'b1;
      end else if (r_valid_r && i_s_rready) begin
        rd_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      rd_addr_r <= i_s_araddr;
    end
  end

  assign o_rd_valid = rd_start_r;
  assign o_rd_addr  = rd_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      r_data_r  <= '0;
      r_resp_r  <= RESP_OKAY;
    end else if (i_rd_ack) begin
      r_valid_r <= 1'b1;
      r_data_r  <= i_rd_data;
      r_resp_r  <= i_rd_err ? RESP_SLVERR : RESP_OKAY;
    end else if (i_s_rready) begin
      r_valid_r <= 1'b0;
    end
  end

  assign o_s_rvalid = r_valid_r;
  assign o_s_rdata  = r_data_r;
  assign o_s_rresp  = r_resp_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Master holds valid and payload until ready
  property p_aw_held;
    @(posedge i_clk) i_rst_n && i_s_awvalid && !o_s_awready |=> i_s_awvalid && $stable(
        i_s_awaddr
    );
  endproperty
  a_aw_held :
  assert property (p_aw_held);

  property p_w_held;
    @(posedge i_clk) i_rst_n && i_s_wvalid && !o_s_wready |=> i_s_wvalid && $stable(
        i_s_wdata
    );
  endproperty
  a_w_held :
  assert property (p_w_held);

  property p_ar_held;
    @(posedge i_clk) i_rst_n && i_s_arvalid && !o_s_arready |=> i_s_arvalid && $stable(
        i_s_araddr
    );
  endproperty
  a_ar_held :
  assert property (p_ar_held);

  // Responses held until taken
  property p_b_held;
    @(posedge i_clk) i_rst_n && o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(
        o_s_bresp
    );
  endproperty
  a_b_held :
  assert property (p_b_held);

  property p_r_held;
    @(posedge i_clk) i_rst_n && o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
        o_s_rdata
    ) && $stable(
        o_s_rresp
    );
  endproperty
  a_r_held :
  assert property (p_r_held);

  // One read in flight, and its data comes back exactly once
  property p_ack_when_busy;
    @(posedge i_clk) i_rst_n && i_rd_ack |-> rd_busy_r && !r_valid_r;
  endproperty
  a_ack_when_busy :
  assert property (p_ack_when_busy);

  property p_read_latency;
    @(posedge i_clk) i_rst_n && o_rd_valid |=> i_rd_ack;
  endproperty
  a_read_latency :
  assert property (p_read_latency);

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_s_bvalid && !o_s_rvalid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset);
`endif

endmodule
