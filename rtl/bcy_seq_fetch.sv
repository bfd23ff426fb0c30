// ============================================================================
// bcy_seq_fetch.sv : instruction memory, fetch and read stages
// ============================================================================

module bcy_seq_fetch
  import bcy_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    // The instruction memory has one bank, so the bank bit goes unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  tbl_wr_t i_tbl_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    i_halted,
    input  logic    i_start,
    input  pc_t     i_start_pc,
    input  logic    i_stop,
    input  logic    i_stall,
    input  logic    i_redirect,
    input  pc_t     i_redirect_pc,
    output logic    o_valid,
    output pc_t     o_pc,
    output instr_t  o_instr
);

  localparam int unsigned IMEM_ADDR_W = $clog2(IMEM_WORDS);

  // ==========================================================================
  // Instruction memory and fetch
  // ==========================================================================

  logic                   imem_write;
  logic [IMEM_ADDR_W-1:0] imem_addr;
  logic [     WORD_W-1:0] imem_rdata;
  logic                   fetch_read;
  pc_t                    fetch_pc;
  pc_t                    fetch_pc_r;

  assign imem_write = i_tbl_wr.valid && (i_tbl_wr.table_id == TBL_IMEM);
  assign fetch_pc   = i_redirect ? i_redirect_pc : fetch_pc_r;
  assign fetch_read = !i_halted && !i_stop && !i_stall && !imem_write;
  assign imem_addr  = imem_write ? i_tbl_wr.addr : fetch_pc[PC_W-1:1];

  // The DMA owns the port while the sequencer is halted
  bcy_ram_1rw #(
      .WIDTH(WORD_W),
      .DEPTH(IMEM_WORDS)
  ) u_imem (
      .i_clk  (i_clk),
      .i_en   (fetch_read || imem_write),
      .i_we   (imem_write),
      .i_addr (imem_addr),
      .i_wdata(i_tbl_wr.data),
      .o_rdata(imem_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pc_r <= '0;
    end else if (i_start) begin
      fetch_pc_r <= i_start_pc;
    end else if (fetch_read) begin
      fetch_pc_r <= fetch_pc + PC_W'(1);
    end else if (i_redirect) begin
      fetch_pc_r <= i_redirect_pc;
    end
  end

  // ==========================================================================
  // Read stage
  // ==========================================================================

  // The macro holds its read data until the next read, so a stalled read
  // stage simply issues none.
  logic read_valid_r;
  pc_t  read_pc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else if (i_stop) begin
      read_valid_r <= 1'b0;
    end else if (!i_stall) begin
      read_valid_r <= fetch_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_read) begin
      read_pc_r <= fetch_pc;
    end
  end

  // ==========================================================================
  // Instruction register
  // ==========================================================================

  logic   decode_valid_r;
  pc_t    decode_pc_r;
  instr_t decode_instr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decode_valid_r <= 1'b0;
    end else if (i_stop) begin
      decode_valid_r <= 1'b0;
    end else if (!i_stall) begin
      decode_valid_r <= read_valid_r && !i_redirect;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_stall && read_valid_r) begin
      decode_pc_r    <= read_pc_r;
      decode_instr_r <= read_pc_r[0] ? imem_rdata[WORD_W-1:INSTR_W] : imem_rdata[INSTR_W-1:0];
    end
  end

  assign o_valid = decode_valid_r;
  assign o_pc    = decode_pc_r;
  assign o_instr = decode_instr_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_write_halted;
    @(posedge i_clk) i_rst_n && imem_write |-> i_halted;
  endproperty
  a_write_halted :
  assert property (p_write_halted);

  property p_halted_empty;
    @(posedge i_clk) i_rst_n && i_halted |-> !read_valid_r && !decode_valid_r;
  endproperty
  a_halted_empty :
  assert property (p_halted_empty);
`endif

endmodule
