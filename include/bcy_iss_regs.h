/* ============================================================================
 * bcy_iss_regs.h : Boracay-ISS registers, tables and instruction encodings
 * ============================================================================
 */

#ifndef BCY_ISS_REGS_H
#define BCY_ISS_REGS_H

/* Register fields are given as a shift and a mask in place. Fields of table
 * words and instructions, which are wider than 64 bits, are given as the
 * position of their lowest bit and a width.
 */

/* ============================================================================
 * Sizes
 * ============================================================================
 */

#define BCY_N_LANES                 8
#define BCY_N_ELEC                  192
#define BCY_N_PIPES                 16
#define BCY_N_STREAMS               12
#define BCY_N_JUNC                  8
#define BCY_N_DET                   32
#define BCY_N_TTL                   64
#define BCY_N_LOOPS                 4
#define BCY_N_RESULT_ENTRIES        4
#define BCY_FAULT_QUEUE_DEPTH       32
#define BCY_RESULT_QUEUE_DEPTH      32
#define BCY_DMA_QUEUE_DEPTH         4
#define BCY_LANE_QUEUE_DEPTH        2
#define BCY_TTL_QUEUE_DEPTH         4

#define BCY_FRAME_TICKS             16
#define BCY_ISSUE_LATENCY           12

/* Lane staging. A lane asks for the descriptor read port 2 ticks after its
 * command leaves the sequencer, reads one word per tick, and is ready at the
 * first sample point at least 17 ticks after its last word.
 */
#define BCY_STAGE_ASK_TICKS         2
#define BCY_STAGE_READY_TICKS       17
#define BCY_STAGE_WORDS_START       3
#define BCY_STAGE_WORDS_MERGE       3
#define BCY_STAGE_WORDS_SPLIT       4
#define BCY_STAGE_WORDS_ARM         6
#define BCY_WORD_BITS               256
#define BCY_WORD_BYTES              32

/* ============================================================================
 * Register map (byte offsets)
 * ============================================================================
 */

#define BCY_REG_ID                  0x0000u
#define BCY_REG_CTRL                0x0004u
#define BCY_REG_STATUS              0x0008u
#define BCY_REG_IRQ_STATUS          0x000Cu
#define BCY_REG_IRQ_ENABLE          0x0010u
#define BCY_REG_SEQ_START           0x0014u
#define BCY_REG_SEQ_PC              0x0018u
#define BCY_REG_TICK_LO             0x001Cu
#define BCY_REG_TICK_HI             0x0020u
#define BCY_REG_TICK_LOAD_LO        0x0024u
#define BCY_REG_TICK_LOAD_HI        0x0028u
#define BCY_REG_DMA_ADDR_LO         0x0030u
#define BCY_REG_DMA_ADDR_HI         0x0034u
#define BCY_REG_DMA_LENGTH          0x0038u
#define BCY_REG_DMA_DEST            0x003Cu
#define BCY_REG_DMA_PUSH            0x0040u
#define BCY_REG_DMA_STATUS          0x0044u
#define BCY_REG_FAULT_POP           0x0050u
#define BCY_REG_FAULT_INFO          0x0054u
#define BCY_REG_RESULT_POP          0x0058u
#define BCY_REG_RESULT_INFO         0x005Cu
#define BCY_REG_ABORT_ENABLE        0x0060u
#define BCY_REG_CLAMP_COUNT         0x0064u
#define BCY_REG_LATE_COUNT          0x0068u
#define BCY_REG_RESULT_WMARK        0x006Cu
#define BCY_REG_ACQUIRE_TIMEOUT     0x0070u
#define BCY_REG_LATE_START          0x0074u
#define BCY_REG_LATE_START_ENABLE   0x0078u

/* Lane l (0 to 7) */
#define BCY_REG_LANE_STATE_BASE     0x0080u
#define BCY_REG_LANE_STATE_STRIDE   0x0004u
#define BCY_REG_LANE_STATE(l)       (BCY_REG_LANE_STATE_BASE + BCY_REG_LANE_STATE_STRIDE * (l))

/* Electrodes 32i to 32i + 31 (i 0 to 5) */
#define BCY_REG_CLAMP_STICKY_BASE   0x00C0u
#define BCY_REG_CLAMP_STICKY_STRIDE 0x0004u
#define BCY_REG_CLAMP_STICKY_COUNT  6
#define BCY_REG_CLAMP_STICKY(i)     (BCY_REG_CLAMP_STICKY_BASE + BCY_REG_CLAMP_STICKY_STRIDE * (i))

