// ============================================================================
// bcy_sync_meta.sv : synchronizer model with settling uncertainty
// ============================================================================

// Stands in for rtl/bcy_sync.sv in the two-clock proof. A bit that changed
// in the global step just before a receiving edge may be captured with its
// old or its new value, chosen freely for each bit, as a first flop that
// goes metastable can resolve either way. A bit that changed earlier is
// captured with its new value. Every crossing then lands one receiving
// cycle late or not, independently of the other bits.
module bcy_sync #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  localparam int unsigned STEP_W = 8;

  (* anyseq *) logic [WIDTH-1:0] resolve_old;

  logic [STEP_W-1:0] step_last;
  logic              first_step;
  logic [ WIDTH-1:0] last_r;
  logic [ WIDTH-1:0] meta_r;
  logic [ WIDTH-1:0] sync_r;
  logic [ WIDTH-1:0] recent;
  logic [ WIDTH-1:0] captured;

  bcy_global_step u_step (
      .i_value(STEP_W'(i_async)),
      .o_last (step_last),
      .o_first(first_step)
  );

  assign last_r   = step_last[WIDTH-1:0];
  assign recent   = i_async ^ last_r;
  assign captured = (i_async & ~(recent & resolve_old)) | (last_r & recent & resolve_old);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
      sync_r <= '0;
    end else begin
      meta_r <= captured;
      sync_r <= meta_r;
    end
  end

  assign o_sync = sync_r;

  // The idle start begins with every crossing settled
`ifdef BCY_CAM_FIFO_IDLE
  always_comb begin
    if (first_step) begin
      assume (meta_r == i_async && sync_r == i_async && last_r == i_async);
    end
  end
`endif

endmodule
