// ============================================================================
// bcy_fifo.sv : show-ahead FIFO on the register file wrapper
// ============================================================================

module bcy_fifo #(
    parameter  int unsigned WIDTH   = 16,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_push_data,
    input  logic               i_pop,
    output logic               o_head_valid,
    output logic [  WIDTH-1:0] o_head,
    output logic [COUNT_W-1:0] o_count
);

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  logic [ ADDR_W-1:0] wptr_r;
  logic [ ADDR_W-1:0] rptr_r;
  logic [ ADDR_W-1:0] rptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic               pop;

  assign pop      = i_pop && (count_r != '0);
  assign rptr_nxt = rptr_r + ADDR_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r  <= '0;
      rptr_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        wptr_r <= wptr_r + 1'b1;
      end
      rptr_r  <= rptr_nxt;
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
    end
  end

  // ==========================================================================
  // Storage and head
  // ==========================================================================

  logic [WIDTH-1:0] ram_rdata;
  logic             bypass_r;
  logic [WIDTH-1:0] bypass_data_r;

  logic             ram_write;
  logic             ram_read;

  // The next head is read every cycle. A write to that entry in the same
  // cycle is not seen by the read, so its data is taken from the bypass.
  // Both ports are held off in reset, while the pointers are unknown.
  assign ram_write = i_push && i_rst_n;
  assign ram_read  = i_rst_n;

  bcy_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_write),
      .i_waddr(wptr_r),
      .i_wdata(i_push_data),
      .i_re   (ram_read),
      .i_raddr(rptr_nxt),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= 1'b0;
    end else begin
      bypass_r <= i_push && (wptr_r == rptr_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      bypass_data_r <= i_push_data;
    end
  end

  assign o_head_valid = (count_r != '0);
  assign o_head       = bypass_r ? bypass_data_r : ram_rdata;
  assign o_count      = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "bcy_fifo: depth %0d is not a power of two", DEPTH);
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> (32'(count_r) < DEPTH) || pop;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH;
  endproperty
  a_count_bound :
  assert property (p_count_bound);

  property p_pointers_agree;
    @(posedge i_clk) disable iff (!i_rst_n) (wptr_r - rptr_r) == ADDR_W'(count_r);
  endproperty
  a_pointers_agree :
  assert property (p_pointers_agree);
`endif

endmodule
