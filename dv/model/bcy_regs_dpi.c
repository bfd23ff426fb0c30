/* ============================================================================
 * bcy_regs_dpi.c : software register header served to the testbench
 * ============================================================================
 */

#include "../../include/bcy_iss_regs.h"

#include <string.h>

/* Compiled as C++ by Verilator, so the export keeps C linkage */
#ifdef __cplusplus
extern "C" {
#endif
int bcy_regs_value(const char *name, long long *value);
#ifdef __cplusplus
}
#endif

typedef struct {
  const char *name;
  long long value;
} header_entry;

#define ENTRY(name) {#name, (long long)(name)}

static const header_entry entries[] = {
    /* Registers */
    ENTRY(BCY_REG_ID),
    ENTRY(BCY_REG_CTRL),
    ENTRY(BCY_REG_STATUS),
    ENTRY(BCY_REG_IRQ_STATUS),
    ENTRY(BCY_REG_IRQ_ENABLE),
    ENTRY(BCY_REG_SEQ_START),
    ENTRY(BCY_REG_SEQ_PC),
    ENTRY(BCY_REG_TICK_LO),
    ENTRY(BCY_REG_TICK_HI),
    ENTRY(BCY_REG_TICK_LOAD_LO),
    ENTRY(BCY_REG_TICK_LOAD_HI),
    ENTRY(BCY_REG_DMA_ADDR_LO),
    ENTRY(BCY_REG_DMA_ADDR_HI),
    ENTRY(BCY_REG_DMA_LENGTH),
    ENTRY(BCY_REG_DMA_DEST),
    ENTRY(BCY_REG_DMA_PUSH),
    ENTRY(BCY_REG_DMA_STATUS),
    ENTRY(BCY_REG_FAULT_POP),
    ENTRY(BCY_REG_FAULT_INFO),
    ENTRY(BCY_REG_RESULT_POP),
    ENTRY(BCY_REG_RESULT_INFO),
    ENTRY(BCY_REG_ABORT_ENABLE),
    ENTRY(BCY_REG_CLAMP_COUNT),
    ENTRY(BCY_REG_LATE_COUNT),
    ENTRY(BCY_REG_RESULT_WMARK),
    ENTRY(BCY_REG_ACQUIRE_TIMEOUT),
    ENTRY(BCY_REG_LATE_START),
    ENTRY(BCY_REG_LATE_START_ENABLE),
    ENTRY(BCY_REG_LANE_STATE_BASE),
    ENTRY(BCY_REG_LANE_STATE_STRIDE),
    ENTRY(BCY_REG_CLAMP_STICKY_BASE),
    ENTRY(BCY_REG_CLAMP_STICKY_STRIDE),
    ENTRY(BCY_REG_ZONE_BASE),
    ENTRY(BCY_REG_ZONE_STRIDE),
    ENTRY(BCY_ZONE_COUNT_OFFSET),
    ENTRY(BCY_REG_TTL_BASE),
    ENTRY(BCY_REG_TTL_STRIDE),

    /* Reset values */
    ENTRY(BCY_ID_VALUE),
    ENTRY(BCY_LATE_START_RESET),
    ENTRY(BCY_STATUS_RESET),
    ENTRY(BCY_RESULT_WMARK_RESET),

    /* Fields the testbench decodes */
    ENTRY(BCY_CTRL_RUN_SHIFT),
    ENTRY(BCY_CTRL_RUN_MASK),
    ENTRY(BCY_CTRL_ABORT_CLEAR_SHIFT),
    ENTRY(BCY_CTRL_ABORT_CLEAR_MASK),
    ENTRY(BCY_STATUS_ABORT_SHIFT),
    ENTRY(BCY_STATUS_ABORT_MASK),
    ENTRY(BCY_STATUS_ABORT_DONE_SHIFT),
    ENTRY(BCY_STATUS_ABORT_DONE_MASK),
    ENTRY(BCY_DMA_LENGTH_WORDS_SHIFT),
    ENTRY(BCY_DMA_LENGTH_WORDS_MASK),
    ENTRY(BCY_DMA_PUSH_SWAP_SHIFT),
    ENTRY(BCY_DMA_PUSH_SWAP_MASK),
    ENTRY(BCY_FAULT_POP_VALID_SHIFT),
    ENTRY(BCY_FAULT_POP_VALID_MASK),
    ENTRY(BCY_FAULT_POP_CODE_SHIFT),
    ENTRY(BCY_FAULT_POP_CODE_MASK),
    ENTRY(BCY_FAULT_POP_INDEX_SHIFT),
    ENTRY(BCY_FAULT_POP_INDEX_MASK),
    ENTRY(BCY_FAULT_POP_FRAME_SHIFT),
    ENTRY(BCY_FAULT_POP_FRAME_MASK),
    ENTRY(BCY_FAULT_INFO_DROPPED_SHIFT),
    ENTRY(BCY_FAULT_INFO_DROPPED_MASK),
    ENTRY(BCY_FAULT_INFO_COUNT_SHIFT),
    ENTRY(BCY_FAULT_INFO_COUNT_MASK),
    ENTRY(BCY_RESULT_POP_VALID_SHIFT),
    ENTRY(BCY_RESULT_POP_VALID_MASK),
    ENTRY(BCY_RESULT_POP_CHANNEL_SHIFT),
    ENTRY(BCY_RESULT_POP_CHANNEL_MASK),
    ENTRY(BCY_RESULT_POP_RESULT_SHIFT),
    ENTRY(BCY_RESULT_POP_RESULT_MASK),
    ENTRY(BCY_RESULT_POP_WINDOW_SHIFT),
    ENTRY(BCY_RESULT_POP_WINDOW_MASK),
    ENTRY(BCY_CLAMP_COUNT_SHIFT),
    ENTRY(BCY_CLAMP_COUNT_MASK),
    ENTRY(BCY_LANE_STATE_SHIFT),
    ENTRY(BCY_LANE_STATE_MASK),
    ENTRY(BCY_LATE_START_COUNT_SHIFT),
    ENTRY(BCY_LATE_START_COUNT_MASK),
    ENTRY(BCY_LATE_START_ENABLE_FAULT_SHIFT),
    ENTRY(BCY_LATE_START_ENABLE_FAULT_MASK),
    ENTRY(BCY_ID_BLOCK_SHIFT),
    ENTRY(BCY_ID_BLOCK_MASK),
    ENTRY(BCY_ID_MAJOR_SHIFT),
    ENTRY(BCY_ID_MAJOR_MASK),
    ENTRY(BCY_ID_MINOR_SHIFT),
    ENTRY(BCY_ID_MINOR_MASK),

    /* Version */
    ENTRY(BCY_ID_BLOCK),
    ENTRY(BCY_ID_MAJOR),
    ENTRY(BCY_ID_MINOR),

    /* Codes */
    ENTRY(BCY_LANE_IDLE),
    ENTRY(BCY_LANE_ABORT),
    ENTRY(BCY_FAULT_DMA_ERROR),
    ENTRY(BCY_FAULT_DMA_REFUSED),
    ENTRY(BCY_FAULT_UNDERRUN),
    ENTRY(BCY_FAULT_LATE_START),
    ENTRY(BCY_TABLE_CAL),
};

/* Value of a macro of the header; returns 0 when the name is not served */
int bcy_regs_value(const char *name, long long *value) {
  size_t i;
  for (i = 0; i < sizeof(entries) / sizeof(entries[0]); i++) {
    if (strcmp(entries[i].name, name) == 0) {
      *value = entries[i].value;
      return 1;
    }
  }
  *value = 0;
  return 0;
}
