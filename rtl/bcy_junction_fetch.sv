// ============================================================================
// bcy_junction_fetch.sv : descriptor table, reads and stage requests
// ============================================================================

module bcy_junction_fetch
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input tbl_wr_t i_tbl_wr,
    input logic    i_abort,

    // Descriptor requests
    input  logic       [N_LANES-1:0] i_req,
    input  fetch_req_t [N_LANES-1:0] i_req_info,
    output logic       [N_LANES-1:0] o_take,

    // Returned words, one per cycle
    output logic                    o_rd_valid,
    output lane_t                   o_rd_lane,
    output logic                    o_rd_cand,
    output logic  [DESC_WORD_W-1:0] o_rd_word,
    output logic  [     WORD_W-1:0] o_rd_data,
    output logic                    o_rd_last,

    // Stage requests
    output logic        [N_LANES-1:0] o_traj_stage_valid,
    output logic        [N_LANES-1:0] o_traj_stage_cand,
    output traj_start_t [N_LANES-1:0] o_traj_stage,
    output logic        [N_LANES-1:0] o_loc_stage_valid,
    output logic        [N_LANES-1:0] o_loc_stage_cand,
    output grid_t       [N_LANES-1:0] o_loc_stage_grid,
    output pos_t        [N_LANES-1:0] o_loc_stage_pos
);

  localparam int unsigned TBL_WORDS = DESC_DEPTH * DESC_WORDS;
  localparam int unsigned DESC_ADDR_W = $clog2(TBL_WORDS);

  // ==========================================================================
  // Table write port
  // ==========================================================================

  // Entry stage, keeping only descriptor words
  /* verilator lint_off UNUSEDSIGNAL */
  tbl_wr_t                   entry_wr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      wr_hit;
  logic                      wr_bank;
  logic    [DESC_ADDR_W-1:0] wr_addr;

  bcy_tbl_stage u_entry (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_tbl_wr(i_tbl_wr),
      .i_take  ((i_tbl_wr.table_id == TBL_DESC) && (i_tbl_wr.addr < TBL_ADDR_W'(TBL_WORDS))),
      .o_tbl_wr(entry_wr)
  );

  assign wr_hit  = entry_wr.valid;
  assign wr_bank = entry_wr.bank;
  assign wr_addr = entry_wr.addr[DESC_ADDR_W-1:0];

  // ==========================================================================
  // Lane selection, oldest request first
  // ==========================================================================

  logic                                      busy_r;
  lane_t                                     lane_r;
  fetch_req_t                                info_r;
  logic                                      cand_r;
  logic       [DESC_WORD_W-1:0]              word_r;

  logic                                      issue;
  logic                                      stall;
  logic                                      last_word;
  logic                                      last_issue;
  logic                                      pick;
  logic                                      pick_found;
  lane_t                                     pick_lane;
  logic       [    N_LANES-1:0]              eligible;
  logic       [    N_LANES-1:0]              req_r;
  logic       [    N_LANES-1:0]              arrive;
  logic       [    N_LANES-1:0][N_LANES-1:0] older_r;
  logic       [    N_LANES-1:0][N_LANES-1:0] older;

  always_comb begin
    eligible = i_req;
    if (busy_r) begin
      eligible[lane_r] = 1'b0;
    end
  end

  // Row i, column j is set while lane i asked before lane j. Lanes that ask
  // in the same cycle are ordered by lane number.
  assign arrive = i_req & ~req_r;

  always_comb begin
    for (int unsigned i = 0; i < N_LANES; i++) begin
      for (int unsigned j = 0; j < N_LANES; j++) begin
        if (i == j) begin
          older[i][j] = 1'b0;
        end else if (arrive[i]) begin
          older[i][j] = arrive[j] && (i < j);
        end else if (arrive[j]) begin
          older[i][j] = 1'b1;
        end else begin
          older[i][j] = older_r[i][j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r   <= '0;
      older_r <= '0;
    end else begin
      req_r   <= i_req;
      older_r <= older;
    end
  end

  always_comb begin
    pick_found = 1'b0;
    pick_lane  = '0;
    for (int unsigned j = 0; j < N_LANES; j++) begin
      automatic logic blocked = 1'b0;
      for (int unsigned i = 0; i < N_LANES; i++) begin
        blocked = blocked || (eligible[i] && older[i][j]);
      end
      if (!pick_found && eligible[j] && !blocked) begin
        pick_found = 1'b1;
        pick_lane  = LANE_W'(j);
      end
    end
  end

  // ==========================================================================
  // Read sequencer
  // ==========================================================================

  // Candidate 0 reads words 0 to 2, and word 3 as well for a split.
  // Candidate 1 of an arm reads words 0 to 2.
  always_comb begin
    if (!cand_r && info_r.split) begin
      last_word = (word_r == WORD_SPLIT);
    end else begin
      last_word = (word_r == WORD_ROWS);
    end
  end

  // A table write to the bank being read takes the port for that cycle
  assign stall      = wr_hit && (wr_bank == info_r.bank);
  assign issue      = busy_r && !stall && !i_abort;
  assign last_issue = issue && last_word && (cand_r || !info_r.two);
  assign pick       = pick_found && !i_abort && (!busy_r || last_issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      lane_r <= '0;
      info_r <= '0;
      cand_r <= 1'b0;
      word_r <= '0;
    end else if (i_abort) begin
      busy_r <= 1'b0;
    end else if (pick) begin
      busy_r <= 1'b1;
      lane_r <= pick_lane;
      info_r <= i_req_info[pick_lane];
      cand_r <= 1'b0;
      word_r <= '0;
    end else if (last_issue) begin
      busy_r <= 1'b0;
    end else if (issue) begin
      if (last_word) begin
        cand_r <= 1'b1;
        word_r <= '0;
      end else begin
        word_r <= word_r + DESC_WORD_W'(1);
      end
    end
  end

  always_comb begin
    o_take = '0;
    if (pick) begin
      o_take[pick_lane] = 1'b1;
    end
  end

  // ==========================================================================
  // Descriptor banks
  // ==========================================================================

  logic [  DESC_ADDR_W-1:0]             rd_addr;
  logic [N_TABLE_BANKS-1:0][WORD_W-1:0] bank_rdata;

  assign rd_addr = {(cand_r ? info_r.desc1 : info_r.desc0), word_r};

  for (genvar b = 0; b < N_TABLE_BANKS; b++) begin : g_bank
    logic bank_we;
    logic bank_re;

    assign bank_we = wr_hit && (wr_bank == 1'(b));
    assign bank_re = issue && (info_r.bank == 1'(b));

    bcy_ram_1rw #(
        .WIDTH(WORD_W),
        .DEPTH(TBL_WORDS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_we || bank_re),
        .i_we   (bank_we),
        .i_addr (bank_we ? wr_addr : rd_addr),
        .i_wdata(entry_wr.data),
        .o_rdata(bank_rdata[b])
    );
  end

  // ==========================================================================
  // Returned words
  // ==========================================================================

  logic                    ret_valid_r;
  lane_t                   ret_lane_r;
  logic                    ret_cand_r;
  logic  [DESC_WORD_W-1:0] ret_word_r;
  logic                    ret_last_r;
  logic                    ret_bank_r;
  logic  [     RATE_W-1:0] ret_rate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
      ret_lane_r  <= '0;
      ret_cand_r  <= 1'b0;
      ret_word_r  <= '0;
      ret_last_r  <= 1'b0;
      ret_bank_r  <= 1'b0;
      ret_rate_r  <= '0;
    end else begin
      ret_valid_r <= issue;
      ret_lane_r  <= lane_r;
      ret_cand_r  <= cand_r;
      ret_word_r  <= word_r;
      ret_last_r  <= last_issue;
      ret_bank_r  <= info_r.bank;
      ret_rate_r  <= info_r.rate;
    end
  end

  assign o_rd_valid = ret_valid_r && !i_abort;
  assign o_rd_lane  = ret_lane_r;
  assign o_rd_cand  = ret_cand_r;
  assign o_rd_word  = ret_word_r;
  assign o_rd_data  = bank_rdata[ret_bank_r];
  assign o_rd_last  = ret_last_r;

  // ==========================================================================
  // Stage requests
  // ==========================================================================

  // Words 0 and 1 are placed in an otherwise empty descriptor to pick their
  // fields by name, so most bits of these are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t       grid_word;
  desc_t       traj_word;
  desc_t       grid_hold_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        stage_fire;
  logic        stage_valid_r;
  lane_t       stage_lane_r;
  logic        stage_cand_r;
  traj_start_t stage_traj_r;
  grid_t       stage_grid_r;
  pos_t        stage_pos_r;

  assign grid_word  = desc_t'(DESC_BITS'(o_rd_data) << (WORD_W * WORD_GRID));
  assign traj_word  = desc_t'(DESC_BITS'(o_rd_data) << (WORD_W * WORD_TRAJ));
  assign stage_fire = o_rd_valid && (o_rd_word == WORD_TRAJ);

  always_ff @(posedge i_clk) begin
    if (o_rd_valid && (o_rd_word == WORD_GRID)) begin
      grid_hold_r <= grid_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= stage_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_fire) begin
      stage_lane_r           <= o_rd_lane;
      stage_cand_r           <= o_rd_cand;
      stage_traj_r.bank      <= ret_bank_r;
      stage_traj_r.start     <= traj_word.start;
      stage_traj_r.endpoint  <= traj_word.endpoint;
      stage_traj_r.seg_first <= traj_word.seg_first;
      stage_traj_r.seg_count <= traj_word.seg_count;
      stage_traj_r.rate      <= ret_rate_r;
      stage_grid_r.origin    <= grid_hold_r.origin;
      stage_grid_r.pitch     <= grid_hold_r.pitch;
      stage_grid_r.length    <= traj_word.length;
      stage_grid_r.recip     <= grid_hold_r.recip;
      stage_grid_r.shift     <= grid_hold_r.shift;
      stage_grid_r.segments  <= grid_hold_r.segments;
      stage_pos_r            <= traj_word.start;
    end
  end

  // One lane stages at a time, so the data is shared by every lane's port
  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      o_traj_stage_valid[l] = stage_valid_r && (stage_lane_r == LANE_W'(l));
      o_traj_stage_cand[l]  = stage_cand_r;
      o_traj_stage[l]       = stage_traj_r;
      o_loc_stage_valid[l]  = stage_valid_r && (stage_lane_r == LANE_W'(l));
      o_loc_stage_cand[l]   = stage_cand_r;
      o_loc_stage_grid[l]   = stage_grid_r;
      o_loc_stage_pos[l]    = stage_pos_r;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_take_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_take
    );
  endproperty
  a_take_onehot :
  assert property (p_take_onehot);

  property p_take_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_take != '0) |-> ((o_take & i_req) == o_take);
  endproperty
  a_take_requested :
  assert property (p_take_requested);

  property p_stage_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_traj_stage_valid
    );
  endproperty
  a_stage_onehot :
  assert property (p_stage_onehot);

  // Cycles each lane has waited, to check that the longest wait goes first
  localparam int unsigned WAIT_W = 6;

  logic [N_LANES-1:0][WAIT_W-1:0] wait_r;
  logic                           pick_oldest;

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      if (!i_rst_n || !i_req[l]) begin
        wait_r[l] <= '0;
      end else if (wait_r[l] != '1) begin
        wait_r[l] <= wait_r[l] + WAIT_W'(1);
      end
    end
  end

  always_comb begin
    pick_oldest = 1'b1;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      if (eligible[l] && ((wait_r[l] > wait_r[pick_lane]) ||
                          ((wait_r[l] == wait_r[pick_lane]) && (LANE_W'(l) < pick_lane)))) begin
        pick_oldest = 1'b0;
      end
    end
  end

  property p_take_oldest;
    @(posedge i_clk) disable iff (!i_rst_n) pick |-> pick_oldest;
  endproperty
  a_take_oldest :
  assert property (p_take_oldest);

  property p_no_read_under_write;
    @(posedge i_clk) disable iff (!i_rst_n) issue |-> !(wr_hit && (wr_bank == info_r.bank));
  endproperty
  a_no_read_under_write :
  assert property (p_no_read_under_write);
`endif

endmodule
