// ============================================================================
// bcy_pkg.sv : shared parameters, formats and unit types
// ============================================================================

// Some format constants are used only by the testbench and the model, so
// unused parameters are waived for this package.
/* verilator lint_off UNUSEDPARAM */
package bcy_pkg;

  // ==========================================================================
  // Block sizes
  // ==========================================================================

  localparam int unsigned N_LANES = 8;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned N_PIPES = 16;
  localparam int unsigned PIPE_W = 4;
  localparam int unsigned N_SLOTS = 12;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned N_ELEC = 192;
  localparam int unsigned ELEC_W = 8;
  localparam int unsigned N_STREAMS = 12;
  localparam int unsigned N_STREAM_CH = 16;
  localparam int unsigned N_BEATS = 8;
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned N_JUNC = 8;
  localparam int unsigned N_DET = 32;
  localparam int unsigned DET_W = 5;
  localparam int unsigned N_TTL = 64;
  localparam int unsigned TTL_W = 6;
  localparam int unsigned N_LOOPS = 4;
  localparam int unsigned N_RESULT_SLOTS = 4;
  localparam int unsigned RESULT_SLOT_W = 2;

  // ==========================================================================
  // Bus widths
  // ==========================================================================

  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned REG_STRB_W = REG_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_RESP_W = 2;

  // ==========================================================================
  // Frame schedule (cycles after the sample point, phase 0)
  // ==========================================================================

  localparam int unsigned FRAME_CYCLES = 16;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned PH_SAMPLE = 0;
  localparam int unsigned PH_FANOUT = 1;
  localparam int unsigned HORNER_LAT = 12;
  // The slot tag of an evaluation leaves bcy_horner this many cycles after issue
  localparam int unsigned HTAG_LAT = 2;
  // Crosstalk mixing between the Horner result and the pre-emphasis; every
  // later event of the frame moves by this many cycles
  localparam int unsigned MIX_LAT = 5;
  localparam int unsigned POST_LAT = 9 + MIX_LAT;
  // bcy_post reads the taps and history of a slot this many cycles before
  // its mixed record reaches the input stage of its post pipeline
  localparam int unsigned HIST_LEAD = 4;

  // Cycles from the abort's rise until the first ramp frame has left bcy_post
  localparam int unsigned RAMP_AGE = N_SLOTS + HORNER_LAT + POST_LAT;
  localparam int unsigned STROBE_OFFSET = 40 + MIX_LAT;
  localparam int unsigned ISSUE_LATENCY = 12;
  localparam int unsigned DET_LATENCY = 3;
  // The timebase hands out the tick this many cycles ahead, and a tick load
  // takes effect one cycle later than that after its write
  localparam int unsigned TICK_AHEAD = 5;

  // ==========================================================================
  // Memories
  // ==========================================================================

  localparam int unsigned WORD_W = 256;
  localparam int unsigned INSTR_W = 128;
  localparam int unsigned IMEM_DEPTH = 16384;
  localparam int unsigned PC_W = 14;
  localparam int unsigned IMEM_WORDS = IMEM_DEPTH / 2;
  localparam int unsigned COEF_ROWS = 1024;
  localparam int unsigned ROW_W = 10;
  localparam int unsigned COEF_WORDS = COEF_ROWS / 2;
  localparam int unsigned SEG_DEPTH = 1024;
  localparam int unsigned SEG_W = 10;
  localparam int unsigned DESC_DEPTH = 256;
  localparam int unsigned DESC_IDX_W = 8;
  localparam int unsigned DESC_WORDS = 4;
  localparam int unsigned CAL_WORDS = N_ELEC;

  // ==========================================================================
  // Number formats
  // ==========================================================================

  localparam int unsigned POS_FRAC = 48;
  localparam int unsigned U_W = 20;
  localparam int unsigned COEF_W = 24;
  localparam int unsigned COEF_FRAC = 8;
  localparam int unsigned GUARD_BITS = 12;
  localparam int unsigned HVAL_W = 36;
  localparam int unsigned CODE_W = 16;
  localparam int unsigned DAC_DATA_W = 2 * CODE_W;
  localparam int unsigned RECIP_W = 32;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned FIR_W = 21;
  localparam int unsigned FIR_FRAC = 15;
  // Sum of the three taps, and f1 * hp1 + f2 * hp2 at full width over the
  // mixed values, which carry one bit more than h
  localparam int unsigned FIR_SUM_W = FIR_W + 2;
  localparam int unsigned HIST_TERM_W = FIR_W + HVAL_W + 2;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC = 15;
  // Crosstalk terms: four per electrode, each a neighbor offset code and a
  // coefficient; the mixed value w carries one integer bit more than h
  localparam int unsigned N_TERMS = 4;
  localparam int unsigned OFFSET_CODE_W = 5;
  localparam int unsigned COUPLE_W = 16;
  localparam int unsigned COUPLE_FRAC = 17;
  localparam int unsigned OFFSET_MAX = 16;
  localparam int unsigned WVAL_W = HVAL_W + 1;
  localparam int unsigned STEP_W = 12;
  localparam int unsigned LLR_W = 24;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned ZONE_COUNT_W = 32;
  localparam int unsigned WIN_NUM_W = 8;
  localparam int unsigned WIN_LEN_W = 16;
  localparam int unsigned GATE_DELAY_W = 8;
  localparam int unsigned TTL_DELAY_W = 16;
  // Playback rate r (1 to 64 fine steps per frame), carried as r - 1
  localparam int unsigned RATE_W = 6;
  localparam int unsigned RATE_MAX = 64;
  // Fine steps of one jump, 0 to RATE_MAX
  localparam int unsigned JUMP_W = RATE_W + 1;
  // Extra staging ticks of a command played at r > 1 (first jump staged)
  localparam int unsigned STAGE_JUMP_TICKS = 64;
  localparam int unsigned STAGE_JUMP_TICKS_ARM = 96;

  typedef logic signed [63:0] pos_t;
  typedef logic [63:0] tick_t;
  typedef logic [ZONE_COUNT_W-1:0] zone_count_t;
  typedef logic [ROW_W-1:0] knot_t;
  typedef logic [U_W-1:0] frac_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [HVAL_W-1:0] hval_t;
  typedef logic signed [WVAL_W-1:0] wval_t;
  typedef logic signed [CODE_W-1:0] code_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [ELEC_W-1:0] elec_t;
  typedef logic [PC_W-1:0] pc_t;
  typedef logic [WIN_NUM_W-1:0] win_num_t;

  // ==========================================================================
  // Frame time
  // ==========================================================================

  typedef struct packed {
    tick_t              tick;
    logic [PHASE_W-1:0] phase;
    logic sample;
    logic               fanout;
  } frame_time_t;

  // ==========================================================================
  // Table write bus
  // ==========================================================================

  typedef enum logic [2:0] {
    TBL_IMEM = 3'd0,
    TBL_COEF = 3'd1,
    TBL_SEG  = 3'd2,
    TBL_DESC = 3'd3,
    TBL_CAL  = 3'd4
  } table_e;

  localparam int unsigned TBL_ADDR_W = 13;

  typedef struct packed {
    logic                  valid;
    table_e                table_id;
    logic                  bank;
    logic [TBL_ADDR_W-1:0] addr;
    logic [WORD_W-1:0]     data;
  } tbl_wr_t;

  // One reference bit per table bank
  localparam int unsigned N_TABLE_BANKS = 2;

  // Register stages from the DMA's bus register to the deepest table memory
  // (bus output, unit entry, group copy). The DMA counts writes through them.
  localparam int unsigned TBL_WR_STAGES = 3;

  // ==========================================================================
  // Table row formats
  // ==========================================================================

  // One coefficient row, two per macro word (rows 2w and 2w+1)
  typedef struct packed {
    coef_t d;
    coef_t c;
    coef_t b;
    coef_t a;
  } coef_row_t;

  // One trajectory segment per word
  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] steps;
    pos_t        d3;
    pos_t        d2;
    pos_t        d1;
  } seg_row_t;

  // Coupling term: code k names offset k + 1 for k of 0 to 15 and k - 32
  // for k of 16 to 31
  typedef struct packed {
    logic signed [COUPLE_W-1:0] coef;
    logic [OFFSET_CODE_W-1:0]   offset;
  } couple_t;

  // Calibration of one electrode, one per word (electrode e in word e)
  typedef struct packed {
    code_t                   rest;
    couple_t [N_TERMS-1:0]   couple;
    logic [STEP_W-1:0]       step;
    code_t                   safe;
    code_t                   code_max;
    code_t                   code_min;
    code_t                   offset;
    logic [GAIN_W-1:0]       gain;
    logic                    pad;
    logic signed [FIR_W-1:0] fir2;
    logic signed [FIR_W-1:0] fir1;
    logic signed [FIR_W-1:0] fir0;
  } cal_t;

  // Each post pipeline keeps one record of a calibration field per slot and
  // bank, bank 1 above bank 0
  localparam int unsigned POST_CAL_DEPTH = 2 * N_SLOTS;
  localparam int unsigned POST_CAL_ADDR_W = $clog2(POST_CAL_DEPTH);

  function automatic logic [POST_CAL_ADDR_W-1:0] post_cal_addr(input logic bank,
                                                               input logic [SLOT_W-1:0] slot);
    return bank ? POST_CAL_ADDR_W'(slot) + POST_CAL_ADDR_W'(N_SLOTS) : POST_CAL_ADDR_W'(slot);
  endfunction

  typedef enum logic [3:0] {
    KIND_LINEAR   = 4'd0,
    KIND_APPROACH = 4'd1,
    KIND_PASS     = 4'd2,
    KIND_EXIT     = 4'd3,
    KIND_SPLIT    = 4'd4,
    KIND_MERGE    = 4'd5
  } prim_kind_e;

  // Locator grid of a primitive
  typedef struct packed {
    pos_t               origin;
    pos_t               pitch;
    pos_t               length;
    logic [RECIP_W-1:0] recip;
    logic [SHIFT_W-1:0] shift;
    knot_t              segments;
  } grid_t;

  // Primitive descriptor of four words (1,024 bits), word 0 at the low end
  typedef struct packed {
    // Word 3
    logic [175:0]             w3_reserved;
    elec_t                    part_hi;
    elec_t                    part_lo;
    pos_t                     part_end;
    // Word 2
    logic [N_PIPES-1:0][15:0] row_base;
    // Word 1
    logic [31:0]              w1_reserved;
    logic [5:0]               w1_pad;
    logic [SEG_W-1:0]         seg_count;
    logic [5:0]               w1_pad2;
    logic [SEG_W-1:0]         seg_first;
    pos_t                     endpoint;
    pos_t                     start;
    pos_t                     length;
    // Word 0
    pos_t                     pitch;
    pos_t                     origin;
    logic [31:0]              w0_reserved;
    logic [RECIP_W-1:0]       recip;
    logic [8:0]               w0_pad;
    logic [SHIFT_W-1:0]       shift;
    logic [5:0]               w0_pad2;
    knot_t                    segments;
    logic [N_JUNC-1:0]        junctions;
    elec_t                    win_hi;
    elec_t                    win_lo;
    logic [3:0]               w0_pad3;
    prim_kind_e               kind;
  } desc_t;

  // ==========================================================================
  // Instructions
  // ==========================================================================

  typedef enum logic [7:0] {
    OP_NOP          = 8'h00,
    OP_DELAY        = 8'h01,
    OP_WAIT_TIME    = 8'h02,
    OP_WAIT_TRIG    = 8'h03,
    OP_WAIT_RESULT  = 8'h04,
    OP_BRANCH       = 8'h05,
    OP_JUMP         = 8'h06,
    OP_LOOP_SET     = 8'h07,
    OP_LOOP         = 8'h08,
    OP_LANE_START   = 8'h10,
    OP_LANE_ARM     = 8'h11,
    OP_LANE_RELEASE = 8'h12,
    OP_SPLIT        = 8'h13,
    OP_MERGE        = 8'h14,
    OP_WINDOW       = 8'h18,
    OP_TTL          = 8'h19,
    OP_IRQ          = 8'h1a,
    OP_ABORT        = 8'h1b,
    OP_HALT         = 8'h1f
  } opcode_e;

  typedef struct packed {
    opcode_e     opcode;
    logic [7:0]  f_a;
    logic [7:0]  f_b;
    logic [7:0]  f_c;
    logic [7:0]  f_d;
    logic [7:0]  f_e;
    logic [1:0]  f_pad;
    pc_t         target;
    logic [63:0] imm;
  } instr_t;

  // ==========================================================================
  // Window references
  // ==========================================================================

  // A window named by a wait, branch or arm. Its holder sets seen once the
  // window has left the window buffer, and lost once a later window has
  // taken its result entry or the reference was lost at issue.
  typedef struct packed {
    logic [DET_W-1:0] channel;
    win_num_t         window;
    logic             seen;
    logic             lost;
  } win_ref_t;

  // A window leaving the window buffer, which writes its entry as pending
  typedef struct packed {
    logic             valid;
    logic [DET_W-1:0] channel;
    win_num_t         window;
  } win_mark_t;

  // Numbers are compared only for equality. The first mark on the entry
  // after the named window's own is the window four after it, so a number
  // that comes round again 256 windows later is never taken for it.
  function automatic win_ref_t follow_mark(input win_ref_t ref_in, input win_mark_t mark);
    win_ref_t ref_out;
    ref_out = ref_in;
    if (mark.valid && (mark.channel == ref_in.channel) &&
        (mark.window[RESULT_SLOT_W-1:0] == ref_in.window[RESULT_SLOT_W-1:0])) begin
      if (mark.window == ref_in.window) begin
        ref_out.seen = 1'b1;
      end else if (ref_in.seen) begin
        ref_out.lost = 1'b1;
      end
    end
    return ref_out;
  endfunction

  // ==========================================================================
  // Commands from the sequencer
  // ==========================================================================

  typedef enum logic [2:0] {
    LCMD_START   = 3'd0,
    LCMD_ARM     = 3'd1,
    LCMD_RELEASE = 3'd2,
    LCMD_SPLIT   = 3'd3,
    LCMD_MERGE   = 3'd4
  } lane_op_e;

  typedef struct packed {
    lane_op_e              op;
    lane_t                 lane;
    logic [DESC_IDX_W-1:0] desc_a;
    logic [DESC_IDX_W-1:0] desc_b;
    lane_t                 partner;
    logic [RATE_W-1:0]     rate;
    win_ref_t              arm;
    tick_t                 time_stamp;
  } lane_cmd_t;

  function automatic lane_cmd_t follow_arm(input lane_cmd_t cmd_in, input win_mark_t mark);
    lane_cmd_t cmd_out;
    cmd_out = cmd_in;
    if (cmd_in.op == LCMD_ARM) begin
      cmd_out.arm = follow_mark(cmd_in.arm, mark);
    end
    return cmd_out;
  endfunction

  typedef struct packed {
    logic [DET_W-1:0]     channel;
    win_num_t             window;
    logic [WIN_LEN_W-1:0] length;
    tick_t                time_stamp;
  } win_cmd_t;

  typedef struct packed {
    logic [TTL_W-1:0] channel;
    logic             level;
    tick_t            time_stamp;
  } ttl_evt_t;

  // ==========================================================================
  // Lane state and per-lane frame context
  // ==========================================================================

  typedef enum logic [3:0] {
    LANE_IDLE     = 4'd0,
    LANE_HOLD     = 4'd1,
    LANE_MOVE     = 4'd2,
    LANE_APPROACH = 4'd3,
    LANE_PASS     = 4'd4,
    LANE_EXIT     = 4'd5,
    LANE_SPLIT    = 4'd6,
    LANE_MERGE    = 4'd7,
    LANE_ABORT    = 4'd8
  } lane_state_e;

  // Held for a whole frame from its fan-out cycle
  typedef struct packed {
    logic                          eval;
    logic                          bank;
    elec_t                         win_lo;
    logic [ROW_W:0]                stride;
    logic [N_PIPES-1:0][ROW_W-1:0] row_base;
  } lane_ctx_t;

  typedef struct packed {
    logic  valid;
    lane_t lane;
  } owner_t;

  typedef struct packed {
    knot_t k;
    frac_t u;
    logic  outside;
  } loc_t;

  // Trajectory start of a lane
  typedef struct packed {
    logic              bank;
    pos_t              start;
    pos_t              endpoint;
    logic [SEG_W-1:0]  seg_first;
    logic [SEG_W-1:0]  seg_count;
    logic [RATE_W-1:0] rate;
  } traj_start_t;

  // Jump request to a lane's jump engine, from the segment it leaves to the
  // segment it ends in
  typedef struct packed {
    pos_t              x;
    pos_t              d1_old;
    pos_t              d2_old;
    pos_t              d3_old;
    logic [JUMP_W-1:0] steps_old;
    pos_t              d1;
    pos_t              d2;
    pos_t              d3;
    logic [JUMP_W-1:0] steps;
  } jump_job_t;

  // Position and differences after a jump
  typedef struct packed {
    pos_t x;
    pos_t dx;
    pos_t d1;
    pos_t d2;
    pos_t d3;
  } jump_result_t;

  // Only the differences of the two segments go to the jump
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic jump_job_t jump_job(input pos_t x, input seg_row_t seg_old,
                                         input logic [JUMP_W-1:0] steps_old,
                                         input seg_row_t seg_new,
                                         input logic [JUMP_W-1:0] steps);
    jump_job_t job;
    job.x         = x;
    job.d1_old    = seg_old.d1;
    job.d2_old    = seg_old.d2;
    job.d3_old    = seg_old.d3;
    job.steps_old = steps_old;
    job.d1        = seg_new.d1;
    job.d2        = seg_new.d2;
    job.d3        = seg_new.d3;
    job.steps     = steps;
    return job;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Frame datapath records
  // ==========================================================================

  // Slot of a Horner evaluation, two cycles after it is issued
  typedef struct packed {
    logic              valid;
    logic              eval;
    logic              rest;
    logic              bank;
    logic [SLOT_W-1:0] slot;
  } htag_t;

  // Horner result of one slot
  typedef struct packed {
    logic              valid;
    logic              eval;
    logic              rest;
    logic              bank;
    logic [SLOT_W-1:0] slot;
    hval_t             value;
  } hslot_t;

  // Post-processed code of one slot
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    code_t             code;
  } pslot_t;

  // ==========================================================================
  // Readout results
  // ==========================================================================

  typedef enum logic [2:0] {
    RES_NONE      = 3'd0,
    RES_PENDING   = 3'd1,
    RES_BRIGHT    = 3'd2,
    RES_DARK      = 3'd3,
    RES_UNDECIDED = 3'd4,
    RES_TIMEOUT   = 3'd5,
    RES_ABORTED   = 3'd6
  } result_e;

  typedef struct packed {
    win_num_t window;
    result_e  result;
  } result_t;

  // Result queue entry
  typedef struct packed {
    logic [DET_W-1:0] channel;
    win_num_t         window;
    result_e          result;
  } result_rec_t;

  // ==========================================================================
  // Camera correction
  // ==========================================================================

  // Measured position m in Q16.32, widened to the position format by 16 bits
  localparam int unsigned CAM_M_W = 48;
  localparam int unsigned CAM_M_SHIFT = POS_FRAC - 32;
  localparam int unsigned CAM_RESERVED_W = 4;
  localparam int unsigned CAM_REC_W = 64;
  localparam int unsigned CAM_FIFO_DEPTH = 8;
  // ERR_MAX, TRIM_MAX and TRIM_STEP registers: unsigned Q4.28, widened by 20 bits
  localparam int unsigned CAM_LIMIT_W = 32;
  localparam int unsigned CAM_LIMIT_SHIFT = POS_FRAC - 28;
  localparam logic [CAM_LIMIT_W-1:0] CAM_TRIM_MAX_CAP = 32'h8000_0000;
  localparam logic [GAIN_W-1:0] CAM_GAIN_ONE = 16'h8000;
  localparam int unsigned CAM_GAIN_FRAC = 15;
  localparam int unsigned CAM_DROP_W = 4;

  typedef struct packed {
    logic [CAM_RESERVED_W-1:0] reserved;
    logic                      found;
    lane_t                     lane;
    win_num_t                  window;
    logic signed [CAM_M_W-1:0] m;
  } cam_rec_t;

  // Correction window from the sequencer; a length of zero acts as one frame
  typedef struct packed {
    lane_t                lane;
    win_num_t             window;
    logic [WIN_LEN_W-1:0] length;
  } cam_win_t;

  // Lane result codes share the 3-bit result code with the readout, so
  // TIMEOUT and ABORTED keep the readout values
  typedef enum logic [2:0] {
    CAM_NONE     = 3'd0,
    CAM_PENDING  = 3'd1,
    CAM_APPLIED  = 3'd2,
    CAM_CLAMPED  = 3'd3,
    CAM_REJECTED = 3'd4,
    CAM_TIMEOUT  = 3'd5,
    CAM_ABORTED  = 3'd6,
    CAM_REFUSED  = 3'd7
  } cam_outcome_e;

  typedef struct packed {
    lane_t        lane;
    win_num_t     window;
    cam_outcome_e outcome;
  } cam_result_t;

  // ==========================================================================
  // Shadowed configuration
  // ==========================================================================

  typedef struct packed {
    lane_t                   lane;
    pos_t                    x_lo;
    pos_t                    x_hi;
    pos_t                    v_max;
    logic [WEIGHT_W-1:0]     w1;
    logic [WEIGHT_W-1:0]     w0;
    logic signed [LLR_W-1:0] thr_bright;
    logic signed [LLR_W-1:0] thr_dark;
    logic [GATE_DELAY_W-1:0] gate_delay;
  } zone_cfg_t;

  typedef struct packed {
    logic [TTL_DELAY_W-1:0] delay;
    logic                   safe_level;
  } ttl_cfg_t;

  // ==========================================================================
  // Faults
  // ==========================================================================

  typedef enum logic [4:0] {
    FLT_DMA_ERROR       = 5'd1,
    FLT_DMA_REFUSED     = 5'd2,
    FLT_SWAP_CANCELLED  = 5'd3,
    FLT_ILLEGAL_INSTR   = 5'd4,
    FLT_LATE_CMD        = 5'd5,
    FLT_RESULT_LOST     = 5'd6,
    FLT_ILLEGAL_LANE    = 5'd7,
    FLT_ARM_NO_DECISION = 5'd8,
    FLT_ACQUIRE_TIMEOUT = 5'd9,
    FLT_DEADLOCK        = 5'd10,
    FLT_OUTSIDE_GRID    = 5'd11,
    FLT_ENDPOINT        = 5'd12,
    FLT_WINDOW_CLAMP    = 5'd13,
    FLT_STEP_CLAMP      = 5'd14,
    FLT_UNDERRUN        = 5'd15,
    FLT_READOUT_TIMEOUT = 5'd16,
    FLT_LATE_TTL        = 5'd17,
    FLT_LATE_START      = 5'd18,
    FLT_SHORT_SEGMENT   = 5'd19,
    FLT_CAM_REJECTED    = 5'd20,
    FLT_CAM_REFUSED     = 5'd21,
    FLT_CAM_TIMEOUT     = 5'd22,
    FLT_CAM_STRAY       = 5'd23
  } fault_e;

  localparam int unsigned FAULT_INDEX_W = 8;
  localparam int unsigned FRAME_TAG_W = 16;

  typedef struct packed {
    fault_e                   code;
    logic [FAULT_INDEX_W-1:0] index;
  } fault_t;

  typedef struct packed {
    fault_e                   code;
    logic [FAULT_INDEX_W-1:0] index;
    logic [FRAME_TAG_W-1:0]   frame;
  } fault_rec_t;

  localparam int unsigned N_FAULT_SRC = 9;

  // Faults that one source may drop in a cycle because their lane and kind
  // already have the most waiting faults
  localparam int unsigned FAULT_SRC_DROP_W = $clog2(2 * N_LANES + 1);

  typedef enum int unsigned {
    FSRC_REGS     = 0,
    FSRC_SEQ      = 1,
    FSRC_JUNCTION = 2,
    FSRC_TRAJ     = 3,
    FSRC_LOCATE   = 4,
    FSRC_POST     = 5,
    FSRC_DACOUT   = 6,
    FSRC_READOUT  = 7,
    FSRC_TTL      = 8
  } fault_src_e;

  // ==========================================================================
  // Status and control fields between units
  // ==========================================================================

  // Saturating event counts
  localparam int unsigned EVENT_COUNT_W = 16;
  // Queue levels and result drops
  localparam int unsigned QUEUE_COUNT_W = 8;
  localparam int unsigned ACQ_TIMEOUT_W = 16;
  // One enable per fault code
  localparam int unsigned ABORT_ENABLE_W = 2 ** $bits(fault_e);

  // ==========================================================================
  // Identification (block code, major and minor version)
  // ==========================================================================

  localparam logic [15:0] ID_BLOCK = 16'h4243;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd3;
  localparam logic [31:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};

  // ==========================================================================
  // Register map (byte addresses)
  // ==========================================================================

  localparam int unsigned REG_ADDR_W = 16;
  localparam logic [REG_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 16'h000c;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_SEQ_START = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_SEQ_PC = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] REG_TICK_LO = 16'h001c;
  localparam logic [REG_ADDR_W-1:0] REG_TICK_HI = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_TICK_LOAD_LO = 16'h0024;
  localparam logic [REG_ADDR_W-1:0] REG_TICK_LOAD_HI = 16'h0028;
  localparam logic [REG_ADDR_W-1:0] REG_DMA_ADDR_LO = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] REG_DMA_ADDR_HI = 16'h0034;
  localparam logic [REG_ADDR_W-1:0] REG_DMA_LENGTH = 16'h0038;
  localparam logic [REG_ADDR_W-1:0] REG_DMA_DEST = 16'h003c;
  localparam logic [REG_ADDR_W-1:0] REG_DMA_PUSH = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_DMA_STATUS = 16'h0044;
  localparam logic [REG_ADDR_W-1:0] REG_FAULT_POP = 16'h0050;
  localparam logic [REG_ADDR_W-1:0] REG_FAULT_INFO = 16'h0054;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_POP = 16'h0058;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_INFO = 16'h005c;
  localparam logic [REG_ADDR_W-1:0] REG_ABORT_ENABLE = 16'h0060;
  localparam logic [REG_ADDR_W-1:0] REG_CLAMP_COUNT = 16'h0064;
  localparam logic [REG_ADDR_W-1:0] REG_LATE_COUNT = 16'h0068;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_WMARK = 16'h006c;
  localparam logic [REG_ADDR_W-1:0] REG_ACQ_TIMEOUT = 16'h0070;
  localparam logic [REG_ADDR_W-1:0] REG_LATE_START = 16'h0074;
  localparam logic [REG_ADDR_W-1:0] REG_LATE_START_ENABLE = 16'h0078;
  localparam logic [REG_ADDR_W-1:0] REG_LANE_STATE = 16'h0080;
  localparam logic [REG_ADDR_W-1:0] REG_CLAMP_STICKY = 16'h00c0;
  localparam logic [REG_ADDR_W-1:0] REG_ZONE_BASE = 16'h1000;
  localparam logic [REG_ADDR_W-1:0] REG_ZONE_COUNT = 16'h1030;
  localparam logic [REG_ADDR_W-1:0] REG_TTL_BASE = 16'h2000;

endpackage
/* verilator lint_on UNUSEDPARAM */