/* Readout zone of detector channel ch (0 to 31), shadowed but for ZONE_COUNT */
#define BCY_REG_ZONE_BASE           0x1000u
#define BCY_REG_ZONE_STRIDE         0x0040u
#define BCY_ZONE_LANE_OFFSET        0x00u
#define BCY_ZONE_XLO_LO_OFFSET      0x04u
#define BCY_ZONE_XLO_HI_OFFSET      0x08u
#define BCY_ZONE_XHI_LO_OFFSET      0x0Cu
#define BCY_ZONE_XHI_HI_OFFSET      0x10u
#define BCY_ZONE_VMAX_LO_OFFSET     0x14u
#define BCY_ZONE_VMAX_HI_OFFSET     0x18u
#define BCY_ZONE_W1_OFFSET          0x1Cu
#define BCY_ZONE_W0_OFFSET          0x20u
#define BCY_ZONE_THR_BRIGHT_OFFSET  0x24u
#define BCY_ZONE_THR_DARK_OFFSET    0x28u
#define BCY_ZONE_GATE_DELAY_OFFSET  0x2Cu
#define BCY_ZONE_COUNT_OFFSET       0x30u
#define BCY_REG_ZONE(ch, offset)    (BCY_REG_ZONE_BASE + BCY_REG_ZONE_STRIDE * (ch) + (offset))

/* TTL channel ch (0 to 63), both shadowed */
#define BCY_REG_TTL_BASE            0x2000u
#define BCY_REG_TTL_STRIDE          0x0008u
#define BCY_TTL_DELAY_OFFSET        0x00u
#define BCY_TTL_SAFE_OFFSET         0x04u
#define BCY_REG_TTL(ch, offset)     (BCY_REG_TTL_BASE + BCY_REG_TTL_STRIDE * (ch) + (offset))

/* Camera correction, the four settings shadowed */
#define BCY_REG_CAM_GAIN            0x0100u
#define BCY_REG_CAM_ERR_MAX         0x0104u
#define BCY_REG_CAM_TRIM_MAX        0x0108u
#define BCY_REG_CAM_TRIM_STEP       0x010Cu
#define BCY_REG_CAM_COUNT           0x0110u

/* Trim and target of lane l (0 to 7). A _LO read latches the _HI word. */
#define BCY_REG_CAM_LANE_BASE       0x0140u
#define BCY_REG_CAM_LANE_STRIDE     0x0010u
#define BCY_CAM_TRIM_LO_OFFSET      0x00u
#define BCY_CAM_TRIM_HI_OFFSET      0x04u
#define BCY_CAM_TARGET_LO_OFFSET    0x08u
#define BCY_CAM_TARGET_HI_OFFSET    0x0Cu
#define BCY_REG_CAM_LANE(l, offset) (BCY_REG_CAM_LANE_BASE + BCY_REG_CAM_LANE_STRIDE * (l) + (offset))

/* Target write of lane l (0 to 7), write only */
#define BCY_REG_CAM_TARGET_SET_BASE   0x01C0u
#define BCY_REG_CAM_TARGET_SET_STRIDE 0x0004u
#define BCY_REG_CAM_TARGET_SET(l)   (BCY_REG_CAM_TARGET_SET_BASE + BCY_REG_CAM_TARGET_SET_STRIDE * (l))

/* ============================================================================
 * Register fields and reset values
 * ============================================================================
 */

/* ID: block code, major and minor version */
#define BCY_ID_BLOCK_SHIFT          16
#define BCY_ID_BLOCK_MASK           0xFFFF0000u
#define BCY_ID_MAJOR_SHIFT          8
#define BCY_ID_MAJOR_MASK           0x0000FF00u
#define BCY_ID_MINOR_SHIFT          0
#define BCY_ID_MINOR_MASK           0x000000FFu
#define BCY_ID_BLOCK                0x4243u
#define BCY_ID_MAJOR                1
#define BCY_ID_MINOR                3
#define BCY_ID_VALUE                0x42430103u
#define BCY_ID_RESET                0x42430103u

/* CTRL (write only, reads zero) */
#define BCY_CTRL_RUN_SHIFT          0
#define BCY_CTRL_RUN_MASK           0x00000001u
#define BCY_CTRL_HALT_SHIFT         1
#define BCY_CTRL_HALT_MASK          0x00000002u
#define BCY_CTRL_ABORT_SHIFT        2
#define BCY_CTRL_ABORT_MASK         0x00000004u
#define BCY_CTRL_ABORT_CLEAR_SHIFT  3
#define BCY_CTRL_ABORT_CLEAR_MASK   0x00000008u
#define BCY_CTRL_COMMIT_SHIFT       4
#define BCY_CTRL_COMMIT_MASK        0x00000010u
#define BCY_CTRL_CLAMP_CLEAR_SHIFT  5
#define BCY_CTRL_CLAMP_CLEAR_MASK   0x00000020u
#define BCY_CTRL_TICK_LOAD_SHIFT    6
#define BCY_CTRL_TICK_LOAD_MASK     0x00000040u
#define BCY_CTRL_RESET              0x00000000u

