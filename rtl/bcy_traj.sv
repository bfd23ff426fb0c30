// ============================================================================
// bcy_traj.sv : lane trajectories and the segment table
// ============================================================================

module bcy_traj
  import bcy_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  frame_time_t                        i_time,
    input  tbl_wr_t                            i_tbl_wr,
    input  logic        [         N_LANES-1:0] i_stage_valid,
    input  logic        [         N_LANES-1:0] i_stage_cand,
    input  traj_start_t [         N_LANES-1:0] i_stage,
    output logic        [         N_LANES-1:0] o_stage_done,
    input  logic        [         N_LANES-1:0] i_go,
    input  logic        [         N_LANES-1:0] i_go_cand,
    input  logic        [         N_LANES-1:0] i_set_valid,
    input  pos_t        [         N_LANES-1:0] i_set_pos,
    input  logic                               i_abort,
    output logic        [         N_LANES-1:0] o_pos_next_valid,
    output pos_t        [         N_LANES-1:0] o_pos_next,
    output pos_t        [         N_LANES-1:0] o_pos,
    output pos_t        [         N_LANES-1:0] o_vel,
    output logic        [         N_LANES-1:0] o_done,
    output logic                               o_fault_valid,
    output fault_t                             o_fault,
    input  logic                               i_fault_ready,
    output logic        [FAULT_SRC_DROP_W-1:0] o_fault_drops
);

  // Bank readers, prefetches below the candidate stagings
  localparam int unsigned N_BANKS = 2;
  localparam int unsigned N_CANDS = 2;
  localparam int unsigned N_READERS = N_LANES + N_LANES * N_CANDS;

  typedef logic [N_READERS-1:0] readers_t;

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic     [N_LANES-1:0]                         fetch_req;
  logic     [N_LANES-1:0]                         fetch_bank;
  logic     [N_LANES-1:0][  SEG_W-1:0]            fetch_addr;
  logic     [N_LANES-1:0]                         fetch_grant;
  logic     [N_LANES-1:0]                         fetch_load;
  logic     [N_LANES-1:0][N_CANDS-1:0]            cand_req;
  logic     [N_LANES-1:0][N_CANDS-1:0]            cand_late;
  logic     [N_LANES-1:0][N_CANDS-1:0]            cand_bank;
  logic     [N_LANES-1:0][N_CANDS-1:0][SEG_W-1:0] cand_addr;
  logic     [N_LANES-1:0][N_CANDS-1:0]            cand_grant;
  logic     [N_LANES-1:0][N_CANDS-1:0]            cand_load;
  seg_row_t [N_BANKS-1:0]                         rdata;
  logic     [N_LANES-1:0]                         miss;
  logic     [N_LANES-1:0]                         short_frame;

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    bcy_traj_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_time          (i_time),
        .i_stage_valid   (i_stage_valid[l]),
        .i_stage_cand    (i_stage_cand[l]),
        .i_stage         (i_stage[l]),
        .o_stage_done    (o_stage_done[l]),
        .i_go            (i_go[l]),
        .i_go_cand       (i_go_cand[l]),
        .i_set_valid     (i_set_valid[l]),
        .i_set_pos       (i_set_pos[l]),
        .i_abort         (i_abort),
        .o_fetch_req     (fetch_req[l]),
        .o_fetch_bank    (fetch_bank[l]),
        .o_fetch_addr    (fetch_addr[l]),
        .i_fetch_grant   (fetch_grant[l]),
        .i_fetch_load    (fetch_load[l]),
        .o_cand_req      (cand_req[l]),
        .o_cand_late     (cand_late[l]),
        .o_cand_bank     (cand_bank[l]),
        .o_cand_addr     (cand_addr[l]),
        .i_cand_grant    (cand_grant[l]),
        .i_cand_load     (cand_load[l]),
        .i_rdata         (rdata),
        .o_pos_next_valid(o_pos_next_valid[l]),
        .o_pos_next      (o_pos_next[l]),
        .o_pos           (o_pos[l]),
        .o_vel           (o_vel[l]),
        .o_done          (o_done[l]),
        .o_miss          (miss[l]),
        .o_short         (short_frame[l])
    );
  end

  // ==========================================================================
  // Segment banks, the table write takes the port first
  // ==========================================================================

  readers_t [N_BANKS-1:0]            bank_req;
  readers_t [N_BANKS-1:0]            bank_grant;
  readers_t [N_BANKS-1:0]            bank_grant_r;
  readers_t                          reader_late;
  logic     [N_BANKS-1:0]            bank_wr;
  logic     [N_BANKS-1:0][SEG_W-1:0] bank_rd_addr;
  logic     [  SEG_W-1:0]            wr_addr;
  logic                              wr_seg;
  /* verilator lint_off UNUSEDSIGNAL */
  tbl_wr_t                           entry_wr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry stage, keeping only segment words
  bcy_tbl_stage u_entry (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_tbl_wr(i_tbl_wr),
      .i_take  (i_tbl_wr.table_id == TBL_SEG && i_tbl_wr.addr[TBL_ADDR_W-1:SEG_W] == '0),
      .o_tbl_wr(entry_wr)
  );

  assign wr_seg  = entry_wr.valid;
  assign wr_addr = entry_wr.addr[SEG_W-1:0];

  always_comb begin
    reader_late = '0;
    for (int l = 0; l < N_LANES; l++) begin
      for (int c = 0; c < N_CANDS; c++) begin
        reader_late[N_LANES+N_CANDS*l+c] = cand_late[l][c];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      bank_wr[b] = wr_seg && entry_wr.bank == b[0];
      for (int l = 0; l < N_LANES; l++) begin
        bank_req[b][l] = fetch_req[l] && fetch_bank[l] == b[0];
        for (int c = 0; c < N_CANDS; c++) begin
          bank_req[b][N_LANES+N_CANDS*l+c] = cand_req[l][c] && cand_bank[l][c] == b[0];
        end
      end
    end
  end

  // Prefetches go first, round robin over the lanes so that no lane waits
  // behind another lane's early refill. Stagings take the lowest reader. The
  // later segment reads of a staging at r > 1 come after every first read,
  // so a first read waits only for prefetches and lower first reads.
  lane_t [N_BANKS-1:0] fetch_next_r;
  lane_t [N_BANKS-1:0] fetch_next_nxt;

  always_comb begin
    lane_t idx;
    for (int b = 0; b < N_BANKS; b++) begin
      bank_grant[b]     = '0;
      fetch_next_nxt[b] = fetch_next_r[b];
      for (int r = N_READERS - 1; r >= N_LANES; r--) begin
        if (bank_req[b][r] && reader_late[r]) begin
          bank_grant[b]    = '0;
          bank_grant[b][r] = 1'b1;
        end
      end
      for (int r = N_READERS - 1; r >= N_LANES; r--) begin
        if (bank_req[b][r] && !reader_late[r]) begin
          bank_grant[b]    = '0;
          bank_grant[b][r] = 1'b1;
        end
      end
      for (int i = N_LANES - 1; i >= 0; i--) begin
        idx = fetch_next_r[b] + lane_t'(i);
        if (bank_req[b][int'(idx)]) begin
          bank_grant[b]            = '0;
          bank_grant[b][int'(idx)] = 1'b1;
          fetch_next_nxt[b]        = idx + lane_t'(1);
        end
      end
      if (bank_wr[b]) begin
        bank_grant[b]     = '0;
        fetch_next_nxt[b] = fetch_next_r[b];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < N_BANKS; b++) begin
      bank_rd_addr[b] = '0;
      for (int l = 0; l < N_LANES; l++) begin
        bank_rd_addr[b] |= bank_grant[b][l] ? fetch_addr[l] : '0;
        for (int c = 0; c < N_CANDS; c++) begin
          bank_rd_addr[b] |= bank_grant[b][N_LANES+N_CANDS*l+c] ? cand_addr[l][c] : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_grant_r <= '0;
      fetch_next_r <= '0;
    end else begin
      bank_grant_r <= bank_grant;
      fetch_next_r <= fetch_next_nxt;
    end
  end

  // Grants and read data back to the lanes
  always_comb begin
    for (int l = 0; l < N_LANES; l++) begin
      fetch_grant[l] = bank_grant[0][l] | bank_grant[1][l];
      fetch_load[l]  = bank_grant_r[0][l] | bank_grant_r[1][l];
      for (int c = 0; c < N_CANDS; c++) begin
        cand_grant[l][c] = bank_grant[0][N_LANES+N_CANDS*l+c] | bank_grant[1][N_LANES+N_CANDS*l+c];
        cand_load[l][c]  = bank_grant_r[0][N_LANES+N_CANDS*l+c]
                         | bank_grant_r[1][N_LANES+N_CANDS*l+c];
      end
    end
  end

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    logic [WORD_W-1:0] bank_rdata;

    bcy_ram_1rw #(
        .WIDTH(WORD_W),
        .DEPTH(SEG_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_wr[b] || bank_grant[b] != '0),
        .i_we   (bank_wr[b]),
        .i_addr (bank_wr[b] ? wr_addr : bank_rd_addr[b]),
        .i_wdata(entry_wr.data),
        .o_rdata(bank_rdata)
    );

    assign rdata[b] = bank_rdata;
  end

  // ==========================================================================
  // Endpoint and short-segment faults
  // ==========================================================================

  bcy_traj_fault u_fault (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_endpoint   (miss),
      .i_short      (short_frame),
      .o_fault_valid(o_fault_valid),
      .o_fault      (o_fault),
      .i_fault_ready(i_fault_ready),
      .o_fault_drops(o_fault_drops)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reset history
  // Look-back checks are held off while reset_began_r is set, because their
  // past values still hold the state from before the reset. disable iff sees
  // the reset released on its last edge, so checks that span edges are also
  // gated by the sampled i_rst_n.
  logic rst_n_q;
  logic reset_began_r;

  always_ff @(posedge i_clk) begin
    rst_n_q       <= i_rst_n;
    reset_began_r <= !i_rst_n && rst_n_q;
  end

  property p_go_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) i_go != '0 |-> i_time.sample;
  endproperty
  a_go_at_sample :
  assert property (p_go_at_sample);

  property p_abort_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && $rose(
        i_abort
    ) |-> $past(
        i_time.sample
    );
  endproperty
  a_abort_at_sample :
  assert property (p_abort_at_sample);
`endif

endmodule
