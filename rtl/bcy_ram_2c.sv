// ============================================================================
// bcy_ram_2c.sv : two-clock register file wrapper
// ============================================================================

module bcy_ram_2c #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_wclk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_rclk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;

  logic [WIDTH-1:0] mem[DEPTH];

  // Write port
  always_ff @(posedge i_wclk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
  end

  // A word is read only once the pointer that names it has crossed, so it
  // has been stable for a read clock period at least. The read register is
  // the only flop that samples the write clock's words.
  always_ff @(posedge i_rclk) begin
    if (i_re) begin
      o_rdata <= mem[i_raddr];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH * DEPTH <= FLOP_LIMIT && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "bcy_ram_2c: %0dx%0d is not a flop array of a power-of-two depth", DEPTH, WIDTH);
  end

  property p_waddr_in_range;
    @(posedge i_wclk) i_we |-> (32'(i_waddr) < DEPTH);
  endproperty
  a_waddr_in_range :
  assert property (p_waddr_in_range);

  property p_raddr_in_range;
    @(posedge i_rclk) i_re |-> (32'(i_raddr) < DEPTH);
  endproperty
  a_raddr_in_range :
  assert property (p_raddr_in_range);
`endif

endmodule
