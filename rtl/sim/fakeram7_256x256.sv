// ============================================================================
// fakeram7_256x256.sv : simulation model of the 256x256 SRAM macro
// ============================================================================

module fakeram7_256x256 #(
    localparam int unsigned WIDTH  = 256,
    localparam int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data holds through a write
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
