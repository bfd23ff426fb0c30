// ============================================================================
// bcy_regs_read.sv : register read mux and queue pops
// ============================================================================

module bcy_regs_read
  import bcy_pkg::*;
  import bcy_regs_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input tick_t i_tick,

    // Read request from the AXI4-Lite slave
    input  logic                  i_rd_valid,
    input  logic [REG_ADDR_W-1:0] i_rd_addr,
    output logic [REG_DATA_W-1:0] o_rd_data,
    output logic                  o_rd_hit,

    // Read-write registers
    input logic   [        N_IRQ-1:0] i_irq_status,
    input logic   [        N_IRQ-1:0] i_irq_enable,
    input pc_t                        i_seq_start,
    input tick_t                      i_tick_load_value,
    input logic   [   AXI_ADDR_W-1:0] i_dma_addr,
    input logic   [    DMA_LEN_W-1:0] i_dma_length,
    input table_e                     i_dma_table,
    input logic                       i_dma_bank,
    input logic   [   TBL_ADDR_W-1:0] i_dma_first,
    input logic   [      WMARK_W-1:0] i_wmark,
    input logic   [ACQ_TIMEOUT_W-1:0] i_acquire_timeout,
    input logic                       i_late_start_enable,

    // Status
    input logic                   i_commit_pending,
    input logic                   i_bank,
    input logic                   i_cal_valid,
    input logic                   i_abort,
    input logic                   i_abort_done,
    input logic                   i_seq_halted,
    input pc_t                    i_seq_pc,
    input logic [DMA_COUNT_W-1:0] i_dma_count,
    input logic                   i_dma_busy,
    input logic                   i_dma_discard,
    input logic [ DMA_STAT_W-1:0] i_dma_done_count,
    input logic [ DMA_STAT_W-1:0] i_dma_fail_count,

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

    // Counts, lanes and clamps
    input logic        [EVENT_COUNT_W-1:0] i_seq_late_count,
    input logic        [EVENT_COUNT_W-1:0] i_ttl_late_count,
    input logic        [EVENT_COUNT_W-1:0] i_late_start_count,
    input logic        [       N_ELEC-1:0] i_clamp_sticky,
    input logic        [EVENT_COUNT_W-1:0] i_clamp_count,
    input lane_state_e [      N_LANES-1:0] i_lane_state,
    input zone_count_t [        N_DET-1:0] i_zone_count
);

  // ==========================================================================
  // Register words
  // ==========================================================================

  logic [         LANE_W-1:0]                 rd_lane;
  logic [   STICKY_SEL_W-1:0]                 rd_sticky;
  logic [          DET_W-1:0]                 rd_zone_ch;
  logic [2**STICKY_SEL_W-1:0][REG_DATA_W-1:0] sticky_words;
  logic [     REG_DATA_W-1:0]                 status_word;
  logic [     REG_DATA_W-1:0]                 dma_dest_word;
  logic [     REG_DATA_W-1:0]                 dma_status_word;
  logic [     REG_DATA_W-1:0]                 fault_word;
  logic [     REG_DATA_W-1:0]                 fault_info_word;
  logic [     REG_DATA_W-1:0]                 result_word;
  logic [     REG_DATA_W-1:0]                 result_info_word;
  logic [     REG_DATA_W-1:0]                 late_word;

  assign rd_lane = i_rd_addr[WORD_LSB+:LANE_W];
  assign rd_sticky = i_rd_addr[WORD_LSB+:STICKY_SEL_W];
  assign rd_zone_ch = i_rd_addr[ZONE_SPAN_LSB-1:ZONE_CH_LSB];
  assign sticky_words = {{((2 ** STICKY_SEL_W - N_STICKY) * STICKY_W) {1'b0}}, i_clamp_sticky};

  assign status_word = REG_DATA_W'({
    i_commit_pending,
    i_dma_busy,
    i_bank,
    i_cal_valid,
    i_abort_done,
    i_abort,
    i_seq_halted,
    !i_seq_halted
  });

  always_comb begin
    dma_dest_word                             = '0;
    dma_dest_word[$bits(table_e)-1:0]         = i_dma_table;
    dma_dest_word[DEST_BANK]                  = i_dma_bank;
    dma_dest_word[DEST_FIRST_LSB+:TBL_ADDR_W] = i_dma_first;
  end

  assign dma_status_word = {
    8'd0, i_dma_fail_count, i_dma_done_count, 2'd0, i_dma_discard, i_dma_busy, 1'b0, i_dma_count
  };

  assign fault_info_word = REG_DATA_W'({i_fault_count, i_fault_drops});
  assign result_info_word = {8'd0, i_result_drops, 8'd0, i_result_count};
  assign late_word = {i_ttl_late_count, i_seq_late_count};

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
        1'b1,
        1'b0,
        i_result_head_source,
        i_result_head.channel,
        5'd0,
        i_result_head.result,
        8'd0,
        i_result_head.window
      };
    end
  end

  // ==========================================================================
  // Read mux
  // ==========================================================================

  // The read is sampled in the cycle after the address handshake and
  // registered once, then ORed with the shadow word
  logic [REG_DATA_W-1:0] rd_word;
  logic [REG_DATA_W-1:0] rd_word_r;
  logic                  rd_hit_r;
  logic [REG_DATA_W-1:0] tick_hi_r;

  always_comb begin
    rd_word = '0;
    case (1'b1)
      is_reg(i_rd_addr, REG_ID):                rd_word = ID_VALUE;
      is_reg(i_rd_addr, REG_STATUS):            rd_word = status_word;
      is_reg(i_rd_addr, REG_IRQ_STATUS):        rd_word = REG_DATA_W'(i_irq_status);
      is_reg(i_rd_addr, REG_IRQ_ENABLE):        rd_word = REG_DATA_W'(i_irq_enable);
      is_reg(i_rd_addr, REG_SEQ_START):         rd_word = REG_DATA_W'(i_seq_start);
      is_reg(i_rd_addr, REG_SEQ_PC):            rd_word = REG_DATA_W'(i_seq_pc);
      is_reg(i_rd_addr, REG_TICK_LO):           rd_word = i_tick[REG_DATA_W-1:0];
      is_reg(i_rd_addr, REG_TICK_HI):           rd_word = tick_hi_r;
      is_reg(i_rd_addr, REG_TICK_LOAD_LO):      rd_word = i_tick_load_value[REG_DATA_W-1:0];
      is_reg(i_rd_addr, REG_TICK_LOAD_HI):      rd_word = i_tick_load_value[63:REG_DATA_W];
      is_reg(i_rd_addr, REG_DMA_ADDR_LO):       rd_word = i_dma_addr[REG_DATA_W-1:0];
      is_reg(i_rd_addr, REG_DMA_ADDR_HI):       rd_word = i_dma_addr[AXI_ADDR_W-1:REG_DATA_W];
      is_reg(i_rd_addr, REG_DMA_LENGTH):        rd_word = REG_DATA_W'(i_dma_length);
      is_reg(i_rd_addr, REG_DMA_DEST):          rd_word = dma_dest_word;
      is_reg(i_rd_addr, REG_DMA_STATUS):        rd_word = dma_status_word;
      is_reg(i_rd_addr, REG_FAULT_POP):         rd_word = fault_word;
      is_reg(i_rd_addr, REG_FAULT_INFO):        rd_word = fault_info_word;
      is_reg(i_rd_addr, REG_RESULT_POP):        rd_word = result_word;
      is_reg(i_rd_addr, REG_RESULT_INFO):       rd_word = result_info_word;
      is_reg(i_rd_addr, REG_CLAMP_COUNT):       rd_word = REG_DATA_W'(i_clamp_count);
      is_reg(i_rd_addr, REG_LATE_COUNT):        rd_word = late_word;
      is_reg(i_rd_addr, REG_RESULT_WMARK):      rd_word = REG_DATA_W'(i_wmark);
      is_reg(i_rd_addr, REG_ACQ_TIMEOUT):       rd_word = REG_DATA_W'(i_acquire_timeout);
      is_reg(i_rd_addr, REG_LATE_START):        rd_word = REG_DATA_W'(i_late_start_count);
      is_reg(i_rd_addr, REG_LATE_START_ENABLE): rd_word = REG_DATA_W'(i_late_start_enable);
      is_lane(i_rd_addr):                       rd_word = REG_DATA_W'(i_lane_state[rd_lane]);
      is_sticky(i_rd_addr):                     rd_word = sticky_words[rd_sticky];
      is_zone_count(i_rd_addr):                 rd_word = i_zone_count[rd_zone_ch];
      default:                                  rd_word = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_word_r <= rd_word;
      rd_hit_r  <= is_misc(i_rd_addr);
    end
  end

  assign o_rd_data = rd_word_r;
  assign o_rd_hit  = rd_hit_r;

  // ==========================================================================
  // Queue pops and the latched tick
  // ==========================================================================

  // The pop follows the read that showed the head
  logic fault_pop_r;
  logic result_pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_pop_r  <= 1'b0;
      result_pop_r <= 1'b0;
      tick_hi_r    <= '0;
    end else begin
      fault_pop_r  <= i_rd_valid && is_reg(i_rd_addr, REG_FAULT_POP) && i_fault_head_valid;
      result_pop_r <= i_rd_valid && is_reg(i_rd_addr, REG_RESULT_POP) && i_result_head_valid;
      if (i_rd_valid && is_reg(i_rd_addr, REG_TICK_LO)) begin
        tick_hi_r <= i_tick[63:REG_DATA_W];
      end
    end
  end

  assign o_fault_pop  = fault_pop_r;
  assign o_result_pop = result_pop_r;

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
`endif

endmodule