/* STATUS */
#define BCY_STATUS_RUNNING_SHIFT        0
#define BCY_STATUS_RUNNING_MASK         0x00000001u
#define BCY_STATUS_HALTED_SHIFT         1
#define BCY_STATUS_HALTED_MASK          0x00000002u
#define BCY_STATUS_ABORT_SHIFT          2
#define BCY_STATUS_ABORT_MASK           0x00000004u
#define BCY_STATUS_ABORT_DONE_SHIFT     3
#define BCY_STATUS_ABORT_DONE_MASK      0x00000008u
#define BCY_STATUS_CAL_VALID_SHIFT      4
#define BCY_STATUS_CAL_VALID_MASK       0x00000010u
#define BCY_STATUS_BANK_SHIFT           5
#define BCY_STATUS_BANK_MASK            0x00000020u
#define BCY_STATUS_DMA_BUSY_SHIFT       6
#define BCY_STATUS_DMA_BUSY_MASK        0x00000040u
#define BCY_STATUS_COMMIT_PENDING_SHIFT 7
#define BCY_STATUS_COMMIT_PENDING_MASK  0x00000080u
#define BCY_STATUS_RESET                0x00000002u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE, one bit per source.
 * FAULT and RESULT are levels, and writing one to them has no effect. RESULT
 * is set while the result queue holds at least RESULT_WMARK records and is
 * not empty. DMA_DONE is set once each time the descriptor queue drains.
 */
#define BCY_IRQ_FAULT_SHIFT         0
#define BCY_IRQ_FAULT_MASK          0x00000001u
#define BCY_IRQ_RESULT_SHIFT        1
#define BCY_IRQ_RESULT_MASK         0x00000002u
#define BCY_IRQ_HALTED_SHIFT        2
#define BCY_IRQ_HALTED_MASK         0x00000004u
#define BCY_IRQ_DMA_DONE_SHIFT      3
#define BCY_IRQ_DMA_DONE_MASK       0x00000008u
#define BCY_IRQ_SWAP_SHIFT          4
#define BCY_IRQ_SWAP_MASK           0x00000010u
#define BCY_IRQ_ABORT_DONE_SHIFT    5
#define BCY_IRQ_ABORT_DONE_MASK     0x00000020u
#define BCY_IRQ_SEQ_SHIFT           6
#define BCY_IRQ_SEQ_MASK            0x00000040u
#define BCY_IRQ_ALL_MASK            0x0000007Fu
#define BCY_IRQ_STATUS_RESET        0x00000000u
#define BCY_IRQ_ENABLE_RESET        0x00000000u

/* SEQ_START and SEQ_PC */
#define BCY_SEQ_START_INDEX_SHIFT   0
#define BCY_SEQ_START_INDEX_MASK    0x00003FFFu
#define BCY_SEQ_START_RESET         0x00000000u
#define BCY_SEQ_PC_INDEX_SHIFT      0
#define BCY_SEQ_PC_INDEX_MASK       0x00003FFFu
#define BCY_SEQ_PC_RESET            0x00000000u

/* TICK_LO (a read latches tick 63:32) and TICK_HI */
#define BCY_TICK_LO_RESET           0x00000000u
#define BCY_TICK_HI_RESET           0x00000000u

/* TICK_LOAD_LO and TICK_LOAD_HI, loaded into tick 63:5 by CTRL.TICK_LOAD
 * while halted. Bits 4:0 of TICK_LOAD_LO are stored but never loaded.
 */
#define BCY_TICK_LOAD_LO_SHIFT        0
#define BCY_TICK_LOAD_LO_MASK         0xFFFFFFFFu
#define BCY_TICK_LOAD_LO_IGNORED_MASK 0x0000001Fu
#define BCY_TICK_LOAD_LO_RESET        0x00000000u
#define BCY_TICK_LOAD_HI_SHIFT        0
#define BCY_TICK_LOAD_HI_MASK         0xFFFFFFFFu
#define BCY_TICK_LOAD_HI_RESET        0x00000000u

/* DMA_ADDR_LO and DMA_ADDR_HI (host byte address, 32-byte aligned) */
#define BCY_DMA_ADDR_LO_SHIFT       0
#define BCY_DMA_ADDR_LO_MASK        0xFFFFFFE0u
#define BCY_DMA_ADDR_LO_RESET       0x00000000u
#define BCY_DMA_ADDR_HI_SHIFT       0
#define BCY_DMA_ADDR_HI_MASK        0xFFFFFFFFu
#define BCY_DMA_ADDR_HI_RESET       0x00000000u

/* DMA_LENGTH, words of 256 bits (1 to 8,192). A length of 0 reads nothing,
 * and the word address of a load counts modulo 8,192.
 */
#define BCY_DMA_LENGTH_WORDS_SHIFT  0
#define BCY_DMA_LENGTH_WORDS_MASK   0x00003FFFu
#define BCY_DMA_LENGTH_MAX          8192
#define BCY_DMA_LENGTH_RESET        0x00000000u

