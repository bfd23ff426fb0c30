// ============================================================================
// bcy_ram_view.sv : register file contents as a packed array
// ============================================================================

// Proof helpers can name a packed array across the hierarchy, which they
// cannot do with the wrapper's memory itself
module bcy_ram_view #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    input logic [WIDTH-1:0] i_mem[DEPTH]
);

  logic [DEPTH-1:0][WIDTH-1:0] words;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      words[i] = i_mem[i];
    end
  end

endmodule

bind bcy_ram_1r1w bcy_ram_view #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_view (.i_mem(mem));
