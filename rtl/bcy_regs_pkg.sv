// ============================================================================
// bcy_regs_pkg.sv : register fields and address decode
// ============================================================================

package bcy_regs_pkg;

  import bcy_pkg::*;

  // ==========================================================================
  // Field widths and positions
  // ==========================================================================

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned DMA_LEN_W = 14;
  localparam int unsigned DMA_ADDR_LSB = 5;
  localparam int unsigned WMARK_W = 8;
  localparam int unsigned STICKY_W = 32;
  localparam int unsigned N_STICKY = N_ELEC / STICKY_W;
  localparam int unsigned STICKY_SEL_W = 3;

  // DMA_DEST fields above the table code
  localparam int unsigned DEST_BANK = 4;
  localparam int unsigned DEST_FIRST_LSB = 16;

  // DMA queue and its status counts
  localparam int unsigned DMA_DEPTH = 4;
  localparam int unsigned DMA_COUNT_W = $clog2(DMA_DEPTH + 1);
  localparam int unsigned DMA_STAT_W = 8;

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

  // ==========================================================================
  // Registers below 0x100
  // ==========================================================================

  // Read-only and write-only ones included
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

  localparam logic [REG_ADDR_W-1:0] REG_LANE_END = REG_LANE_STATE + REG_ADDR_W'(N_LANES << WORD_LSB);
  localparam logic [REG_ADDR_W-1:0] REG_STICKY_END = REG_CLAMP_STICKY + REG_ADDR_W'(N_STICKY << WORD_LSB);

  // ==========================================================================
  // Camera registers
  // ==========================================================================

  localparam logic [REG_ADDR_W-1:0] REG_CAM_GAIN = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] REG_CAM_ERR_MAX = 16'h0104;
  localparam logic [REG_ADDR_W-1:0] REG_CAM_TRIM_MAX = 16'h0108;
  localparam logic [REG_ADDR_W-1:0] REG_CAM_TRIM_STEP = 16'h010c;
  localparam logic [REG_ADDR_W-1:0] REG_CAM_COUNT = 16'h0110;
  localparam logic [REG_ADDR_W-1:0] REG_CAM_TRIM = 16'h0140;
  localparam logic [REG_ADDR_W-1:0] REG_CAM_TARGET_SET = 16'h01c0;

  // Four words per lane from REG_CAM_TRIM, one word per lane from REG_CAM_TARGET_SET
  localparam int unsigned CAM_LANE_LSB = 4;
  localparam int unsigned CAM_HALF_W = 32;
  localparam logic [1:0] CAM_WORD_TRIM_LO = 2'd0;
  localparam logic [1:0] CAM_WORD_TRIM_HI = 2'd1;
  localparam logic [1:0] CAM_WORD_TARGET_LO = 2'd2;
  localparam logic [1:0] CAM_WORD_TARGET_HI = 2'd3;
  localparam logic [REG_ADDR_W-1:0] REG_CAM_TRIM_END =
      REG_CAM_TRIM + REG_ADDR_W'(N_LANES << CAM_LANE_LSB);
  localparam logic [REG_ADDR_W-1:0] REG_CAM_TARGET_SET_END =
      REG_CAM_TARGET_SET + REG_ADDR_W'(N_LANES << WORD_LSB);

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

endpackage