/* DMA_DEST. The bank is ignored for the instruction memory. */
#define BCY_DMA_DEST_TABLE_SHIFT    0
#define BCY_DMA_DEST_TABLE_MASK     0x00000007u
#define BCY_DMA_DEST_BANK_SHIFT     4
#define BCY_DMA_DEST_BANK_MASK      0x00000010u
#define BCY_DMA_DEST_FIRST_SHIFT    16
#define BCY_DMA_DEST_FIRST_MASK     0x1FFF0000u
#define BCY_DMA_DEST_RESET          0x00000000u

/* DMA_PUSH (write only): bit 0 clear pushes a load, set pushes a swap */
#define BCY_DMA_PUSH_SWAP_SHIFT     0
#define BCY_DMA_PUSH_SWAP_MASK      0x00000001u
#define BCY_DMA_PUSH_LOAD           0x00000000u
#define BCY_DMA_PUSH_SWAP           0x00000001u
#define BCY_DMA_PUSH_RESET          0x00000000u

/* DMA_STATUS. The completed and failed counts wrap modulo 256. */
#define BCY_DMA_STATUS_COUNT_SHIFT      0
#define BCY_DMA_STATUS_COUNT_MASK       0x00000007u
#define BCY_DMA_STATUS_BUSY_SHIFT       4
#define BCY_DMA_STATUS_BUSY_MASK        0x00000010u
#define BCY_DMA_STATUS_DISCARD_SHIFT    5
#define BCY_DMA_STATUS_DISCARD_MASK     0x00000020u
#define BCY_DMA_STATUS_COMPLETED_SHIFT  8
#define BCY_DMA_STATUS_COMPLETED_MASK   0x0000FF00u
#define BCY_DMA_STATUS_FAILED_SHIFT     16
#define BCY_DMA_STATUS_FAILED_MASK      0x00FF0000u
#define BCY_DMA_STATUS_RESET            0x00000000u

/* FAULT_POP (a read pops) */
#define BCY_FAULT_POP_VALID_SHIFT   31
#define BCY_FAULT_POP_VALID_MASK    0x80000000u
#define BCY_FAULT_POP_CODE_SHIFT    24
#define BCY_FAULT_POP_CODE_MASK     0x1F000000u
#define BCY_FAULT_POP_INDEX_SHIFT   16
#define BCY_FAULT_POP_INDEX_MASK    0x00FF0000u
#define BCY_FAULT_POP_FRAME_SHIFT   0
#define BCY_FAULT_POP_FRAME_MASK    0x0000FFFFu
#define BCY_FAULT_POP_RESET         0x00000000u

/* FAULT_INFO */
#define BCY_FAULT_INFO_DROPPED_SHIFT 0
#define BCY_FAULT_INFO_DROPPED_MASK  0x0000FFFFu
#define BCY_FAULT_INFO_DROPPED_MAX   65535
#define BCY_FAULT_INFO_COUNT_SHIFT   16
#define BCY_FAULT_INFO_COUNT_MASK    0x00FF0000u
#define BCY_FAULT_INFO_RESET         0x00000000u

/* RESULT_POP (a read pops) */
#define BCY_RESULT_POP_VALID_SHIFT   31
#define BCY_RESULT_POP_VALID_MASK    0x80000000u
#define BCY_RESULT_POP_SOURCE_SHIFT  29
#define BCY_RESULT_POP_SOURCE_MASK   0x20000000u
#define BCY_RESULT_POP_LANE_SHIFT    24
#define BCY_RESULT_POP_LANE_MASK     0x07000000u
#define BCY_RESULT_POP_CHANNEL_SHIFT 24
#define BCY_RESULT_POP_CHANNEL_MASK  0x1F000000u
#define BCY_RESULT_POP_RESULT_SHIFT  16
#define BCY_RESULT_POP_RESULT_MASK   0x00070000u
#define BCY_RESULT_POP_WINDOW_SHIFT  0
#define BCY_RESULT_POP_WINDOW_MASK   0x000000FFu
#define BCY_RESULT_POP_RESET         0x00000000u

/* RESULT_INFO, dropped results saturating and cleared only by reset */
#define BCY_RESULT_INFO_COUNT_SHIFT   0
#define BCY_RESULT_INFO_COUNT_MASK    0x000000FFu
#define BCY_RESULT_INFO_DROPPED_SHIFT 16
#define BCY_RESULT_INFO_DROPPED_MASK  0x00FF0000u
#define BCY_RESULT_INFO_DROPPED_MAX   255
#define BCY_RESULT_INFO_RESET         0x00000000u

/* CAM_GAIN: K in unsigned Q1.15, a write above 1.0 stores 1.0 */
#define BCY_CAM_GAIN_SHIFT          0
#define BCY_CAM_GAIN_MASK           0x0000FFFFu
#define BCY_CAM_GAIN_MAX            0x00008000u
#define BCY_CAM_GAIN_RESET          0x00000000u

