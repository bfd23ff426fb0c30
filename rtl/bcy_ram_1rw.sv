// ============================================================================
// bcy_ram_1rw.sv : one-port RAM wrapper, macros or flops
// ============================================================================

module bcy_ram_1rw #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  if (WIDTH * DEPTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        o_rdata <= mem[i_addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned N_MACROS = DEPTH / MACRO_DEPTH;
    localparam int unsigned SEL_W = (N_MACROS > 1) ? $clog2(N_MACROS) : 1;

    logic [   N_MACROS-1:0][MACRO_WIDTH-1:0] macro_rdata;
    logic [MACRO_WIDTH-1:0]                  wdata_wide;
    logic [      SEL_W-1:0]                  sel;
    logic [      SEL_W-1:0]                  sel_r;

    assign wdata_wide = MACRO_WIDTH'(i_wdata);

    if (N_MACROS > 1) begin : g_sel
      assign sel = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_nosel
      assign sel = '0;
    end

    // Read select follows the macro's one-cycle read latency
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        sel_r <= sel;
      end
    end

    for (genvar m = 0; m < N_MACROS; m++) begin : g_macro
      fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en && (sel == SEL_W'(m))),
          .we_in  (i_we),
          .addr_in(i_addr[MACRO_ADDR_W-1:0]),
          .wd_in  (wdata_wide),
          .rd_out (macro_rdata[m])
      );
    end

    assign o_rdata = macro_rdata[sel_r][WIDTH-1:0];

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH * DEPTH <= FLOP_LIMIT || (WIDTH <= MACRO_WIDTH && DEPTH % MACRO_DEPTH == 0))
    else $fatal(1, "bcy_ram_1rw: %0dx%0d does not tile onto 256x256 macros", DEPTH, WIDTH);
  end

  property p_addr_in_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range);
`endif

endmodule
