// ============================================================================
// bcy_regs.sv : register file, shadows, interrupt and DMA
// ============================================================================

module bcy_regs
  import bcy_pkg::*;
  import bcy_regs_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input frame_time_t i_time,

    // AXI4-Lite register slave
    input  logic                  i_s_awvalid,
    output logic                  o_s_awready,
    input  logic [REG_ADDR_W-1:0] i_s_awaddr,
    input  logic [AXI_PROT_W-1:0] i_s_awprot,
    input  logic                  i_s_wvalid,
    output logic                  o_s_wready,
    input  logic [REG_DATA_W-1:0] i_s_wdata,
    input  logic [REG_STRB_W-1:0] i_s_wstrb,
    output logic                  o_s_bvalid,
    input  logic                  i_s_bready,
    output logic [AXI_RESP_W-1:0] o_s_bresp,
    input  logic                  i_s_arvalid,
    output logic                  o_s_arready,
    input  logic [REG_ADDR_W-1:0] i_s_araddr,
    input  logic [AXI_PROT_W-1:0] i_s_arprot,
    output logic                  o_s_rvalid,
    input  logic                  i_s_rready,
    output logic [REG_DATA_W-1:0] o_s_rdata,
    output logic [AXI_RESP_W-1:0] o_s_rresp,

    // AXI4 read master
    output logic                   o_m_arvalid,
    input  logic                   i_m_arready,
    output logic [ AXI_ADDR_W-1:0] o_m_araddr,
    output logic [  AXI_LEN_W-1:0] o_m_arlen,
    output logic [ AXI_SIZE_W-1:0] o_m_arsize,
    output logic [AXI_BURST_W-1:0] o_m_arburst,
    output logic [   AXI_ID_W-1:0] o_m_arid,
    output logic [AXI_CACHE_W-1:0] o_m_arcache,
    output logic [ AXI_PROT_W-1:0] o_m_arprot,
    input  logic                   i_m_rvalid,
    output logic                   o_m_rready,
    input  logic [     WORD_W-1:0] i_m_rdata,
    input  logic [ AXI_RESP_W-1:0] i_m_rresp,
    input  logic                   i_m_rlast,
    input  logic [   AXI_ID_W-1:0] i_m_rid,

    // Tables and banks
    output tbl_wr_t                     o_tbl_wr,
    output logic                        o_bank,
    output logic                        o_stage_bank,
    input  logic    [N_TABLE_BANKS-1:0] i_bank_ref,
    output logic                        o_cal_valid,

    // Sequencer
    output logic                      o_seq_run,
    output pc_t                       o_seq_start_pc,
    output logic                      o_seq_halt,
    input  logic                      i_seq_halted,
    output logic                      o_tick_load,
    output tick_t                     o_tick_load_value,
    input  pc_t                       i_seq_pc,
    input  logic                      i_seq_irq,
    input  logic  [EVENT_COUNT_W-1:0] i_seq_late_count,
    input  logic  [EVENT_COUNT_W-1:0] i_ttl_late_count,
    input  logic  [EVENT_COUNT_W-1:0] i_late_start_count,

    // Configuration
    output zone_cfg_t [         N_DET-1:0] o_zone_cfg,
    output ttl_cfg_t  [         N_TTL-1:0] o_ttl_cfg,
    output logic      [ABORT_ENABLE_W-1:0] o_abort_enable,
    output logic      [ ACQ_TIMEOUT_W-1:0] o_acquire_timeout,
    output logic                           o_late_start_enable,

    // Abort
    output logic o_abort_req,
    output logic o_abort_clear_req,
    input  logic i_abort,
    input  logic i_abort_done,

    // Fault and result queues
    output logic                            o_fault_pop,
    input  logic                            i_fault_head_valid,
    input  fault_rec_t                      i_fault_head,
    input  logic        [EVENT_COUNT_W-1:0] i_fault_drops,
    input  logic        [QUEUE_COUNT_W-1:0] i_fault_count,
    output logic                            o_result_pop,
    input  logic                            i_result_head_valid,
    input  result_rec_t                     i_result_head,
    input  logic                            i_result_head_source,
    input  logic        [QUEUE_COUNT_W-1:0] i_result_count,
    input  logic        [QUEUE_COUNT_W-1:0] i_result_drops,

    // Clamps and lanes
    output logic                            o_clamp_clear,
    input  logic        [       N_ELEC-1:0] i_clamp_sticky,
    input  logic        [EVENT_COUNT_W-1:0] i_clamp_count,
    input  lane_state_e [      N_LANES-1:0] i_lane_state,

    // Camera correction
    output logic  [       GAIN_W-1:0] o_cam_gain,
    output pos_t                      o_cam_err_max,
    output pos_t                      o_cam_trim_max,
    output pos_t                      o_cam_trim_step,
    output logic                      o_cam_target_wr_valid,
    output lane_t                     o_cam_target_wr_lane,
    output pos_t                      o_cam_target_wr_value,
    input  pos_t  [      N_LANES-1:0] i_cam_trim,
    input  pos_t  [      N_LANES-1:0] i_cam_target,
    input  logic  [EVENT_COUNT_W-1:0] i_cam_stray_count,
    input  logic  [EVENT_COUNT_W-1:0] i_cam_drop_count,

    // Photon counts
    input zone_count_t [N_DET-1:0] i_zone_count,

    // Interrupt and DMA faults
    output logic   o_irq,
    output logic   o_fault_valid,
    output fault_t o_fault,
    input  logic   i_fault_ready
);

  // ==========================================================================
  // AXI4-Lite slave
  // ==========================================================================

  logic                  wr_valid;
  logic [REG_ADDR_W-1:0] wr_addr;
  logic [REG_DATA_W-1:0] wr_data;
  logic                  wr_err;
  logic                  rd_valid;
  logic [REG_ADDR_W-1:0] rd_addr;
  logic                  rd_ack_r;
  logic [REG_DATA_W-1:0] rd_data;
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

  logic                  wr_ctrl;
  logic                  commit_pending;
  logic                  commit_copy;
  logic [REG_DATA_W-1:0] shadow_rd_data;
  logic                  shadow_wr_hit;
  logic                  shadow_rd_hit;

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
      .o_commit_copy   (commit_copy),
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
  // Camera correction
  // ==========================================================================

  logic [REG_DATA_W-1:0] cam_rd_data;
  logic                  cam_wr_hit;
  logic                  cam_rd_hit;

  bcy_regs_cam u_cam (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_valid       (wr_valid),
      .i_wr_addr        (wr_addr),
      .i_wr_data        (wr_data),
      .i_commit_copy    (commit_copy),
      .i_rd_valid       (rd_valid),
      .i_rd_addr        (rd_addr),
      .o_rd_data        (cam_rd_data),
      .o_wr_hit         (cam_wr_hit),
      .o_rd_hit         (cam_rd_hit),
      .o_gain           (o_cam_gain),
      .o_err_max        (o_cam_err_max),
      .o_trim_max       (o_cam_trim_max),
      .o_trim_step      (o_cam_trim_step),
      .o_target_wr_valid(o_cam_target_wr_valid),
      .o_target_wr_lane (o_cam_target_wr_lane),
      .o_target_wr_value(o_cam_target_wr_value),
      .i_trim           (i_cam_trim),
      .i_target         (i_cam_target),
      .i_stray_count    (i_cam_stray_count),
      .i_drop_count     (i_cam_drop_count)
  );

  // ==========================================================================
  // DMA
  // ==========================================================================

  logic   [ AXI_ADDR_W-1:0] dma_addr_r;
  logic   [  DMA_LEN_W-1:0] dma_length_r;
  table_e                   dma_table_r;
  logic                     dma_bank_r;
  logic   [ TBL_ADDR_W-1:0] dma_first_r;
  logic                     dma_push;
  logic                     dma_full;
  logic   [DMA_COUNT_W-1:0] dma_count;
  logic                     dma_busy;
  logic                     dma_discard;
  logic   [ DMA_STAT_W-1:0] dma_done_count;
  logic   [ DMA_STAT_W-1:0] dma_fail_count;
  logic                     dma_swap;
  logic                     dma_imem_busy;

  assign dma_push = wr_valid && is_reg(wr_addr, REG_DMA_PUSH) && !dma_full;

  bcy_regs_dma #(
      .LEN_W(DMA_LEN_W)
  ) u_dma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sample     (i_time.sample),
      .i_push_valid (dma_push),
      .i_push_swap  (wr_data[0]),
      .i_push_addr  (dma_addr_r[AXI_ADDR_W-1:DMA_ADDR_LSB]),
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
      .o_imem_busy  (dma_imem_busy),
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

  assign wr_mapped    = is_misc(wr_addr) || shadow_wr_hit || cam_wr_hit;
  assign push_refused = is_reg(wr_addr, REG_DMA_PUSH) && dma_full;
  assign wr_err       = !wr_mapped || push_refused;

  logic  [        N_IRQ-1:0] irq_enable_r;
  pc_t                       seq_start_r;
  logic  [      WMARK_W-1:0] wmark_r;
  logic  [ACQ_TIMEOUT_W-1:0] acq_timeout_r;
  logic                      late_start_enable_r;
  tick_t                     tick_load_value_r;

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
        acq_timeout_r <= wr_data[ACQ_TIMEOUT_W-1:0];
      end
      if (is_reg(wr_addr, REG_LATE_START_ENABLE)) begin
        late_start_enable_r <= wr_data[0];
      end
      if (is_reg(wr_addr, REG_DMA_ADDR_LO)) begin
        dma_addr_r[REG_DATA_W-1:0] <= wr_data;
      end
      if (is_reg(wr_addr, REG_DMA_ADDR_HI)) begin
        dma_addr_r[AXI_ADDR_W-1:REG_DATA_W] <= wr_data;
      end
      if (is_reg(wr_addr, REG_DMA_LENGTH)) begin
        dma_length_r <= wr_data[DMA_LEN_W-1:0];
      end
      if (is_reg(wr_addr, REG_DMA_DEST)) begin
        dma_table_r <= table_e'(wr_data[$bits(table_e)-1:0]);
        dma_bank_r  <= wr_data[DEST_BANK];
        dma_first_r <= wr_data[DEST_FIRST_LSB+:TBL_ADDR_W];
      end
    end
  end

  assign o_seq_start_pc      = seq_start_r;
  assign o_acquire_timeout   = acq_timeout_r;
  assign o_late_start_enable = late_start_enable_r;

  // Tick load value
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_load_value_r <= '0;
    end else if (wr_valid) begin
      if (is_reg(wr_addr, REG_TICK_LOAD_LO)) begin
        tick_load_value_r[REG_DATA_W-1:0] <= wr_data;
      end
      if (is_reg(wr_addr, REG_TICK_LOAD_HI)) begin
        tick_load_value_r[63:REG_DATA_W] <= wr_data;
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
  logic run_allowed;

  // A run in the write of a tick load is dropped, because the sequencer
  // would set its cursor from the old tick. A run while an instruction load
  // is queued is dropped too, so a half-loaded program never starts.
  assign run_allowed = !wr_data[CTRL_TICK_LOAD] && !dma_imem_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_run_r         <= 1'b0;
      seq_halt_r        <= 1'b0;
      abort_req_r       <= 1'b0;
      abort_clear_req_r <= 1'b0;
      clamp_clear_r     <= 1'b0;
      tick_load_r       <= 1'b0;
    end else begin
      seq_run_r         <= wr_ctrl && wr_data[CTRL_RUN] && run_allowed;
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

  logic [REG_DATA_W-1:0] read_data;
  logic                  read_hit;

  bcy_regs_read u_read (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_tick              (i_time.tick),
      .i_rd_valid          (rd_valid),
      .i_rd_addr           (rd_addr),
      .o_rd_data           (read_data),
      .o_rd_hit            (read_hit),
      .i_irq_status        (irq_status),
      .i_irq_enable        (irq_enable_r),
      .i_seq_start         (seq_start_r),
      .i_tick_load_value   (tick_load_value_r),
      .i_dma_addr          (dma_addr_r),
      .i_dma_length        (dma_length_r),
      .i_dma_table         (dma_table_r),
      .i_dma_bank          (dma_bank_r),
      .i_dma_first         (dma_first_r),
      .i_wmark             (wmark_r),
      .i_acquire_timeout   (acq_timeout_r),
      .i_late_start_enable (late_start_enable_r),
      .i_commit_pending    (commit_pending),
      .i_bank              (o_bank),
      .i_cal_valid         (o_cal_valid),
      .i_abort             (i_abort),
      .i_abort_done        (i_abort_done),
      .i_seq_halted        (i_seq_halted),
      .i_seq_pc            (i_seq_pc),
      .i_dma_count         (dma_count),
      .i_dma_busy          (dma_busy),
      .i_dma_discard       (dma_discard),
      .i_dma_done_count    (dma_done_count),
      .i_dma_fail_count    (dma_fail_count),
      .o_fault_pop         (o_fault_pop),
      .i_fault_head_valid  (i_fault_head_valid),
      .i_fault_head        (i_fault_head),
      .i_fault_drops       (i_fault_drops),
      .i_fault_count       (i_fault_count),
      .o_result_pop        (o_result_pop),
      .i_result_head_valid (i_result_head_valid),
      .i_result_head       (i_result_head),
      .i_result_head_source(i_result_head_source),
      .i_result_count      (i_result_count),
      .i_result_drops      (i_result_drops),
      .i_seq_late_count    (i_seq_late_count),
      .i_ttl_late_count    (i_ttl_late_count),
      .i_late_start_count  (i_late_start_count),
      .i_clamp_sticky      (i_clamp_sticky),
      .i_clamp_count       (i_clamp_count),
      .i_lane_state        (i_lane_state),
      .i_zone_count        (i_zone_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ack_r <= 1'b0;
    end else begin
      rd_ack_r <= rd_valid;
    end
  end

  assign rd_data = read_data | shadow_rd_data | cam_rd_data;
  assign rd_err  = !(read_hit || shadow_rd_hit || cam_rd_hit);

  // The fan-out strobe of the frame time is not used here
  logic unused_time;
  assign unused_time = i_time.fanout;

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
    @(posedge i_clk) i_rst_n && !reset_began_r && o_tick_load |-> $past(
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