/* CAM_ERR_MAX, CAM_TRIM_MAX and CAM_TRIM_STEP: unsigned Q4.28 um, widened
 * to the position format by 20 bits. CAM_TRIM_STEP stores 1 for a zero.
 */
#define BCY_CAM_LIMIT_POS_SHIFT     20
#define BCY_CAM_ERR_MAX_RESET       0x00000000u
#define BCY_CAM_TRIM_MAX_MAX        0x80000000u
#define BCY_CAM_TRIM_MAX_RESET      0x00000000u
#define BCY_CAM_TRIM_STEP_MIN       0x00000001u
#define BCY_CAM_TRIM_STEP_RESET     0x00000001u

/* CAM_COUNT: both counts saturate and are cleared only by reset */
#define BCY_CAM_COUNT_STRAY_SHIFT   0
#define BCY_CAM_COUNT_STRAY_MASK    0x0000FFFFu
#define BCY_CAM_COUNT_DROPPED_SHIFT 16
#define BCY_CAM_COUNT_DROPPED_MASK  0xFFFF0000u
#define BCY_CAM_COUNT_MAX           65535
#define BCY_CAM_COUNT_RESET         0x00000000u

/* ABORT_ENABLE (shadowed): bit n set lets fault code n start an abort */
#define BCY_ABORT_ENABLE_MASK       0xFFFFFFFFu
#define BCY_ABORT_ENABLE_BIT(code)  (1u << (code))
#define BCY_ABORT_ENABLE_RESET      0x00000000u

/* CLAMP_COUNT, clamped codes since reset, saturating and cleared only by
 * reset
 */
#define BCY_CLAMP_COUNT_SHIFT       0
#define BCY_CLAMP_COUNT_MASK        0x0000FFFFu
#define BCY_CLAMP_COUNT_MAX         65535
#define BCY_CLAMP_COUNT_RESET       0x00000000u

/* LATE_COUNT, each half saturating and cleared only by reset */
#define BCY_LATE_COUNT_CMD_SHIFT    0
#define BCY_LATE_COUNT_CMD_MASK     0x0000FFFFu
#define BCY_LATE_COUNT_TTL_SHIFT    16
#define BCY_LATE_COUNT_TTL_MASK     0xFFFF0000u
#define BCY_LATE_COUNT_MAX          65535
#define BCY_LATE_COUNT_RESET        0x00000000u

/* RESULT_WMARK, where a watermark of 0 acts as 1 */
#define BCY_RESULT_WMARK_SHIFT      0
#define BCY_RESULT_WMARK_MASK       0x000000FFu
#define BCY_RESULT_WMARK_RESET      0x00000001u

/* ACQUIRE_TIMEOUT, frames, zero disables */
#define BCY_ACQUIRE_TIMEOUT_SHIFT   0
#define BCY_ACQUIRE_TIMEOUT_MASK    0x0000FFFFu
#define BCY_ACQUIRE_TIMEOUT_RESET   0x00000000u

/* LATE_START, late lane starts since reset, saturating and cleared only by
 * reset
 */
#define BCY_LATE_START_COUNT_SHIFT  0
#define BCY_LATE_START_COUNT_MASK   0x0000FFFFu
#define BCY_LATE_START_COUNT_MAX    65535
#define BCY_LATE_START_RESET        0x00000000u

/* LATE_START_ENABLE: FAULT set posts LATE_START for every late lane start */
#define BCY_LATE_START_ENABLE_FAULT_SHIFT 0
#define BCY_LATE_START_ENABLE_FAULT_MASK  0x00000001u
#define BCY_LATE_START_ENABLE_RESET       0x00000000u

/* LANE_STATE */
#define BCY_LANE_STATE_SHIFT        0
#define BCY_LANE_STATE_MASK         0x0000000Fu
#define BCY_LANE_STATE_RESET        0x00000000u

/* CLAMP_STICKY, bit j is electrode 32i + j */
#define BCY_CLAMP_STICKY_MASK       0xFFFFFFFFu
#define BCY_CLAMP_STICKY_RESET      0x00000000u

/* Zone registers. v_max is signed Q16.48 per frame, and a v_max of zero or
 * below keeps the gate closed.
 */
#define BCY_ZONE_LANE_SHIFT         0
#define BCY_ZONE_LANE_MASK          0x00000007u
#define BCY_ZONE_W1_SHIFT           0
#define BCY_ZONE_W1_MASK            0x0000FFFFu
#define BCY_ZONE_W0_SHIFT           0
#define BCY_ZONE_W0_MASK            0x0000FFFFu
#define BCY_ZONE_THR_BRIGHT_SHIFT   0
#define BCY_ZONE_THR_BRIGHT_MASK    0x00FFFFFFu
#define BCY_ZONE_THR_DARK_SHIFT     0
#define BCY_ZONE_THR_DARK_MASK      0x00FFFFFFu
#define BCY_ZONE_GATE_DELAY_SHIFT   0
#define BCY_ZONE_GATE_DELAY_MASK    0x000000FFu
#define BCY_ZONE_COUNT_SHIFT        0
#define BCY_ZONE_COUNT_MASK         0xFFFFFFFFu
#define BCY_ZONE_RESET              0x00000000u

