// ============================================================================
// bcy_regs_dma_rd.sv : DMA read master and table write bus register
// ============================================================================

module bcy_regs_dma_rd
  import bcy_pkg::*;
#(
    parameter  int unsigned LEN_W    = 14,
    localparam int unsigned BEAT_LSB = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // Load at the head of the queue
    input  logic                             i_start,
    input  logic                             i_loading,
    input  logic   [AXI_ADDR_W-1-BEAT_LSB:0] i_addr,
    input  logic   [              LEN_W-1:0] i_length,
    input  table_e                           i_table,
    input  logic                             i_bank,
    input  logic   [         TBL_ADDR_W-1:0] i_first,
    output logic                             o_idle,
    output logic                             o_failed,

    // AXI4 read master
    output logic                   o_m_arvalid,
    input  logic                   i_m_arready,
    output logic [ AXI_ADDR_W-1:0] o_m_araddr,
    output logic [  AXI_LEN_W-1:0] o_m_arlen,
    output logic [ AXI_SIZE_W-1:0] o_m_arsize,
    output logic [AXI_BURST_W-1:0] o_m_arburst,
    output logic [   AXI_ID_W-1:0] o_m_arid,
    output logic [AXI_CACHE_W-1:0] o_m_arcache,
    output logic [ AXI_PROT_W-1:0] o_m_arprot,
    input  logic                   i_m_rvalid,
    output logic                   o_m_rready,
    input  logic [     WORD_W-1:0] i_m_rdata,
    input  logic [ AXI_RESP_W-1:0] i_m_rresp,
    input  logic                   i_m_rlast,
    input  logic [   AXI_ID_W-1:0] i_m_rid,

    // Bus register, and the bus where it leaves the register unit
    output logic    o_bus_valid,
    output table_e  o_bus_table,
    output logic    o_bus_bank,
    output tbl_wr_t o_tbl_wr
);

  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_LSB;
  localparam int unsigned PAGE_HALF = PAGE_W / 2;
  localparam int unsigned OFF_W = PAGE_LSB - BEAT_LSB;
  localparam int unsigned PAGE_BEATS = 1 << OFF_W;
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned MAX_BURSTS = 4;
  localparam int unsigned BURST_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned BURST_LEN_W = $clog2(MAX_BEATS);
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_BURSTS + 1);

  localparam logic [AXI_SIZE_W-1:0] AXSIZE_32B = AXI_SIZE_W'(5);
  localparam logic [AXI_BURST_W-1:0] AXBURST_INCR = AXI_BURST_W'(1);

  // ==========================================================================
  // Burst generator
  // ==========================================================================

  // One burst is computed per pass. Crossing into the next 4 KB page takes
  // two more cycles, one per half of the 52-bit page increment.
  typedef enum logic [1:0] {
    GEN_IDLE,
    GEN_CALC,
    GEN_PAGE_LO,
    GEN_PAGE_HI
  } gen_state_e;

  gen_state_e                     gen_state_r;
  logic       [       PAGE_W-1:0] page_r;
  logic       [        OFF_W-1:0] off_r;
  logic                           page_carry_r;
  logic       [        LEN_W-1:0] remain_r;
  logic       [OUTSTANDING_W-1:0] outstanding_r;
  logic                           load_failed_r;
  logic                           ar_valid_r;
  logic       [   AXI_ADDR_W-1:0] ar_addr_r;
  logic       [  BURST_LEN_W-1:0] ar_len_r;
  logic                           ar_take;
  logic                           r_take;
  logic                           burst_end;
  logic                           issue;
  logic       [      BURST_W-1:0] room;
  logic       [      BURST_W-1:0] take_max;
  logic       [      BURST_W-1:0] burst_beats;
  logic       [          OFF_W:0] off_sum;

  assign ar_take   = ar_valid_r && i_m_arready;
  assign r_take    = i_m_rvalid && o_m_rready;
  assign burst_end = r_take && i_m_rlast;

  // Beats left in the page, capped at one burst
  always_comb begin
    if (off_r >= OFF_W'(PAGE_BEATS - MAX_BEATS)) begin
      room = BURST_W'((OFF_W + 1)'(PAGE_BEATS) - {1'b0, off_r});
    end else begin
      room = BURST_W'(MAX_BEATS);
    end
    if (remain_r < LEN_W'(MAX_BEATS)) begin
      take_max = BURST_W'(remain_r);
    end else begin
      take_max = BURST_W'(MAX_BEATS);
    end
    burst_beats = (take_max < room) ? take_max : room;
  end

  assign off_sum = {1'b0, off_r} + (OFF_W + 1)'(burst_beats);
  assign issue   = (gen_state_r == GEN_CALC) && !load_failed_r && (remain_r != '0) &&
                   !ar_valid_r && (outstanding_r < OUTSTANDING_W'(MAX_BURSTS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_state_r <= GEN_IDLE;
    end else begin
      unique case (gen_state_r)
        GEN_IDLE: begin
          if (i_start) begin
            gen_state_r <= GEN_CALC;
          end
        end
        GEN_CALC: begin
          if (load_failed_r || (remain_r == '0)) begin
            gen_state_r <= GEN_IDLE;
          end else if (issue && off_sum[OFF_W]) begin
            gen_state_r <= GEN_PAGE_LO;
          end
        end
        GEN_PAGE_LO: begin
          gen_state_r <= GEN_PAGE_HI;
        end
        GEN_PAGE_HI: begin
          gen_state_r <= GEN_CALC;
        end
        default: begin
          gen_state_r <= GEN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      page_r   <= i_addr[AXI_ADDR_W-1-BEAT_LSB:OFF_W];
      off_r    <= i_addr[OFF_W-1:0];
      remain_r <= i_length;
    end else begin
      if (issue) begin
        off_r    <= off_sum[OFF_W-1:0];
        remain_r <= remain_r - LEN_W'(burst_beats);
      end
      if (gen_state_r == GEN_PAGE_LO) begin
        {page_carry_r, page_r[PAGE_HALF-1:0]} <= {1'b0, page_r[PAGE_HALF-1:0]} +
                                                 (PAGE_HALF + 1)'(1);
      end
      if (gen_state_r == GEN_PAGE_HI) begin
        page_r[PAGE_W-1:PAGE_HALF] <= page_r[PAGE_W-1:PAGE_HALF] +
                                      (PAGE_W - PAGE_HALF)'(page_carry_r);
      end
    end
  end

  // ==========================================================================
  // Read address channel
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r    <= 1'b0;
      outstanding_r <= '0;
    end else begin
      if (issue) begin
        ar_valid_r <= 1'b1;
      end else if (i_m_arready) begin
        ar_valid_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + OUTSTANDING_W'(ar_take) - OUTSTANDING_W'(burst_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_addr_r <= '0;
      ar_len_r  <= '0;
    end else if (issue) begin
      ar_addr_r <= {page_r, off_r, BEAT_LSB'(0)};
      ar_len_r  <= BURST_LEN_W'(burst_beats - BURST_W'(1));
    end
  end

  assign o_m_arvalid = ar_valid_r;
  assign o_m_araddr = ar_addr_r;
  assign o_m_arlen = AXI_LEN_W'(ar_len_r);
  assign o_m_arsize = AXSIZE_32B;
  assign o_m_arburst = AXBURST_INCR;
  assign o_m_arid = '0;
  assign o_m_arcache = '0;
  assign o_m_arprot = '0;

  // The table write bus has no backpressure, so every beat is taken
  assign o_m_rready = i_rst_n;

  assign o_idle = (gen_state_r == GEN_IDLE) && !ar_valid_r && (outstanding_r == '0);

  // ==========================================================================
  // Read data to the table write bus
  // ==========================================================================

  logic    [TBL_ADDR_W-1:0] wr_addr_r;
  logic                     beat_ok;
  logic                     beat_error;
  tbl_wr_t                  tbl_wr_r;

  // Bit 0 of a response only tells EXOKAY from OKAY and DECERR from SLVERR
  logic                     unused_rresp;
  assign unused_rresp = i_m_rresp[0];

  assign beat_error = r_take && i_loading && i_m_rresp[1];
  assign beat_ok    = r_take && i_loading && !i_m_rresp[1] && !load_failed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_failed_r <= 1'b0;
    end else if (i_start) begin
      load_failed_r <= 1'b0;
    end else if (beat_error) begin
      load_failed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      wr_addr_r <= i_first;
    end else if (beat_ok) begin
      wr_addr_r <= wr_addr_r + TBL_ADDR_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_wr_r.valid <= 1'b0;
    end else begin
      tbl_wr_r.valid <= beat_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_ok) begin
      tbl_wr_r.table_id <= i_table;
      tbl_wr_r.bank     <= i_bank;
      tbl_wr_r.addr     <= wr_addr_r;
      tbl_wr_r.data     <= i_m_rdata;
    end
  end

  // Output stage where the bus leaves the register unit
  bcy_tbl_stage u_bus_out (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_tbl_wr(tbl_wr_r),
      .i_take  (1'b1),
      .o_tbl_wr(o_tbl_wr)
  );

  assign o_failed    = load_failed_r;
  assign o_bus_valid = tbl_wr_r.valid;
  assign o_bus_table = tbl_wr_r.table_id;
  assign o_bus_bank  = tbl_wr_r.bank;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_ar_held;
    @(posedge i_clk) i_rst_n && o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
        o_m_araddr
    ) && $stable(
        o_m_arlen
    );
  endproperty
  a_ar_held :
  assert property (p_ar_held);

  property p_arlen_max;
    @(posedge i_clk) i_rst_n && o_m_arvalid |-> (o_m_arlen < AXI_LEN_W'(MAX_BEATS));
  endproperty
  a_arlen_max :
  assert property (p_arlen_max);

  property p_no_4k_cross;
    @(posedge i_clk) i_rst_n && o_m_arvalid |->
      ({1'b0, o_m_araddr[PAGE_LSB-1:BEAT_LSB]} + (OFF_W + 1)'(o_m_arlen[BURST_LEN_W-1:0])) < (OFF_W + 1)'(PAGE_BEATS);
  endproperty
  a_no_4k_cross :
  assert property (p_no_4k_cross);

  property p_ar_aligned;
    @(posedge i_clk) i_rst_n && o_m_arvalid |-> (o_m_araddr[BEAT_LSB-1:0] == '0);
  endproperty
  a_ar_aligned :
  assert property (p_ar_aligned);

  property p_outstanding_max;
    @(posedge i_clk) i_rst_n |-> (outstanding_r <= OUTSTANDING_W'(MAX_BURSTS));
  endproperty
  a_outstanding_max :
  assert property (p_outstanding_max);

  property p_no_stray_beat;
    @(posedge i_clk) i_rst_n && i_m_rvalid |-> (outstanding_r != '0);
  endproperty
  a_no_stray_beat :
  assert property (p_no_stray_beat);

  property p_rid_zero;
    @(posedge i_clk) i_rst_n && i_m_rvalid |-> (i_m_rid == '0);
  endproperty
  a_rid_zero :
  assert property (p_rid_zero);

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_m_arvalid && !o_tbl_wr.valid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset);
`endif

endmodule
