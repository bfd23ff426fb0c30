// ============================================================================
// bcy_seq_fetch.sv : instruction memory, fetch and read stages
// ============================================================================

module bcy_seq_fetch
  import bcy_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  tbl_wr_t i_tbl_wr,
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
  localparam int unsigned N_GROUPS = 4;
  localparam int unsigned GROUP_W = $clog2(N_GROUPS);
  localparam int unsigned GROUP_WORDS = IMEM_WORDS / N_GROUPS;
  localparam int unsigned GROUP_ADDR_W = IMEM_ADDR_W - GROUP_W;

  // ==========================================================================
  // Table write entry
  // ==========================================================================

  // The entry stage feeds one copy per group of 8 macros, so that no
  // register drives all 32. The instruction memory has one bank, and a copy
  // uses only the word address and the data.
  tbl_wr_t                entry_wr;
  /* verilator lint_off UNUSEDSIGNAL */
  tbl_wr_t [N_GROUPS-1:0] group_wr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [N_GROUPS-1:0] group_write;
  logic                   imem_write;

  bcy_tbl_stage u_entry (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_tbl_wr(i_tbl_wr),
      .i_take  (i_tbl_wr.table_id == TBL_IMEM),
      .o_tbl_wr(entry_wr)
  );

  for (genvar g = 0; g < N_GROUPS; g++) begin : g_group_wr
    bcy_tbl_stage u_group (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_tbl_wr(entry_wr),
        .i_take  (entry_wr.addr[IMEM_ADDR_W-1:GROUP_ADDR_W] == GROUP_W'(g)),
        .o_tbl_wr(group_wr[g])
    );

    assign group_write[g] = group_wr[g].valid;
  end

  assign imem_write = (group_write != '0);

  // ==========================================================================
  // Instruction memory and fetch
  // ==========================================================================

  logic                            fetch_read;
  pc_t                             fetch_pc;
  pc_t                             fetch_pc_r;
  logic [ GROUP_W-1:0]             fetch_group;
  logic [ GROUP_W-1:0]             read_group_r;
  logic [N_GROUPS-1:0][WORD_W-1:0] group_rdata;
  logic [  WORD_W-1:0]             imem_rdata;

  assign fetch_pc    = i_redirect ? i_redirect_pc : fetch_pc_r;
  assign fetch_read  = !i_halted && !i_stop && !i_stall && !imem_write;
  assign fetch_group = fetch_pc[PC_W-1-:GROUP_W];

  // The DMA owns the ports while the sequencer is halted
  for (genvar g = 0; g < N_GROUPS; g++) begin : g_imem
    logic                    group_read;
    logic [GROUP_ADDR_W-1:0] group_addr;

    assign group_read = fetch_read && (fetch_group == GROUP_W'(g));
    assign group_addr = group_write[g] ? group_wr[g].addr[GROUP_ADDR_W-1:0]
                                       : fetch_pc[GROUP_ADDR_W:1];

    bcy_ram_1rw #(
        .WIDTH(WORD_W),
        .DEPTH(GROUP_WORDS)
    ) u_imem (
        .i_clk  (i_clk),
        .i_en   (group_read || group_write[g]),
        .i_we   (group_write[g]),
        .i_addr (group_addr),
        .i_wdata(group_wr[g].data),
        .o_rdata(group_rdata[g])
    );
  end

  always_ff @(posedge i_clk) begin
    if (fetch_read) begin
      read_group_r <= fetch_group;
    end
  end

  assign imem_rdata = group_rdata[read_group_r];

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
  // An instruction write reaches its macros two cycles after it enters,
  // within the stages that the DMA counts
  localparam int unsigned WR_STAGES = 2;

  // Reset history, one bit for each edge of look-back
  // Look-back checks are held off while any bit of reset_began_r is set,
  // because their past values still hold the state from before the reset.
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n.
  logic                 rst_n_q;
  logic [WR_STAGES-1:0] reset_began_r;

  always_ff @(posedge i_clk) begin
    rst_n_q       <= i_rst_n;
    reset_began_r <= {reset_began_r[WR_STAGES-2:0], !i_rst_n && rst_n_q};
  end

  if (WR_STAGES + 1 > TBL_WR_STAGES) begin : g_wr_depth_check
    $error(
        "bcy_seq_fetch: %0d write stages exceed the %0d the DMA counts",
        WR_STAGES + 1,
        TBL_WR_STAGES
    );
  end

  property p_wr_arrives;
    @(posedge i_clk) disable iff (!i_rst_n) (reset_began_r == '0) |-> imem_write == $past(
        i_tbl_wr.valid && (i_tbl_wr.table_id == TBL_IMEM), WR_STAGES
    );
  endproperty
  a_wr_arrives :
  assert property (p_wr_arrives);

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