/* TTL registers */
#define BCY_TTL_DELAY_SHIFT         0
#define BCY_TTL_DELAY_MASK          0x0000FFFFu
#define BCY_TTL_SAFE_SHIFT          0
#define BCY_TTL_SAFE_MASK           0x00000001u
#define BCY_TTL_RESET               0x00000000u

/* ============================================================================
 * Lane states (LANE_STATE)
 * ============================================================================
 */

#define BCY_LANE_IDLE               0
#define BCY_LANE_HOLD               1
#define BCY_LANE_MOVE               2
#define BCY_LANE_APPROACH           3
#define BCY_LANE_PASS               4
#define BCY_LANE_EXIT               5
#define BCY_LANE_SPLIT              6
#define BCY_LANE_MERGE              7
#define BCY_LANE_ABORT              8

/* ============================================================================
 * Result codes (BRANCH masks and RESULT_POP)
 * ============================================================================
 */

#define BCY_RESULT_BRIGHT           2
#define BCY_RESULT_DARK             3
#define BCY_RESULT_UNDECIDED        4
#define BCY_RESULT_TIMEOUT          5
#define BCY_RESULT_ABORTED          6

/* Correction outcomes of a lane, read with RESULT_POP.SOURCE set */
#define BCY_CAM_APPLIED             2
#define BCY_CAM_CLAMPED             3
#define BCY_CAM_REJECTED            4
#define BCY_CAM_TIMEOUT             5
#define BCY_CAM_ABORTED             6
#define BCY_CAM_REFUSED             7

/* ============================================================================
 * Fault codes (FAULT_POP and ABORT_ENABLE)
 * ============================================================================
 */

#define BCY_FAULT_DMA_ERROR         1
#define BCY_FAULT_DMA_REFUSED       2
#define BCY_FAULT_SWAP_CANCELLED    3
#define BCY_FAULT_ILLEGAL_INSTR     4
#define BCY_FAULT_LATE_CMD          5
#define BCY_FAULT_RESULT_LOST       6
#define BCY_FAULT_ILLEGAL_LANE      7
#define BCY_FAULT_ARM_NO_DECISION   8
#define BCY_FAULT_ACQUIRE_TIMEOUT   9
#define BCY_FAULT_DEADLOCK          10
#define BCY_FAULT_OUTSIDE_GRID      11
#define BCY_FAULT_ENDPOINT          12
#define BCY_FAULT_WINDOW_CLAMP      13
#define BCY_FAULT_STEP_CLAMP        14
#define BCY_FAULT_UNDERRUN          15
#define BCY_FAULT_READOUT_TIMEOUT   16
#define BCY_FAULT_LATE_TTL          17
#define BCY_FAULT_LATE_START        18
#define BCY_FAULT_SHORT_SEGMENT     19
#define BCY_FAULT_CAM_REJECTED      20
#define BCY_FAULT_CAM_REFUSED       21
#define BCY_FAULT_CAM_TIMEOUT       22
#define BCY_FAULT_CAM_STRAY         23

/* Index of LATE_CMD */
#define BCY_LATE_CMD_LANE           0
#define BCY_LATE_CMD_WINDOW         1
#define BCY_LATE_CMD_TTL            2

/* ============================================================================
 * Tables (DMA_DEST.TABLE) and their word addresses
 * ============================================================================
 */

/* Codes 5 to 7 name no table, and a load with one writes nothing */
#define BCY_TABLE_IMEM              0
#define BCY_TABLE_COEF              1
#define BCY_TABLE_SEG               2
#define BCY_TABLE_DESC              3
#define BCY_TABLE_CAL               4

/* Instructions: word pc / 2, even instruction in bits 127:0 */
#define BCY_IMEM_WORDS              8192
#define BCY_IMEM_INSTRS             16384
#define BCY_IMEM_INSTRS_PER_WORD    2

/* Coefficients: word p * 512 + row / 2 per bank, even row in bits 95:0
 * and odd row in bits 191:96
 */
#define BCY_COEF_PIPE_WORDS         512
#define BCY_COEF_WORDS              8192
#define BCY_COEF_ROWS_PER_PIPE      1024
#define BCY_COEF_ROWS_PER_WORD      2
#define BCY_COEF_ROW_BITS           96

/* Trajectory segments: word = segment index, per bank */
#define BCY_SEG_WORDS               1024

