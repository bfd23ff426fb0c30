// ============================================================================
// bcy_regs.sv : register file, shadows, interrupt and DMA
// ============================================================================

module bcy_regs
  import bcy_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input frame_time_t i_time,

    // AXI4-Lite register slave
    input  logic                  i_s_awvalid,
    output logic                  o_s_awready,
    input  logic [REG_ADDR_W-1:0] i_s_awaddr,
    input  logic [           2:0] i_s_awprot,
    input  logic                  i_s_wvalid,
    output logic                  o_s_wready,
    input  logic [          31:0] i_s_wdata,
    input  logic [           3:0] i_s_wstrb,
    output logic                  o_s_bvalid,
    input  logic                  i_s_bready,
    output logic [           1:0] o_s_bresp,
    input  logic                  i_s_arvalid,
    output logic                  o_s_arready,
    input  logic [REG_ADDR_W-1:0] i_s_araddr,
    input  logic [           2:0] i_s_arprot,
    output logic                  o_s_rvalid,
    input  logic                  i_s_rready,
    output logic [          31:0] o_s_rdata,
    output logic [           1:0] o_s_rresp,

    // AXI4 read master
    output logic                o_m_arvalid,
    input  logic                i_m_arready,
    output logic [        63:0] o_m_araddr,
    output logic [         7:0] o_m_arlen,
    output logic [         2:0] o_m_arsize,
    output logic [         1:0] o_m_arburst,
    output logic [AXI_ID_W-1:0] o_m_arid,
    output logic [         3:0] o_m_arcache,
    output logic [         2:0] o_m_arprot,
    input  logic                i_m_rvalid,
    output logic                o_m_rready,
    input  logic [  WORD_W-1:0] i_m_rdata,
    input  logic [         1:0] i_m_rresp,
    input  logic                i_m_rlast,
    input  logic [AXI_ID_W-1:0] i_m_rid,

    // Tables and banks
    output tbl_wr_t       o_tbl_wr,
    output logic          o_bank,
    output logic          o_stage_bank,
    input  logic    [1:0] i_bank_ref,
    output logic          o_cal_valid,

    // Sequencer
    output logic         o_seq_run,
    output pc_t          o_seq_start_pc,
    output logic         o_seq_halt,
    input  logic         i_seq_halted,
    output logic         o_tick_load,
    output tick_t        o_tick_load_value,
    input  pc_t          i_seq_pc,
    input  logic         i_seq_irq,
    input  logic  [15:0] i_seq_late_count,
    input  logic  [15:0] i_ttl_late_count,
    input  logic  [15:0] i_late_start_count,

    // Configuration
    output zone_cfg_t [N_DET-1:0] o_zone_cfg,
    output ttl_cfg_t  [N_TTL-1:0] o_ttl_cfg,
    output logic      [     31:0] o_abort_enable,
    output logic      [     15:0] o_acquire_timeout,
    output logic                  o_late_start_enable,

    // Abort
    output logic o_abort_req,
    output logic o_abort_clear_req,
    input  logic i_abort,
    input  logic i_abort_done,

    // Fault and result queues
    output logic               o_fault_pop,
    input  logic               i_fault_head_valid,
    input  fault_rec_t         i_fault_head,
    input  logic        [15:0] i_fault_drops,
    input  logic        [ 7:0] i_fault_count,
    output logic               o_result_pop,
    input  logic               i_result_head_valid,
    input  result_rec_t        i_result_head,
    input  logic        [ 7:0] i_result_count,
    input  logic        [ 7:0] i_result_drops,

    // Clamps and lanes
    output logic                      o_clamp_clear,
    input  logic        [ N_ELEC-1:0] i_clamp_sticky,
    input  logic        [       15:0] i_clamp_count,
    input  lane_state_e [N_LANES-1:0] i_lane_state,

    // Photon counts
    input zone_count_t [N_DET-1:0] i_zone_count,

    // Interrupt and DMA faults
    output logic   o_irq,
    output logic   o_fault_valid,
    output fault_t o_fault,
    input  logic   i_fault_ready
);

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned DMA_ADDR_LSB = 5;
  localparam int unsigned WMARK_W = 8;
  localparam int unsigned STICKY_W = 32;
  localparam int unsigned N_STICKY = N_ELEC / STICKY_W;
  localparam int unsigned STICKY_SEL_W = 3;

  // Channel field of the zone window
  localparam int unsigned ZONE_CH_LSB = 6;
  localparam int unsigned ZONE_SPAN_LSB = ZONE_CH_LSB + DET_W;

  // CTRL bits
  localparam int unsigned CTRL_RUN = 0;
  localparam int unsigned CTRL_HALT = 1;
  localparam int unsigned CTRL_ABORT = 2;
  localparam int unsigned CTRL_ABORT_CLEAR = 3;
  localparam int unsigned CTRL_COMMIT = 4;
  localparam int unsigned CTRL_CLAMP_CLEAR = 5;
  localparam int unsigned CTRL_TICK_LOAD = 6;

  // IRQ_STATUS bits, 0 and 1 levels and the rest sticky
  localparam int unsigned IRQ_FAULT = 0;
  localparam int unsigned IRQ_RESULT = 1;
  localparam int unsigned IRQ_HALTED = 2;
  localparam int unsigned IRQ_DMA_DONE = 3;
  localparam int unsigned IRQ_SWAP = 4;
  localparam int unsigned IRQ_ABORT_DONE = 5;
  localparam int unsigned IRQ_SEQ = 6;
  localparam int unsigned N_IRQ = 7;
  localparam int unsigned IRQ_STICKY_LSB = 2;

  // Registers below 0x100, read-only and write-only ones included
  localparam int unsigned N_MISC = 28;
  localparam logic [N_MISC-1:0][REG_ADDR_W-1:0] MISC_REGS = {
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_SEQ_START,
    REG_SEQ_PC,
    REG_TICK_LO,
    REG_TICK_HI,
    REG_TICK_LOAD_LO,
    REG_TICK_LOAD_HI,
    REG_DMA_ADDR_LO,
    REG_DMA_ADDR_HI,
    REG_DMA_LENGTH,
    REG_DMA_DEST,
    REG_DMA_PUSH,
    REG_DMA_STATUS,
    REG_FAULT_POP,
    REG_FAULT_INFO,
    REG_RESULT_POP,
    REG_RESULT_INFO,
    REG_ABORT_ENABLE,
    REG_CLAMP_COUNT,
    REG_LATE_COUNT,
    REG_RESULT_WMARK,
    REG_ACQ_TIMEOUT,
    REG_LATE_START,
    REG_LATE_START_ENABLE
  };

  localparam logic [REG_ADDR_W-1:0] REG_LANE_END = REG_LANE_STATE + 16'(4 * N_LANES);
  localparam logic [REG_ADDR_W-1:0] REG_STICKY_END = REG_CLAMP_STICKY + 16'(4 * N_STICKY);

  // ==========================================================================
  // Address decode
  // ==========================================================================

  // Each decoder looks at part of the address only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_reg(logic [REG_ADDR_W-1:0] addr, logic [REG_ADDR_W-1:0] reg_addr);
    return addr[REG_ADDR_W-1:WORD_LSB] == reg_addr[REG_ADDR_W-1:WORD_LSB];
  endfunction

  function automatic logic is_lane(logic [REG_ADDR_W-1:0] addr);
    return (addr[REG_ADDR_W-1:WORD_LSB] >= REG_LANE_STATE[REG_ADDR_W-1:WORD_LSB]) &&
           (addr[REG_ADDR_W-1:WORD_LSB] < REG_LANE_END[REG_ADDR_W-1:WORD_LSB]);
  endfunction

  function automatic logic is_sticky(logic [REG_ADDR_W-1:0] addr);
    return (addr[REG_ADDR_W-1:WORD_LSB] >= REG_CLAMP_STICKY[REG_ADDR_W-1:WORD_LSB]) &&
           (addr[REG_ADDR_W-1:WORD_LSB] < REG_STICKY_END[REG_ADDR_W-1:WORD_LSB]);
  endfunction

  function automatic logic is_zone_count(logic [REG_ADDR_W-1:0] addr);
    return (addr[REG_ADDR_W-1:ZONE_SPAN_LSB] == REG_ZONE_COUNT[REG_ADDR_W-1:ZONE_SPAN_LSB]) &&
           (addr[ZONE_CH_LSB-1:WORD_LSB] == REG_ZONE_COUNT[ZONE_CH_LSB-1:WORD_LSB]);
  endfunction

  function automatic logic is_misc(logic [REG_ADDR_W-1:0] addr);
    logic hit;
    hit = is_lane(addr) || is_sticky(addr) || is_zone_count(addr);
    for (int r = 0; r < N_MISC; r++) begin
      hit = hit || is_reg(addr, MISC_REGS[r]);
    end
    return hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // AXI4-Lite slave
  // ==========================================================================

  logic                  wr_valid;
  logic [REG_ADDR_W-1:0] wr_addr;
  logic [          31:0] wr_data;
  logic                  wr_err;
  logic                  rd_valid;
  logic [REG_ADDR_W-1:0] rd_addr;
  logic                  rd_ack_r;
  logic [          31:0] rd_data;
  logic                  rd_err;

  bcy_regs_axil u_axil (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_s_awvalid(i_s_awvalid),
      .o_s_awready(o_s_awready),
      .i_s_awaddr (i_s_awaddr),
      .i_s_wvalid (i_s_wvalid),
      .o_s_wready (o_s_wready),
      .i_s_wdata  (i_s_wdata),
      .o_s_bvalid (o_s_bvalid),
      .i_s_bready (i_s_bready),
      .o_s_bresp  (o_s_bresp),
      .i_s_arvalid(i_s_arvalid),
      .o_s_arready(o_s_arready),
      .i_s_araddr (i_s_araddr),
      .o_s_rvalid (o_s_rvalid),
      .i_s_rready (i_s_rready),
      .o_s_rdata  (o_s_rdata),
      .o_s_rresp  (o_s_rresp),
      .o_wr_valid (wr_valid),
      .o_wr_addr  (wr_addr),
      .o_wr_data  (wr_data),
      .i_wr_err   (wr_err),
      .o_rd_valid (rd_valid),
      .o_rd_addr  (rd_addr),
      .i_rd_ack   (rd_ack_r),
      .i_rd_data  (rd_data),
      .i_rd_err   (rd_err)
  );

  // Protection and byte strobes are ignored: every write writes the whole
  // register
  logic unused_axil;
  assign unused_axil = ^{i_s_awprot, i_s_arprot, i_s_wstrb};

  // ==========================================================================
  // Shadowed registers
  // ==========================================================================

  logic        wr_ctrl;
  logic        commit_pending;
  logic [31:0] shadow_rd_data;
  logic        shadow_wr_hit;
  logic        shadow_rd_hit;

  assign wr_ctrl = wr_valid && is_reg(wr_addr, REG_CTRL);

  bcy_regs_shadow u_shadow (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sample        (i_time.sample),
      .i_pre_sample    (i_time.phase == PHASE_W'(FRAME_CYCLES - 1)),
      .i_wr_valid      (wr_valid),
      .i_wr_addr       (wr_addr),
      .i_wr_data       (wr_data),
      .i_commit        (wr_ctrl && wr_data[CTRL_COMMIT]),
      .o_commit_pending(commit_pending),
      .i_rd_valid      (rd_valid),
      .i_rd_addr       (rd_addr),
      .o_rd_data       (shadow_rd_data),
      .o_wr_hit        (shadow_wr_hit),
      .o_rd_hit        (shadow_rd_hit),
      .o_zone_cfg      (o_zone_cfg),
      .o_ttl_cfg       (o_ttl_cfg),
      .o_abort_enable  (o_abort_enable)
  );

  // ==========================================================================
  // DMA
  // ==========================================================================

  logic   [          63:0] dma_addr_r;
  logic   [     LEN_W-1:0] dma_length_r;
  table_e                  dma_table_r;
  logic                    dma_bank_r;
  logic   [TBL_ADDR_W-1:0] dma_first_r;
  logic                    dma_push;
  logic                    dma_full;
  logic   [           2:0] dma_count;
  logic                    dma_busy;
  logic                    dma_discard;
  logic   [           7:0] dma_done_count;
  logic   [           7:0] dma_fail_count;
  logic                    dma_swap;

  assign dma_push = wr_valid && is_reg(wr_addr, REG_DMA_PUSH) && !dma_full;

  bcy_regs_dma #(
      .LEN_W(LEN_W)
  ) u_dma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sample     (i_time.sample),
      .i_push_valid (dma_push),
      .i_push_swap  (wr_data[0]),
      .i_push_addr  (dma_addr_r[63:DMA_ADDR_LSB]),
      .i_push_length(dma_length_r),
      .i_push_table (dma_table_r),
      .i_push_bank  (dma_bank_r),
      .i_push_first (dma_first_r),
      .o_full       (dma_full),
      .o_count      (dma_count),
      .o_busy       (dma_busy),
      .o_discard    (dma_discard),
      .o_done_count (dma_done_count),
      .o_fail_count (dma_fail_count),
      .o_swap       (dma_swap),
      .o_m_arvalid  (o_m_arvalid),
      .i_m_arready  (i_m_arready),
      .o_m_araddr   (o_m_araddr),
      .o_m_arlen    (o_m_arlen),
      .o_m_arsize   (o_m_arsize),
      .o_m_arburst  (o_m_arburst),
      .o_m_arid     (o_m_arid),
      .o_m_arcache  (o_m_arcache),
      .o_m_arprot   (o_m_arprot),
      .i_m_rvalid   (i_m_rvalid),
      .o_m_rready   (o_m_rready),
      .i_m_rdata    (i_m_rdata),
      .i_m_rresp    (i_m_rresp),
      .i_m_rlast    (i_m_rlast),
      .i_m_rid      (i_m_rid),
      .o_tbl_wr     (o_tbl_wr),
      .o_bank       (o_bank),
      .o_stage_bank (o_stage_bank),
      .i_bank_ref   (i_bank_ref),
      .o_cal_valid  (o_cal_valid),
      .i_seq_halted (i_seq_halted),
      .o_fault_valid(o_fault_valid),
      .o_fault      (o_fault),
      .i_fault_ready(i_fault_ready)
  );

  // ==========================================================================
  // Register writes
  // ==========================================================================

  // Unmapped addresses and a push into a full queue answer SLVERR
  logic wr_mapped;
  logic push_refused;

  assign wr_mapped    = is_misc(wr_addr) || shadow_wr_hit;
  assign push_refused = is_reg(wr_addr, REG_DMA_PUSH) && dma_full;
  assign wr_err       = !wr_mapped || push_refused;

  logic  [  N_IRQ-1:0] irq_enable_r;
  pc_t                 seq_start_r;
  logic  [WMARK_W-1:0] wmark_r;
  logic  [       15:0] acq_timeout_r;
  logic                late_start_enable_r;
  tick_t               tick_load_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r        <= '0;
      seq_start_r         <= '0;
      wmark_r             <= WMARK_W'(1);
      acq_timeout_r       <= '0;
      late_start_enable_r <= 1'b0;
      dma_addr_r          <= '0;
      dma_length_r        <= '0;
      dma_table_r         <= TBL_IMEM;
      dma_bank_r          <= 1'b0;
      dma_first_r         <= '0;
    end else if (wr_valid) begin
      if (is_reg(wr_addr, REG_IRQ_ENABLE)) begin
        irq_enable_r <= wr_data[N_IRQ-1:0];
      end
      if (is_reg(wr_addr, REG_SEQ_START)) begin
        seq_start_r <= wr_data[PC_W-1:0];
      end
      if (is_reg(wr_addr, REG_RESULT_WMARK)) begin
        wmark_r <= wr_data[WMARK_W-1:0];
      end
      if (is_reg(wr_addr, REG_ACQ_TIMEOUT)) begin
        acq_timeout_r <= wr_data[15:0];
      end
      if (is_reg(wr_addr, REG_LATE_START_ENABLE)) begin
        late_start_enable_r <= wr_data[0];
      end
      if (is_reg(wr_addr, REG_DMA_ADDR_LO)) begin
        dma_addr_r[31:0] <= wr_data;
      end
      if (is_reg(wr_addr, REG_DMA_ADDR_HI)) begin
        dma_addr_r[63:32] <= wr_data;
      end
      if (is_reg(wr_addr, REG_DMA_LENGTH)) begin
        dma_length_r <= wr_data[LEN_W-1:0];
      end
      if (is_reg(wr_addr, REG_DMA_DEST)) begin
        dma_table_r <= table_e'(wr_data[2:0]);
        dma_bank_r  <= wr_data[4];
        dma_first_r <= wr_data[16+:TBL_ADDR_W];
      end
    end
  end

  assign o_seq_start_pc    = seq_start_r;
  assign o_acquire_timeout = acq_timeout_r;
  assign o_late_start_enable = late_start_enable_r;

  // Tick load value
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_load_value_r <= '0;
    end else if (wr_valid) begin
      if (is_reg(wr_addr, REG_TICK_LOAD_LO)) begin
        tick_load_value_r[31:0] <= wr_data;
      end
      if (is_reg(wr_addr, REG_TICK_LOAD_HI)) begin
        tick_load_value_r[63:32] <= wr_data;
      end
    end
  end

  assign o_tick_load_value = tick_load_value_r;

  // Control pulses
  logic seq_run_r;
  logic seq_halt_r;
  logic abort_req_r;
  logic abort_clear_req_r;
  logic clamp_clear_r;
  logic tick_load_r;

  // A run in the write of a tick load is dropped, because the sequencer
  // would set its cursor from the old tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_run_r         <= 1'b0;
      seq_halt_r        <= 1'b0;
      abort_req_r       <= 1'b0;
      abort_clear_req_r <= 1'b0;
      clamp_clear_r     <= 1'b0;
      tick_load_r       <= 1'b0;
    end else begin
      seq_run_r         <= wr_ctrl && wr_data[CTRL_RUN] && !wr_data[CTRL_TICK_LOAD];
      tick_load_r       <= wr_ctrl && wr_data[CTRL_TICK_LOAD] && i_seq_halted;
      seq_halt_r        <= wr_ctrl && wr_data[CTRL_HALT];
      abort_req_r       <= wr_ctrl && wr_data[CTRL_ABORT];
      abort_clear_req_r <= wr_ctrl && wr_data[CTRL_ABORT_CLEAR];
      clamp_clear_r     <= wr_ctrl && wr_data[CTRL_CLAMP_CLEAR];
    end
  end

  assign o_seq_run         = seq_run_r;
  assign o_seq_halt        = seq_halt_r;
  assign o_abort_req       = abort_req_r;
  assign o_abort_clear_req = abort_clear_req_r;
  assign o_clamp_clear     = clamp_clear_r;
  assign o_tick_load       = tick_load_r;

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  logic                          halted_prev_r;
  logic                          abort_done_prev_r;
  logic                          dma_busy_prev_r;
  logic [N_IRQ-1:IRQ_STICKY_LSB] irq_sticky_r;
  logic [N_IRQ-1:IRQ_STICKY_LSB] irq_set;
  logic [N_IRQ-1:IRQ_STICKY_LSB] irq_clear;
  logic [             N_IRQ-1:0] irq_status;
  logic                          result_level;
  logic                          irq_r;

  // The sequencer leaves reset halted, which is not an edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halted_prev_r     <= 1'b1;
      abort_done_prev_r <= 1'b0;
      dma_busy_prev_r   <= 1'b0;
    end else begin
      halted_prev_r     <= i_seq_halted;
      abort_done_prev_r <= i_abort_done;
      dma_busy_prev_r   <= dma_busy;
    end
  end

  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_HALTED]     = i_seq_halted && !halted_prev_r;
    irq_set[IRQ_DMA_DONE]   = !dma_busy && dma_busy_prev_r;
    irq_set[IRQ_SWAP]       = dma_swap;
    irq_set[IRQ_ABORT_DONE] = i_abort_done && !abort_done_prev_r;
    irq_set[IRQ_SEQ]        = i_seq_irq;
  end

  always_comb begin
    irq_clear = '0;
    if (wr_valid && is_reg(wr_addr, REG_IRQ_STATUS)) begin
      irq_clear = wr_data[N_IRQ-1:IRQ_STICKY_LSB];
    end
  end

  // A set in the cycle of its clear wins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_sticky_r <= '0;
    end else begin
      irq_sticky_r <= (irq_sticky_r & ~irq_clear) | irq_set;
    end
  end

  // A watermark of zero acts as one, so an empty queue never interrupts
  assign result_level = (i_result_count != '0) && (i_result_count >= wmark_r);

  always_comb begin
    irq_status                         = '0;
    irq_status[N_IRQ-1:IRQ_STICKY_LSB] = irq_sticky_r;
    irq_status[IRQ_RESULT]             = result_level;
    irq_status[IRQ_FAULT]              = i_fault_head_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(irq_status & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // ==========================================================================
  // Register reads
  // ==========================================================================

  // The read is sampled in the cycle after the address handshake and
  // registered once, then ORed with the shadow word.
  logic [         LANE_W-1:0]       rd_lane;
  logic [   STICKY_SEL_W-1:0]       rd_sticky;
  logic [          DET_W-1:0]       rd_zone_ch;
  logic [2**STICKY_SEL_W-1:0][31:0] sticky_words;
  logic [               31:0]       status_word;
  logic [               31:0]       dma_dest_word;
  logic [               31:0]       dma_status_word;
  logic [               31:0]       fault_word;
  logic [               31:0]       result_word;
  logic [               31:0]       rd_misc;
  logic [               31:0]       rd_misc_r;
  logic                             rd_hit_r;
  logic [               31:0]       tick_hi_r;
  logic                             fault_pop_r;
  logic                             result_pop_r;

  assign rd_lane = rd_addr[WORD_LSB+:LANE_W];
  assign rd_sticky = rd_addr[WORD_LSB+:STICKY_SEL_W];
  assign rd_zone_ch = rd_addr[ZONE_SPAN_LSB-1:ZONE_CH_LSB];
  assign sticky_words = {{((2 ** STICKY_SEL_W - N_STICKY) * STICKY_W) {1'b0}}, i_clamp_sticky};

  assign status_word = {
    24'd0,
    commit_pending,
    dma_busy,
    o_bank,
    o_cal_valid,
    i_abort_done,
    i_abort,
    i_seq_halted,
    !i_seq_halted
  };

  assign dma_dest_word = {3'd0, dma_first_r, 11'd0, dma_bank_r, 1'b0, dma_table_r};

  assign dma_status_word = {
    8'd0, dma_fail_count, dma_done_count, 2'd0, dma_discard, dma_busy, 1'b0, dma_count
  };

  always_comb begin
    fault_word = '0;
    if (i_fault_head_valid) begin
      fault_word = {1'b1, 2'd0, i_fault_head.code, i_fault_head.index, i_fault_head.frame};
    end
  end

  always_comb begin
    result_word = '0;
    if (i_result_head_valid) begin
      result_word = {
        1'b1, 2'd0, i_result_head.channel, 5'd0, i_result_head.result, 8'd0, i_result_head.window
      };
    end
  end

  // The fault queue count and the dropped-result count have no input port
  // yet and read as zero.
  always_comb begin
    rd_misc = '0;
    case (1'b1)
      is_reg(rd_addr, REG_ID): rd_misc = ID_VALUE;
      is_reg(rd_addr, REG_STATUS): rd_misc = status_word;
      is_reg(rd_addr, REG_IRQ_STATUS): rd_misc = 32'(irq_status);
      is_reg(rd_addr, REG_IRQ_ENABLE): rd_misc = 32'(irq_enable_r);
      is_reg(rd_addr, REG_SEQ_START): rd_misc = 32'(seq_start_r);
      is_reg(rd_addr, REG_SEQ_PC): rd_misc = 32'(i_seq_pc);
      is_reg(rd_addr, REG_TICK_LO): rd_misc = i_time.tick[31:0];
      is_reg(rd_addr, REG_TICK_HI): rd_misc = tick_hi_r;
      is_reg(rd_addr, REG_TICK_LOAD_LO): rd_misc = tick_load_value_r[31:0];
      is_reg(rd_addr, REG_TICK_LOAD_HI): rd_misc = tick_load_value_r[63:32];
      is_reg(rd_addr, REG_DMA_ADDR_LO): rd_misc = dma_addr_r[31:0];
      is_reg(rd_addr, REG_DMA_ADDR_HI): rd_misc = dma_addr_r[63:32];
      is_reg(rd_addr, REG_DMA_LENGTH): rd_misc = 32'(dma_length_r);
      is_reg(rd_addr, REG_DMA_DEST): rd_misc = dma_dest_word;
      is_reg(rd_addr, REG_DMA_STATUS): rd_misc = dma_status_word;
      is_reg(rd_addr, REG_FAULT_POP): rd_misc = fault_word;
      is_reg(rd_addr, REG_FAULT_INFO): rd_misc = {8'd0, i_fault_count, i_fault_drops};
      is_reg(rd_addr, REG_RESULT_POP): rd_misc = result_word;
      is_reg(rd_addr, REG_RESULT_INFO): rd_misc = {8'd0, i_result_drops, 8'd0, i_result_count};
      is_reg(rd_addr, REG_CLAMP_COUNT): rd_misc = {16'd0, i_clamp_count};
      is_reg(rd_addr, REG_LATE_COUNT): rd_misc = {i_ttl_late_count, i_seq_late_count};
      is_reg(rd_addr, REG_RESULT_WMARK): rd_misc = 32'(wmark_r);
      is_reg(rd_addr, REG_ACQ_TIMEOUT): rd_misc = {16'd0, acq_timeout_r};
      is_reg(rd_addr, REG_LATE_START): rd_misc = {16'd0, i_late_start_count};
      is_reg(rd_addr, REG_LATE_START_ENABLE): rd_misc = 32'(late_start_enable_r);
      is_lane(rd_addr): rd_misc = 32'(i_lane_state[rd_lane]);
      is_sticky(rd_addr): rd_misc = sticky_words[rd_sticky];
      is_zone_count(rd_addr): rd_misc = i_zone_count[rd_zone_ch];
      default: rd_misc = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid) begin
      rd_misc_r <= rd_misc;
      rd_hit_r  <= is_misc(rd_addr);
    end
  end

  // The pop follows the read that showed the head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ack_r     <= 1'b0;
      fault_pop_r  <= 1'b0;
      result_pop_r <= 1'b0;
      tick_hi_r    <= '0;
    end else begin
      rd_ack_r     <= rd_valid;
      fault_pop_r  <= rd_valid && is_reg(rd_addr, REG_FAULT_POP) && i_fault_head_valid;
      result_pop_r <= rd_valid && is_reg(rd_addr, REG_RESULT_POP) && i_result_head_valid;
      if (rd_valid && is_reg(rd_addr, REG_TICK_LO)) begin
        tick_hi_r <= i_time.tick[63:32];
      end
    end
  end

  assign rd_data      = rd_misc_r | shadow_rd_data;
  assign rd_err       = !(rd_hit_r || shadow_rd_hit);
  assign o_fault_pop  = fault_pop_r;
  assign o_result_pop = result_pop_r;

  // The fan-out strobe of the frame time is not used here
  logic unused_time;
  assign unused_time = i_time.fanout;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_fault_pop_single;
    @(posedge i_clk) i_rst_n && o_fault_pop |=> !o_fault_pop;
  endproperty
  a_fault_pop_single :
  assert property (p_fault_pop_single);

  property p_result_pop_single;
    @(posedge i_clk) i_rst_n && o_result_pop |=> !o_result_pop;
  endproperty
  a_result_pop_single :
  assert property (p_result_pop_single);

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_s_awready && !o_s_wready && !o_s_arready && !o_m_rready;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset);

  property p_irq_off_after_reset;
    @(posedge i_clk) !i_rst_n |=> !o_irq;
  endproperty
  a_irq_off_after_reset :
  assert property (p_irq_off_after_reset);

  property p_tick_load_halted;
    @(posedge i_clk) i_rst_n && o_tick_load |-> $past(
        i_seq_halted
    ) && i_seq_halted;
  endproperty
  a_tick_load_halted :
  assert property (p_tick_load_halted);

  property p_push_not_full;
    @(posedge i_clk) i_rst_n && dma_push |-> !dma_full;
  endproperty
  a_push_not_full :
  assert property (p_push_not_full);
`endif

endmodule
