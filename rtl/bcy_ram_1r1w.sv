// ============================================================================
// bcy_ram_1r1w.sv : one-read one-write register file wrapper
// ============================================================================

module bcy_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned SPAN = 2 ** ADDR_W;
  localparam int unsigned FLOP_LIMIT = 4096;

  logic [WIDTH-1:0] mem      [DEPTH];
  logic [WIDTH-1:0] read_view[ SPAN];

  // Words past the end of a depth that is not a power of two read as zero,
  // so no address gives an undefined word
  for (genvar w = 0; w < SPAN; w++) begin : g_view
    if (w < DEPTH) begin : g_word
      assign read_view[w] = mem[w];
    end else begin : g_pad
      assign read_view[w] = '0;
    end
  end

  // Same-address read and write returns the old word
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      o_rdata <= read_view[i_raddr];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH * DEPTH <= FLOP_LIMIT)
    else $fatal(1, "bcy_ram_1r1w: %0dx%0d exceeds the flop array limit", DEPTH, WIDTH);
  end

  property p_waddr_in_range;
    @(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH);
  endproperty
  a_waddr_in_range :
  assert property (p_waddr_in_range);

  property p_raddr_in_range;
    @(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH);
  endproperty
  a_raddr_in_range :
  assert property (p_raddr_in_range);
`endif

endmodule