/* Descriptors: word desc * 4 + w for w 0 to 3, per bank */
#define BCY_DESC_WORDS              1024
#define BCY_DESC_WORDS_PER_DESC     4
#define BCY_DESC_COUNT              256
#define BCY_DESC_BITS               1024

/* Calibration: word e per bank, in bits 255:0 */
#define BCY_CAL_WORDS               192
#define BCY_CAL_PER_WORD            1
#define BCY_CAL_BITS                256

/* ============================================================================
 * Coefficient row (96 bits)
 * ============================================================================
 */

#define BCY_COEF_A_SHIFT            0
#define BCY_COEF_A_WIDTH            24
#define BCY_COEF_B_SHIFT            24
#define BCY_COEF_B_WIDTH            24
#define BCY_COEF_C_SHIFT            48
#define BCY_COEF_C_WIDTH            24
#define BCY_COEF_D_SHIFT            72
#define BCY_COEF_D_WIDTH            24

/* ============================================================================
 * Trajectory segment word (256 bits)
 * ============================================================================
 */

#define BCY_SEG_D1_SHIFT            0
#define BCY_SEG_D1_WIDTH            64
#define BCY_SEG_D2_SHIFT            64
#define BCY_SEG_D2_WIDTH            64
#define BCY_SEG_D3_SHIFT            128
#define BCY_SEG_D3_WIDTH            64
#define BCY_SEG_STEPS_SHIFT         192
#define BCY_SEG_STEPS_WIDTH         32

/* ============================================================================
 * Primitive descriptor (1,024 bits over four words)
 * ============================================================================
 */

#define BCY_DESC_KIND_SHIFT         0
#define BCY_DESC_KIND_WIDTH         4
#define BCY_DESC_WIN_LO_SHIFT       8
#define BCY_DESC_WIN_LO_WIDTH       8
#define BCY_DESC_WIN_HI_SHIFT       16
#define BCY_DESC_WIN_HI_WIDTH       8
#define BCY_DESC_JUNCTIONS_SHIFT    24
#define BCY_DESC_JUNCTIONS_WIDTH    8
#define BCY_DESC_SEGMENTS_SHIFT     32
#define BCY_DESC_SEGMENTS_WIDTH     10
#define BCY_DESC_SHIFT_SHIFT        48
#define BCY_DESC_SHIFT_WIDTH        7
#define BCY_DESC_RECIP_SHIFT        64
#define BCY_DESC_RECIP_WIDTH        32
#define BCY_DESC_ORIGIN_SHIFT       128
#define BCY_DESC_ORIGIN_WIDTH       64
#define BCY_DESC_PITCH_SHIFT        192
#define BCY_DESC_PITCH_WIDTH        64
#define BCY_DESC_LENGTH_SHIFT       256
#define BCY_DESC_LENGTH_WIDTH       64
#define BCY_DESC_START_SHIFT        320
#define BCY_DESC_START_WIDTH        64
#define BCY_DESC_ENDPOINT_SHIFT     384
#define BCY_DESC_ENDPOINT_WIDTH     64
#define BCY_DESC_SEG_FIRST_SHIFT    448
#define BCY_DESC_SEG_FIRST_WIDTH    10
#define BCY_DESC_SEG_COUNT_SHIFT    464
#define BCY_DESC_SEG_COUNT_WIDTH    10

/* Row base of pipeline p at bit 512 + 16p */
#define BCY_DESC_ROW_BASE_SHIFT     512
#define BCY_DESC_ROW_BASE_STRIDE    16
#define BCY_DESC_ROW_BASE_WIDTH     10

/* Split partner */
#define BCY_DESC_PART_END_SHIFT     768
#define BCY_DESC_PART_END_WIDTH     64
#define BCY_DESC_PART_LO_SHIFT      832
#define BCY_DESC_PART_LO_WIDTH      8
#define BCY_DESC_PART_HI_SHIFT      840
#define BCY_DESC_PART_HI_WIDTH      8

/* Kinds */
#define BCY_KIND_LINEAR             0
#define BCY_KIND_APPROACH           1
#define BCY_KIND_PASS               2
#define BCY_KIND_EXIT               3
#define BCY_KIND_SPLIT              4
#define BCY_KIND_MERGE              5

/* ============================================================================
 * Calibration of one electrode (one 256-bit word)
 * ============================================================================
 */

/* Taps are Q6.15 signed, and f0 + f1 + f2 must equal 1 << 15 */
#define BCY_CAL_FIR_FRAC            15
#define BCY_CAL_F0_SHIFT            0
#define BCY_CAL_F0_WIDTH            21
#define BCY_CAL_F1_SHIFT            21
#define BCY_CAL_F1_WIDTH            21
#define BCY_CAL_F2_SHIFT            42
#define BCY_CAL_F2_WIDTH            21
#define BCY_CAL_GAIN_SHIFT          64
#define BCY_CAL_GAIN_WIDTH          16
#define BCY_CAL_OFFSET_SHIFT        80
#define BCY_CAL_OFFSET_WIDTH        16
#define BCY_CAL_MIN_SHIFT           96
#define BCY_CAL_MIN_WIDTH           16
#define BCY_CAL_MAX_SHIFT           112
#define BCY_CAL_MAX_WIDTH           16
#define BCY_CAL_SAFE_SHIFT          128
#define BCY_CAL_SAFE_WIDTH          16
#define BCY_CAL_STEP_SHIFT          144
#define BCY_CAL_STEP_WIDTH          12

/* Crosstalk term t (0 to 3) at TERM_SHIFT + t * TERM_STRIDE. Offset code k
   names neighbor e + k + 1 for k of 0 to 15 and e + k - 32 for k of 16 to
   31. The coefficient is signed (17 fraction bits). */
#define BCY_CAL_TERMS               4
#define BCY_CAL_TERM_SHIFT          156
#define BCY_CAL_TERM_STRIDE         21
#define BCY_CAL_TERM_OFFSET_SHIFT   0
#define BCY_CAL_TERM_OFFSET_WIDTH   5
#define BCY_CAL_TERM_COEF_SHIFT     5
#define BCY_CAL_TERM_COEF_WIDTH     16
#define BCY_CAL_COUPLE_FRAC         17
/* Rest value in whole codes, the neighbor value of an empty history */
#define BCY_CAL_REST_SHIFT          240
#define BCY_CAL_REST_WIDTH          16

/* ============================================================================
 * Instruction (128 bits)
 * ============================================================================
 */

#define BCY_INSTR_BITS              128
#define BCY_INSTR_OPCODE_SHIFT      120
#define BCY_INSTR_OPCODE_WIDTH      8
#define BCY_INSTR_A_SHIFT           112
#define BCY_INSTR_A_WIDTH           8
#define BCY_INSTR_B_SHIFT           104
#define BCY_INSTR_B_WIDTH           8
#define BCY_INSTR_C_SHIFT           96
#define BCY_INSTR_C_WIDTH           8
#define BCY_INSTR_D_SHIFT           88
#define BCY_INSTR_D_WIDTH           8
#define BCY_INSTR_E_SHIFT           80
#define BCY_INSTR_E_WIDTH           8
#define BCY_INSTR_TARGET_SHIFT      64
#define BCY_INSTR_TARGET_WIDTH      14
#define BCY_INSTR_IMM_SHIFT         0
#define BCY_INSTR_IMM_WIDTH         64

/* Operands held in the low bits of a field */
#define BCY_OPERAND_CHANNEL_MASK    0x1F
#define BCY_OPERAND_LANE_MASK       0x07
#define BCY_OPERAND_TTL_MASK        0x3F
#define BCY_OPERAND_LEVEL_MASK      0x01
#define BCY_OPERAND_LOOP_MASK       0x03
#define BCY_OPERAND_LOOP_SET_MASK   0xFFFFFFFFu
#define BCY_OPERAND_WINDOW_MASK     0xFFFFu

/* Playback rate of LANE_START, LANE_ARM, SPLIT and MERGE: imm[5:0] = r - 1 */
#define BCY_INSTR_RATE_SHIFT        0
#define BCY_INSTR_RATE_MASK         0x3Fu
#define BCY_RATE_MIN                1
#define BCY_RATE_MAX                64

/* Staging ticks added at r > 1 (interface specification, section 8.1) */
#define BCY_STAGE_JUMP_TICKS        64
#define BCY_STAGE_JUMP_TICKS_ARM    96

/* Opcodes */
#define BCY_OPCODE_NOP              0x00
#define BCY_OPCODE_DELAY            0x01
#define BCY_OPCODE_WAIT_TIME        0x02
#define BCY_OPCODE_WAIT_TRIG        0x03
#define BCY_OPCODE_WAIT_RESULT      0x04
#define BCY_OPCODE_BRANCH           0x05
#define BCY_OPCODE_JUMP             0x06
#define BCY_OPCODE_LOOP_SET         0x07
#define BCY_OPCODE_LOOP             0x08
#define BCY_OPCODE_CAM_WAIT         0x09
#define BCY_OPCODE_CAM_BRANCH       0x0A
#define BCY_OPCODE_LANE_START       0x10
#define BCY_OPCODE_LANE_ARM         0x11
#define BCY_OPCODE_LANE_RELEASE     0x12
#define BCY_OPCODE_SPLIT            0x13
#define BCY_OPCODE_MERGE            0x14
#define BCY_OPCODE_WINDOW           0x18
#define BCY_OPCODE_TTL              0x19
#define BCY_OPCODE_IRQ              0x1A
#define BCY_OPCODE_ABORT            0x1B
#define BCY_OPCODE_CAM_WINDOW       0x1C
#define BCY_OPCODE_HALT             0x1F

#endif /* BCY_ISS_REGS_H */
