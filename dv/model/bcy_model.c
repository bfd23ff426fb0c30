/* ============================================================================
 * bcy_model.c : frame-level reference model of Boracay-ISS
 * ============================================================================
 */

#include "bcy_model.h"
#include "bcy_model_cam.h"

#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ============================================================================
 * Sizes and formats
 * ============================================================================
 */

#define N_LANES        8
#define N_PIPES        16
#define N_SLOTS        12
#define N_ELEC         192
#define N_JUNC         8
#define N_DET          32
#define N_TTL          64
#define N_LOOPS        4
#define IMEM_DEPTH     16384
#define COEF_ROWS      1024
#define SEG_DEPTH      1024
#define DESC_DEPTH     256
#define CAL_WORDS      192
#define CAL_TERM_AT    156  /* term t: offset code at 156 + 21t, then coef */
#define CAL_TERM_BITS  21
#define CAL_REST_AT    240
#define N_TERMS        4    /* crosstalk terms of each electrode          */
#define COUPLE_FRAC    17
#define GUARD_BITS     12   /* Horner format bits below the code LSB      */
#define FIR_ONE        (1 << 15)
#define U_ONE          (1 << 20)
#define ISSUE_LATENCY  12
#define MIX_TICKS      5    /* crosstalk mixing after the Horner result  */
#define STROBE_TICK    (41 + MIX_TICKS) /* strobe of frame F: 16F + this */
#define SETTLE_FRAMES  2    /* frames at the endpoint after the last step */
#define LLR_MAX        ((1 << 23) - 1)
#define LLR_MIN        (-(1 << 23))

/* Frame-level timing assumptions of the model, in ticks */
#define STAGE_ASK      2    /* staging start to descriptor port request  */
#define STAGE_READY    17   /* last descriptor word to ready to start    */
#define WORDS_START    3    /* descriptor words of a start or merge,     */
#define WORDS_SPLIT    4    /* a split and an arm                        */
#define WORDS_ARM      6
#define JUMP_TICKS     64   /* staging added at r > 1, start, split, merge */
#define JUMP_TICKS_ARM 96   /* and arm                                   */
#define JUMP_SLACK     32   /* first or second segment shorter than r    */
#define RATE_MASK      0x3f /* imm[5:0] = r - 1                          */
#define ARRIVE_TICKS   1    /* sequencer issue to lane or unit queue     */
#define TTL_LEAD       5    /* TTL queue entry to the earliest due tick  */
#define POST_TICKS     3    /* interval end to its result posted         */
#define SEE_TICKS      2    /* result posted to the wait that sees it    */
#define TRIG_MIN       2    /* trigger rise to pending flag, earliest    */
#define TRIG_MAX       5    /* trigger rise to pending flag, latest      */
#define ARM_TICKS      2    /* decision to armed lane selection          */
#define RESULT_ENTRIES 4    /* result entries per channel                */
#define FAULT_TICKS    4    /* lane fault raised to queued               */
#define BRANCH_TICKS   3    /* taken branch or jump                      */
#define WAIT_SLACK     2    /* frames around a request's first wait      */
#define DROP_PHASE     11   /* tick of its frame in which a drop lands   */
#define DMA_TICKS      3    /* DMA word, bound for fault windows         */
#define DMA_ADDR_TICKS 2    /* load start to its first address offered   */
#define DMA_DONE_TICKS 5    /* last beat accepted to the load complete   */
#define DMA_SLACK      48   /* testbench host memory, bursts in flight   */
#define SCRIPT_TICKS   12   /* register operation, same bound            */
#define WRITE_SLACK    4    /* write response delay, same bound          */
#define FAULT_DEPTH    32
#define CMD_BUF_DEPTH  2    /* sequencer command buffer of each unit     */
#define CHAN_PLACES    2    /* windows held by a readout channel         */
#define CHAN_SLOTS     4
#define END_AHEAD      (STROBE_TICK + 16) /* sample point to the earliest interval end */

enum {
  KIND_LINEAR, KIND_APPROACH, KIND_PASS, KIND_EXIT, KIND_SPLIT, KIND_MERGE
};

enum {
  LANE_IDLE, LANE_HOLD, LANE_MOVE, LANE_APPROACH, LANE_PASS, LANE_EXIT,
  LANE_SPLIT, LANE_MERGE, LANE_ABORT
};

enum {
  OP_NOP = 0x00, OP_DELAY = 0x01, OP_WAIT_TIME = 0x02, OP_WAIT_TRIG = 0x03,
  OP_WAIT_RESULT = 0x04, OP_BRANCH = 0x05, OP_JUMP = 0x06,
  OP_LOOP_SET = 0x07, OP_LOOP = 0x08, OP_LANE_START = 0x10,
  OP_LANE_ARM = 0x11, OP_LANE_RELEASE = 0x12, OP_SPLIT = 0x13,
  OP_MERGE = 0x14, OP_WINDOW = 0x18, OP_TTL = 0x19, OP_IRQ = 0x1a,
  OP_ABORT = 0x1b, OP_HALT = 0x1f, OP_CAM_WAIT = 0x09,
  OP_CAM_BRANCH = 0x0a, OP_CAM_WINDOW = 0x1c
};

enum {
  LCMD_START, LCMD_ARM, LCMD_RELEASE, LCMD_SPLIT, LCMD_MERGE
};

enum {
  RES_NONE, RES_PENDING, RES_BRIGHT, RES_DARK, RES_UNDECIDED, RES_TIMEOUT,
  RES_ABORTED
};

enum {
  FLT_DMA_ERROR = 1, FLT_DMA_REFUSED, FLT_SWAP_CANCELLED, FLT_ILLEGAL_INSTR,
  FLT_LATE_CMD, FLT_RESULT_LOST, FLT_ILLEGAL_LANE, FLT_ARM_NO_DECISION,
  FLT_ACQUIRE_TIMEOUT, FLT_DEADLOCK, FLT_OUTSIDE_GRID, FLT_ENDPOINT,
  FLT_WINDOW_CLAMP, FLT_STEP_CLAMP, FLT_UNDERRUN, FLT_READOUT_TIMEOUT,
  FLT_LATE_TTL, FLT_LATE_START, FLT_SHORT_SEGMENT
};

enum {
  TBL_IMEM, TBL_COEF, TBL_SEG, TBL_DESC, TBL_CAL
};

/* Electrode in a frame, and its output flags: bit 0 evaluated, 2:1 clamp,
 * 4:3 depth, 5 bank of the record, 6 rested */
enum {
  ELEC_HELD, ELEC_EVALUATED, ELEC_RESTING
};

#define FLAG_EVALUATED 0x01
#define FLAG_RESTED    0x40

/* Sequencer command units, numbered as in the LATE_CMD index */
enum {
  UNIT_LANE, UNIT_WINDOW, UNIT_TTL, N_UNITS
};

/* Register offsets */
#define REG_CTRL          0x0004
#define REG_STATUS        0x0008
#define REG_IRQ_ENABLE    0x0010
#define REG_SEQ_START     0x0014
#define REG_TICK_LOAD_LO  0x0024
#define REG_TICK_LOAD_HI  0x0028
#define REG_DMA_ADDR_LO   0x0030
#define REG_DMA_ADDR_HI   0x0034
#define REG_DMA_LENGTH    0x0038
#define REG_DMA_DEST      0x003c
#define REG_DMA_PUSH      0x0040
#define REG_DMA_STATUS    0x0044
#define REG_ABORT_ENABLE  0x0060
#define REG_RESULT_WMARK  0x006c
#define REG_ACQ_TIMEOUT   0x0070
#define REG_LATE_START_EN 0x0078
#define REG_LANE_STATE    0x0080
#define REG_ZONE_BASE     0x1000
#define REG_TTL_BASE      0x2000

#define CTRL_RUN          0x01
#define CTRL_HALT         0x02
#define CTRL_ABORT        0x04
#define CTRL_ABORT_CLEAR  0x08
#define CTRL_COMMIT       0x10
#define CTRL_CLAMP_CLEAR  0x20
#define CTRL_TICK_LOAD    0x40

#define STATUS_ABORT      0x04
#define STATUS_ABORT_DONE 0x08
#define STATUS_BANK       0x20
#define STATUS_DMA_BUSY   0x40
#define DMA_STATUS_COUNT  0x07
#define DMA_STATUS_BUSY   0x10

/* Abort */
#define ABORT_DONE_TICK   (34 + MIX_TICKS) /* ABORT_DONE in its ramp frame */
#define NEVER             INT64_MAX

/* ============================================================================
 * Helpers
 * ============================================================================
 */

typedef __int128 i128;
typedef unsigned __int128 u128;

static char model_error[512];

static void set_error(const char *fmt, ...)
{
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(model_error, sizeof model_error, fmt, ap);
  va_end(ap);
}

/* Arithmetic shift right that floors on every compiler */
static int64_t sra64(int64_t v, int sh)
{
  if (v >= 0) {
    return v >> sh;
  }
  return -(int64_t)((((uint64_t)(-(v + 1))) >> sh) + 1);
}

static int64_t sext(uint64_t v, int width)
{
  uint64_t m = 1ull << (width - 1);
  if (width >= 64) {
    return (int64_t)v;
  }
  v &= (1ull << width) - 1;
  return (int64_t)((v ^ m) - m);
}

/* Field of a little-endian multi-word bit vector */
static uint64_t get_bits(const uint64_t *w, int lo, int width)
{
  uint64_t v = 0;
  int i;
  for (i = 0; i < width; i++) {
    int b = lo + i;
    v |= ((w[b >> 6] >> (b & 63)) & 1ull) << i;
  }
  return v;
}

static int64_t tick_frame_ceil(int64_t tick)
{
  if (tick <= 0) {
    return 0;
  }
  return (tick + 15) / 16;
}

static int64_t imax64(int64_t a, int64_t b) { return a > b ? a : b; }
static int64_t imin64(int64_t a, int64_t b) { return a < b ? a : b; }

/* ============================================================================
 * Unit functions
 * ============================================================================
 */

int bcy_model_locate(int64_t x, int64_t origin, int64_t pitch,
                     int64_t length, int64_t recip, int shift,
                     int segments, int *k, int *u)
{
  i128 dx = (i128)x - (i128)origin;
  u128 t;
  u128 q;
  i128 f;
  i128 kk;
  int64_t uu;

  if (dx < 0) {
    *k = 0;
    *u = 0;
    return 1;
  }
  if (dx > (i128)length) {
    *k = segments;
    *u = 0;
    return 1;
  }
  t = (u128)dx * (u128)(uint32_t)recip;
  q = t >> shift;
  f = (i128)((t + ((u128)1 << (shift - 21))) >> (shift - 20)) -
      (i128)(q << 20);
  if (dx >= ((i128)q + 1) * (i128)pitch) {
    kk = (i128)q + 1;
    uu = 0;
  } else {
    kk = (i128)q;
    uu = (f > U_ONE - 1) ? U_ONE - 1 : (int64_t)f;
  }
  if (kk >= segments) {
    kk = segments;
    uu = 0;
  }
  *k = (int)kk;
  *u = (int)uu;
  return 0;
}

int64_t bcy_model_horner(int a, int b, int c, int d, int u)
{
  int64_t uu = (int64_t)(uint32_t)u & (U_ONE - 1);
  int64_t t3 = sra64((int64_t)d * uu, 16);
  int64_t t2 = sra64((t3 + (int64_t)c * 16) * uu, 20);
  int64_t t1 = sra64((t2 + (int64_t)b * 16) * uu, 20);
  return t1 + (int64_t)a * 16;
}

int bcy_model_post(int64_t h, int64_t hp1, int64_t hp2, int depth,
                   int f0, int f1, int f2, int gain, int offset,
                   int code_min, int code_max, int last, int step,
                   int *clamp)
{
  int64_t p1 = depth >= 1 ? hp1 : h;
  int64_t p2 = depth >= 2 ? hp2 : p1;
  int64_t y = sra64((int64_t)f0 * h + (int64_t)f1 * p1 + (int64_t)f2 * p2,
                    15);
  int64_t z = sra64((int64_t)(uint32_t)(gain & 0xffff) * y, 15) +
              (int64_t)offset * 4096;
  int64_t r = sra64(z + 2048, 12);
  int64_t c1 = imin64(imax64(r, code_min), code_max);
  int64_t c2 = imin64(imax64(c1, (int64_t)last - step),
                      (int64_t)last + step);
  *clamp = (c1 != r) ? 1 : ((c2 != c1) ? 2 : 0);
  return (int)c2;
}

/* Offset codes 0 to 15 name +1 to +16, and 16 to 31 name -16 to -1 */
static int term_offset(int k)
{
  k &= 31;
  return k < 16 ? k + 1 : k - 32;
}

/* Exact sum of the terms of electrode elec; a term off the array adds
 * nothing */
static int64_t mix_sum(int elec, const int *offset, const int *coef,
                       const int64_t *n)
{
  int64_t sum = 0;
  int t;
  for (t = 0; t < N_TERMS; t++) {
    int j = elec + offset[t];
    if (j >= 0 && j < N_ELEC) {
      sum += (int64_t)coef[t] * n[j];
    }
  }
  return sum;
}

static double mix_double(int elec, const int *offset, const int *coef,
                         const double *n)
{
  double sum = 0.0;
  int t;
  for (t = 0; t < N_TERMS; t++) {
    int j = elec + offset[t];
    if (j >= 0 && j < N_ELEC) {
      sum += ldexp((double)coef[t], -COUPLE_FRAC) * n[j];
    }
  }
  return sum;
}

int64_t bcy_model_mix(int elec, int64_t h, const int64_t *neighbor,
                      const int *offset_code, const int *coef)
{
  int offset[N_TERMS];
  int c[N_TERMS];
  int t;
  for (t = 0; t < N_TERMS; t++) {
    offset[t] = term_offset(offset_code[t]);
    c[t] = (int)sext((uint64_t)(uint32_t)coef[t], 16);
  }
  return h + sra64(mix_sum(elec, offset, c, neighbor), COUPLE_FRAC);
}

/* ============================================================================
 * Case data
 * ============================================================================
 */

typedef struct {
  int     kind;
  int     addr;
  int     data;
  int     mask;
  int64_t value;
  int64_t time;      /* tick the model applies it at, -1 during set-up */
  int64_t late;      /* ticks the testbench may take to get there */
} reg_op_t;

typedef struct {
  int     channel;
  int64_t rise;      /* tick whose ending clock edge first samples it high */
  int64_t fall;
  int64_t rise_ps;   /* edge times from the start of tick 0 */
  int64_t fall_ps;
} pulse_t;

typedef struct {
  int     kind;
  int     win_lo;
  int     win_hi;
  int     junctions;
  int     segments;
  int     shift;
  int64_t recip;
  int64_t origin;
  int64_t pitch;
  int64_t length;
  int64_t start;
  int64_t endpoint;
  int     seg_first;
  int     seg_count;
  int     row_base[N_PIPES];
  int64_t part_end;
  int     part_lo;
  int     part_hi;
} desc_t;

typedef struct {
  int f0;
  int f1;
  int f2;
  int gain;
  int offset;
  int code_min;
  int code_max;
  int safe;
  int step;
  int term_offset[N_TERMS]; /* neighbor offset d, -16 to 16 */
  int term_coef[N_TERMS];
  int rest;
} cal_t;

typedef struct {
  int    f0;
  int    f1;
  int    f2;
  int    gain;
  int    offset;
  double p1;
  double p2;
} pole_rec_t;

typedef struct {
  int32_t a;
  int32_t b;
  int32_t c;
  int32_t d;
} coef_t;

typedef struct {
  int64_t  d1;
  int64_t  d2;
  int64_t  d3;
  uint32_t n;
} seg_t;

/* Trajectory registers between frames */
typedef struct {
  int64_t x;
  int64_t d1;
  int64_t d2;
  int64_t d3;
  int     seg_index;        /* next segment to load */
  int     segs_left;        /* segments not loaded yet */
  int64_t steps_left;       /* in the loaded segment */
  int     ahead;            /* segments a frame may enter */
  int     staged;           /* frames left whose segments staging reads */
} traj_t;

typedef struct {
  int     lane;
  int64_t x_lo;
  int64_t x_hi;
  int64_t v_max;
  int     w1;
  int     w0;
  int     thr_bright;
  int     thr_dark;
  int     gate_delay;
} zone_t;

typedef struct {
  int delay;
  int safe;
} ttl_cfg_t;

typedef struct {
  int     channel;
  int     window;
  int64_t number;    /* window number counted from reset, unbounded */
  int     result;
  int64_t tick_lo;
  int64_t tick_hi;
} result_rec_t;

typedef struct {
  int     channel;
  int     level;
  int64_t tick_lo;
  int64_t tick_hi;
} ttl_edge_t;

typedef struct {
  int     code;
  int     index;
  int64_t frame_lo;
  int64_t frame_hi;
  int64_t shift;     /* the block's frame number minus the model's */
  int64_t order;
} fault_rec_t;

/* Lane command as it leaves the sequencer */
typedef struct {
  int     op;
  int     desc_a;
  int     desc_b;
  int     partner;
  int     arm_channel;
  int64_t arm_window;
  int     arm_marked;
  int     rate;
  int64_t ts_lo;
  int64_t ts_hi;
  int64_t arrive;
  int64_t arrive_hi;
} lane_cmd_t;

/* Command in the sequencer's buffer of its unit */
typedef struct {
  int        target;        /* lane, detector channel or TTL channel */
  lane_cmd_t lane_cmd;
  int64_t    number;
  int        length;
  int        level;
  int64_t    ts_lo;
  int64_t    ts_hi;
  int64_t    issued_lo;
  int64_t    issued_hi;
  int        sent;          /* handed to its unit, still in the buffer */
  int64_t    leave_lo;      /* until its leave tick */
  int64_t    leave_hi;
} cmd_buf_t;

typedef struct {
  int       valid;
  lane_cmd_t cmd;
  int       bank;
  desc_t    cand[2];
  int       ncand;
  int64_t   ready_tick;     /* request ready for arbitration */
  int64_t   ready_hi;       /* latest tick it may be ready */
  int64_t   start_tick;     /* first jump staged, ready to start */
  int       requesting;
  int64_t   age_frame;
  int64_t   wait_frames;
  int       granted;
  int       deadlock_reported;
  uint64_t  req_elec[3];
  int       req_junc;
  int       arm_choice;     /* -1 waiting, 0 or 1 chosen candidate */
  int64_t   arm_ready_tick;
} staged_t;

typedef struct {
  int       state;
  lane_cmd_t queue[4];
  int       qcount;
  staged_t  staged;
  int       reserved_by;    /* split partner or merge donor, -1 free */
  int64_t   reserved_until; /* frame after which a split reservation ends */
  int64_t   reserved_end;   /* boundary that ended the last reservation */
  int64_t   take_from;      /* first tick of the next take after a drop */
  int64_t   ask_by;         /* and its latest port request */
  int64_t   ask_floor;      /* earliest port request of the next one */

  /* playing primitive */
  int       playing;
  desc_t    desc;
  int       bank;
  int64_t   f_start;
  int64_t   frames_total;   /* frames that take steps, S */
  int       rate;
  int       short_reported;
  traj_t    next;           /* registers after this frame's jump */
  int       seg_index;
  int       segs_left;
  int64_t   seg_steps_left;
  int       seg_ahead;
  int       seg_staged;
  int       last_kind;
  int       has_primitive;
  int       outside_reported;
  int       split_partner;
  int       bank_current;   /* no swap applied since staging */
  int64_t   left_frame;     /* sample point of the last start or release */

  /* position registers */
  int64_t   x;
  int64_t   d1;
  int64_t   d2;
  int64_t   d3;
  int64_t   vel;
  int64_t   frame_x;        /* position and velocity of the current frame */
  int64_t   frame_vel;
  int       loc_k;
  int       loc_u;
  int       loc_outside;

  int64_t   start_frames[4096];
  int64_t   start_late[4096]; /* latest frame the block may start it in */
  int       n_starts;
} lane_t;

/* Window of a readout channel, from the tick it leaves the sequencer until
 * it neither holds a place nor stays open */
typedef struct {
  int64_t number;
  int     length;
  int64_t ts_lo;
  int64_t ts_hi;
  int64_t leave_lo;
  int64_t leave_hi;
  int     checked;         /* late check done */
  int     held;            /* holds one of the channel's places */
  int     opened;
  int64_t f_open;
  int64_t f_last;          /* last open frame, latest and earliest */
  int64_t f_last_lo;
  int     place;           /* channel place it holds, 0 or 1 */
  int     gate_delay;
  int64_t llr;
  int     any_open;
  int     decided;
  int64_t f_decided;
  int64_t post_lo;         /* ticks in which the result is posted */
  int64_t post_hi;
  int64_t end_tick;        /* end of the interval it decided on */
  int     post_moved;
  int     timed_out;       /* holds its place until READOUT_TIMEOUT leaves */
} win_t;

/* READOUT_TIMEOUT of one window, from its post to its acceptance */
typedef struct {
  int     channel;
  int64_t number;
  int64_t post;
  int64_t accept;          /* latest acceptance in post order */
  int64_t end;             /* latest acceptance, the end of its busy stretch */
  int64_t used;            /* end that a waiting window was given, or -1 */
  int     fault;           /* index of its fault record */
} ro_fault_t;

typedef struct {
  win_t   win[CHAN_SLOTS];  /* issue order */
  int     n;
  int64_t prev_end;         /* end tick of the channel's last interval */
  int     deferred;         /* room waited for a READOUT_TIMEOUT's end */
  int64_t release_lo;       /* earliest tick of the place that room found */
} chan_t;

/* A pulse that ZONE_COUNT counts. A pulse of the interval in progress at an
 * early decision counts only when it is seen before the result is posted,
 * and the block fixes that tick within post_lo to post_hi, so such a pulse
 * carries its window. */
typedef struct {
  int     channel;
  int64_t seen;
  int64_t window;          /* -1 when counted for certain */
  int64_t post_lo;
  int64_t post_hi;
} counted_t;

typedef struct {
  int64_t window;
  int     state;
  int64_t tick_lo;          /* decision known from this tick (lo/hi) */
  int64_t tick_hi;
} rentry_t;

typedef struct {
  int     level;
  int64_t tick;
  int64_t width;
} ttl_evt_t;

/* One abort from its request to its clear. STATUS.ABORT is clear from a
 * tick between end_lo and end_hi, the lanes are IDLE from the tick after,
 * and first_cmd holds the tick in which each lane next takes a command. */
typedef struct {
  int64_t req;
  int64_t req_margin;
  int64_t start;
  int64_t done;
  int64_t end_lo;
  int64_t end_hi;
  int64_t first_cmd[N_LANES];
} abort_rec_t;

typedef struct {
  int64_t addr;
  int     length;
  int     table;
  int     bank;
  int     first;
  int     swap;
  int64_t push_lo;   /* earliest and latest tick of the push */
  int64_t push_hi;
  int     push_op;   /* script line of the push */
} dma_desc_t;

/* ============================================================================
 * Model state
 * ============================================================================
 */

typedef struct {
  /* case */
  char      name[128];
  char      dir[1024];
  int64_t   host_base;
  int64_t   run_ticks;
  int64_t   frames;
  char      param_key[32][32];
  int64_t   param_val[32];
  int       n_params;
  uint64_t (*host)[4];
  int64_t   host_words;
  reg_op_t *regs;
  int       n_regs;
  pulse_t  *pulses;
  int       n_pulses;
  pole_rec_t *poles;
  int       n_poles;

  /* tables */
  uint64_t  imem[IMEM_DEPTH][2];
  coef_t    coef[2][N_PIPES][COEF_ROWS];
  seg_t     seg[2][SEG_DEPTH];
  uint64_t  desc_raw[2][DESC_DEPTH][16];
  cal_t     cal[2][N_ELEC];
  uint64_t  cal_loaded[2][3];
  int       loose_taps;      /* case loads taps that need not sum to one */
  int       bank;
  int       cal_valid;
  int       sample_bank;     /* bank before the swap of this sample point */
  int64_t   sample_tick;

  /* registers */
  int64_t   dma_addr;
  int       dma_length;
  int       dma_dest;
  dma_desc_t dma_q[64];
  int       dma_count;
  int       dma_discard;
  int64_t   dma_err_addr;    /* host byte address answered with an error */
  int64_t   write_lo;        /* earliest and latest tick of the write */
  int64_t   write_hi;        /* being applied */
  int       write_exact;     /* performed in write_lo, timed by the script */
  int       imem_pending;    /* instruction loads that hold off CTRL.RUN */
  int       imem_push_op;    /* script line that pushed the latest one */
  int       dma_err_used;
  int64_t   dma_free_lo;     /* earliest and latest completion of the */
  int64_t   dma_free_hi;     /* descriptors that have left the queue  */
  int64_t   swap_lo;         /* sample points between which the latest */
  int64_t   swap_hi;         /* swap may have been applied             */
  int       swap_counted;    /* ambiguity of that swap already counted */
  int       seq_start;
  int       acq_timeout;
  zone_t    zone_sh[N_DET];
  zone_t    zone[N_DET];
  ttl_cfg_t ttl_sh[N_TTL];
  ttl_cfg_t ttl[N_TTL];
  uint32_t  abort_en_sh;
  uint32_t  abort_en;
  int       commit_pending;
  int       next_reg;

  /* sequencer */
  int       seq_running;
  uint64_t  tick_load;
  int64_t   tick_offset;     /* block's tick minus the model's tick */
  int       load_pending;
  int64_t   load_cycle;      /* cycle that shows the loaded tick */
  uint64_t  load_value;
  int       pc;
  int64_t   exec_t;
  int64_t   exec_slack;      /* exec_t may be this many ticks later */
  int64_t   cursor_lo;
  int64_t   cursor_hi;
  uint32_t  loops[N_LOOPS];
  int64_t   win_num[N_DET];    /* latest issued since reset, unbounded */
  int       win_issued[N_DET]; /* since CTRL.RUN, up to RESULT_ENTRIES */
  int       trig_next;
  int64_t   trig_pending_lo;
  int       trig_pending;
  cmd_buf_t cmd_buf[N_UNITS][CMD_BUF_DEPTH];
  int       cmd_buf_n[N_UNITS];
  int64_t   cmd_buf_leave[N_UNITS];
  int64_t   cmd_buf_leave_hi[N_UNITS];

  /* lanes and ownership */
  lane_t    lane[N_LANES];
  int       elec_owner[N_ELEC];
  int       junc_owner[N_JUNC];

  /* datapath */
  int       last[N_ELEC];
  int64_t   hp1[N_ELEC];     /* latest previous mixed value w */
  int64_t   hp2[N_ELEC];
  double    hp1_d[N_ELEC];   /* and the same on the double path */
  double    hp2_d[N_ELEC];
  int64_t   hl[N_ELEC];      /* last Horner value, kept over rests */
  double    hl_d[N_ELEC];
  int       depth[N_ELEC];   /* previous values present, 0 to 2 */
  int       sticky[N_ELEC];
  int       rec_bank[N_ELEC]; /* bank whose record shaped the last code */
  int64_t   clamp_wait[N_ELEC]; /* last frame its clamp fault may wait */
  int       clamp_count;
  int64_t   clear_frame;     /* frame of the last CTRL.CLAMP_CLEAR */
  int       late_cmds;
  int       late_ttls;
  int       late_starts;
  int       late_start_fault;
  int       short_last;      /* lane of the latest SHORT_SEGMENT */

  /* descriptor read port */
  int64_t   port_free;       /* tick of the next word it can read */
  int64_t   port_ask;        /* last request served, for the order check */
  int       port_lane;

  /* first tick of a load that waits on a bank reference, 0 for none */
  int64_t   load_begin[2];

  /* readout */
  chan_t    chan[N_DET];
  rentry_t  rfile[N_DET][4];
  counted_t *counted;
  int       n_counted;
  int       cap_counted;

  /* TTL */
  int       ttl_level[N_TTL];
  ttl_evt_t ttl_q[N_TTL][64];
  int       ttl_qn[N_TTL];
  int64_t   ttl_last_apply[N_TTL];
  int64_t   ttl_free[N_TTL];   /* tick the queue last freed an entry */
  int64_t   evt_order;

  /* abort */
  int       abort_req;
  int64_t   abort_req_tick;
  int       abort_req_exact; /* requested by a write timed to the cycle */
  int       aborted;
  int64_t   abort_frame;
  int       abort_done;
  int64_t   abort_done_tick;
  abort_rec_t *aborts;
  int       n_aborts;
  int       cap_aborts;

  /* outputs */
  int16_t  *out_code;
  double   *out_value;
  int64_t  *out_pos;         /* per frame and lane */
  int64_t  *out_vel;
  double   *line_plan;
  uint8_t  *out_flags;
  int8_t   *out_term_offset; /* per frame, electrode and term */
  int16_t  *out_term_coef;
  uint8_t  *out_active;
  result_rec_t *results;
  int       n_results;
  int       cap_results;
  ttl_edge_t *edges;
  int       n_edges;
  int       cap_edges;
  fault_rec_t *faults;
  int       n_faults;
  int       cap_faults;
  int64_t   fault_order;
  int       ambiguous;
  int       cam_bank;
  int       start_ranges;    /* starts whose frame is known only as a range */
  int       warnings;
  int64_t   cur_frame;

  /* readout fault source */
  ro_fault_t *ro_faults;     /* by post tick */
  int       n_ro_faults;
  int       cap_ro_faults;
  int64_t   readout_done;    /* last frame that readout_frame has run */
} model_t;

static model_t *M;

static void warn(const char *fmt, ...)
{
  va_list ap;
  M->warnings++;
  if (M->warnings > 20) {
    return;
  }
  va_start(ap, fmt);
  fprintf(stderr, "bcy_model: ");
  vfprintf(stderr, fmt, ap);
  fprintf(stderr, "\n");
  va_end(ap);
}

static void *grow(void *p, int *cap, int n, size_t size)
{
  if (n < *cap) {
    return p;
  }
  *cap = *cap ? *cap * 2 : 256;
  return realloc(p, (size_t)*cap * size);
}

static void post_fault(int code, int index, int64_t frame_lo,
                       int64_t frame_hi)
{
  fault_rec_t *f;
  M->faults = (fault_rec_t *)grow(M->faults, &M->cap_faults, M->n_faults,
                                 sizeof *f);
  f = &M->faults[M->n_faults++];
  f->code = code;
  f->index = index & 0xff;
  f->frame_lo = frame_lo;
  f->frame_hi = frame_hi;
  f->shift = M->tick_offset / 16;
  f->order = M->fault_order++;
  if (code == FLT_UNDERRUN || (M->abort_en >> code) & 1u) {
    if (!M->abort_req && !M->aborted) {
      M->abort_req = 1;
      M->abort_req_tick = frame_lo * 16 + 15;
    }
  }
}

static void post_result(int channel, int64_t window, int result,
                        int64_t tick_lo, int64_t tick_hi)
{
  result_rec_t *r;
  M->results = (result_rec_t *)grow(M->results, &M->cap_results,
                                   M->n_results, sizeof *r);
  r = &M->results[M->n_results++];
  r->channel = channel;
  r->window = (int)(window & 0xff);
  r->number = window;
  r->result = result;
  r->tick_lo = tick_lo;
  r->tick_hi = tick_hi;
}

static void post_edge(int channel, int level, int64_t lo, int64_t hi)
{
  ttl_edge_t *e;
  M->edges = (ttl_edge_t *)grow(M->edges, &M->cap_edges, M->n_edges,
                               sizeof *e);
  e = &M->edges[M->n_edges++];
  e->channel = channel;
  e->level = level;
  e->tick_lo = lo;
  e->tick_hi = hi;
}

/* ============================================================================
 * Case files
 * ============================================================================
 */

static FILE *open_case_file(const char *name)
{
  char path[1200];
  snprintf(path, sizeof path, "%s/%s", M->dir, name);
  return fopen(path, "r");
}

static int hexval(int c)
{
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  return -1;
}

static int read_case_txt(void)
{
  FILE *fp = open_case_file("case.txt");
  char line[512];
  char key[128];
  char val[128];
  if (!fp) {
    set_error("cannot open %s/case.txt", M->dir);
    return -1;
  }
  while (fgets(line, sizeof line, fp)) {
    if (line[0] == '#' || sscanf(line, "%127s %127s", key, val) != 2) {
      continue;
    }
    if (!strcmp(key, "name")) {
      snprintf(M->name, sizeof M->name, "%s", val);
    } else if (!strcmp(key, "host_base")) {
      M->host_base = (int64_t)strtoull(val, NULL, 16);
    } else if (!strcmp(key, "run_ticks")) {
      M->run_ticks = strtoll(val, NULL, 10);
    } else if (!strcmp(key, "frames")) {
      M->frames = strtoll(val, NULL, 10);
    }
    if (M->n_params == 32) {
      set_error("case.txt holds more than 32 keys");
      fclose(fp);
      return -1;
    }
    snprintf(M->param_key[M->n_params], 32, "%.31s", key);
    M->param_val[M->n_params++] = strtoll(val, NULL, 0);
  }
  fclose(fp);
  if (M->frames <= 0) {
    set_error("case.txt gives no frame count");
    return -1;
  }
  M->loose_taps = bcy_model_param("loose_taps") > 0;
  return 0;
}

static int read_host(void)
{
  FILE *fp = open_case_file("host.hex");
  char line[256];
  int64_t cap = 0;
  if (!fp) {
    set_error("cannot open %s/host.hex", M->dir);
    return -1;
  }
  while (fgets(line, sizeof line, fp)) {
    uint64_t w[4] = {0, 0, 0, 0};
    int n = 0;
    int i;
    for (i = 0; line[i] && n < 64; i++) {
      int h = hexval(line[i]);
      if (h < 0) {
        continue;
      }
      {
        int bit = (63 - n) * 4;
        w[bit >> 6] |= (uint64_t)h << (bit & 63);
      }
      n++;
    }
    if (n == 0) {
      continue;
    }
    if (n != 64) {
      set_error("host.hex: short line %lld", (long long)M->host_words);
      fclose(fp);
      return -1;
    }
    if (M->host_words == cap) {
      cap = cap ? cap * 2 : 4096;
      M->host = (uint64_t(*)[4])realloc(M->host,
                                         (size_t)cap * sizeof *M->host);
    }
    memcpy(M->host[M->host_words++], w, sizeof w);
  }
  fclose(fp);
  return 0;
}

static int read_regs(void)
{
  FILE *fp = open_case_file("regs.txt");
  char line[256];
  int cap = 0;
  int64_t time = -1;
  int64_t since = 0;
  if (!fp) {
    set_error("cannot open %s/regs.txt", M->dir);
    return -1;
  }
  while (fgets(line, sizeof line, fp)) {
    char op;
    unsigned a = 0, b = 0, c = 0;
    long long v = 0;
    reg_op_t r;
    char *hash = strchr(line, '#');
    if (hash) {
      *hash = 0;
    }
    if (sscanf(line, " %c", &op) != 1) {
      continue;
    }
    memset(&r, 0, sizeof r);
    switch (op) {
      case 'W':
        if (sscanf(line, " W %x %x", &a, &b) != 2) goto bad;
        r.kind = BCY_OP_WRITE;
        r.addr = (int)a;
        r.data = (int)b;
        break;
      case 'R':
      case 'P':
        if (sscanf(line + 1, " %x %x %x", &a, &b, &c) != 3) goto bad;
        r.kind = op == 'R' ? BCY_OP_READ : BCY_OP_POLL;
        r.addr = (int)a;
        r.mask = (int)b;
        r.data = (int)c;
        break;
      case 'L':
        if (sscanf(line, " L %lld %x %x", &v, &a, &b) != 3) goto bad;
        r.kind = BCY_OP_LOAD_END;
        r.value = v;
        r.addr = (int)a;
        r.data = (int)b;
        break;
      case 'B':
        if (sscanf(line + 1, " %x %x %x %llx", &a, &b, &c,
                   (unsigned long long *)&v) != 4) goto bad;
        r.kind = BCY_OP_RANGE;
        r.addr = (int)a;
        r.mask = (int)b;
        r.data = (int)c;
        r.value = v;
        break;
      case 'D':
        if (sscanf(line, " D %lld", &v) != 1) goto bad;
        r.kind = BCY_OP_BEAT_AT;
        r.value = v;
        break;
      case 'I':
        if (sscanf(line, " I %lld", &v) != 1) goto bad;
        r.kind = BCY_OP_IDLE;
        r.value = v;
        break;
      case 'Q':
        r.kind = BCY_OP_POP_RESULTS;
        break;
      case 'T':
        if (sscanf(line, " T %lld", &v) != 1) goto bad;
        r.kind = BCY_OP_TIME;
        r.value = v;
        time = v;
        since = -1;
        break;
      case 'X':
        if (sscanf(line, " X %lld %x %x", &v, &a, &b) != 3) goto bad;
        r.kind = BCY_OP_WRITE_AT;
        r.value = v;
        r.addr = (int)a;
        r.data = (int)b;
        time = v;
        since = 0;
        break;
      case 'Y':
        if (sscanf(line, " Y %lld %x %x", &v, &a, &b) != 3) goto bad;
        r.kind = BCY_OP_READ_AT;
        r.value = v;
        r.addr = (int)a;
        r.mask = (int)b;
        time = v;
        since = 0;
        break;
      default:
        goto bad;
    }
    r.time = time;
    r.late = SCRIPT_TICKS * since++;
    M->regs = (reg_op_t *)grow(M->regs, &cap, M->n_regs, sizeof r);
    M->regs[M->n_regs++] = r;
  }
  fclose(fp);
  return 0;
bad:
  set_error("regs.txt: cannot parse '%s'", line);
  fclose(fp);
  return -1;
}

/* Each line is "channel rise_ps fall_ps", edge times from the start of tick
 * 0. A rising edge inside tick n is first sampled high by the clock edge that
 * ends tick n. The case keeps rising edges edge_margin_ps away from every
 * clock edge, because the specification leaves the sampling edge of a closer
 * one open. A pulse that breaks this cannot be placed and fails the case. */
static int read_pulses(void)
{
  FILE *fp = open_case_file("pulses.txt");
  char line[256];
  int cap = 0;
  int64_t period = bcy_model_param("clock_ps");
  int64_t margin = bcy_model_param("edge_margin_ps");
  if (!fp) {
    return 0;
  }
  if (period <= 0 || margin < 0 || 2 * margin >= period) {
    set_error("case.txt gives no usable clock_ps and edge_margin_ps");
    fclose(fp);
    return -1;
  }
  while (fgets(line, sizeof line, fp)) {
    int ch;
    long long r, f;
    char extra;
    pulse_t *p;
    int64_t phase;
    if (line[0] == '#' || line[0] == '\n') {
      continue;
    }
    if (sscanf(line, "%d %lld %lld %c", &ch, &r, &f, &extra) != 3 ||
        ch < 0 || ch > BCY_MODEL_TRIGGER || r < 0 || f <= r) {
      set_error("pulses.txt: cannot parse '%s'", line);
      fclose(fp);
      return -1;
    }
    phase = r % period;
    if (phase < margin || phase > period - margin) {
      set_error("pulses.txt: rising edge at %lld ps is within %lld ps of a "
                "clock edge", r, (long long)margin);
      fclose(fp);
      return -1;
    }
    M->pulses = (pulse_t *)grow(M->pulses, &cap, M->n_pulses,
                                sizeof(pulse_t));
    p = &M->pulses[M->n_pulses++];
    p->channel = ch;
    p->rise_ps = r;
    p->fall_ps = f;
    p->rise = r / period;
    p->fall = f / period;
  }
  fclose(fp);
  return 0;
}

/* Planned electrode voltage behind the line filter, one little-endian double
 * per electrode and frame, written by the generator for cases that ask for
 * the line check. NaN marks a sample that is not compared. */
static int read_line_plan(void)
{
  FILE *fp;
  size_t n = (size_t)M->frames * N_ELEC;
  if (bcy_model_param("line_check") <= 0) {
    return 0;
  }
  fp = open_case_file("line.bin");
  if (!fp) {
    set_error("line_check is set and %s/line.bin is missing", M->dir);
    return -1;
  }
  M->line_plan = (double *)malloc(n * sizeof(double));
  if (!M->line_plan || fread(M->line_plan, sizeof(double), n, fp) != n ||
      fgetc(fp) != EOF) {
    set_error("line.bin does not hold %lld frames", (long long)M->frames);
    fclose(fp);
    return -1;
  }
  fclose(fp);
  return 0;
}

/* Board poles of the calibration words, "host_word p1 p2" per line. The
 * testbench's line filter takes the poles of the record in play, which it
 * names by its taps, gain and offset. Each listed record must have the
 * taps of its poles: f0 and f2 rounded, f1 making the sum one. */
static int read_poles(void)
{
  FILE *fp = open_case_file("poles.txt");
  char line[256];
  int cap = 0;
  if (!fp) {
    set_error("cannot open %s/poles.txt", M->dir);
    return -1;
  }
  while (fgets(line, sizeof line, fp)) {
    long long word;
    double p1;
    double p2;
    pole_rec_t *r;
    const uint64_t *w;
    double f0;
    double f2;
    if (line[0] == '#' || line[0] == '\n') {
      continue;
    }
    if (sscanf(line, "%lld %lf %lf", &word, &p1, &p2) != 3 || word < 0 ||
        word >= M->host_words || !(p1 >= 0.0 && p1 < 1.0) ||
        !(p2 >= 0.0 && p2 < 1.0)) {
      set_error("poles.txt: cannot use '%s'", line);
      fclose(fp);
      return -1;
    }
    M->poles = (pole_rec_t *)grow(M->poles, &cap, M->n_poles, sizeof *r);
    r = &M->poles[M->n_poles++];
    w = M->host[word];
    r->f0 = (int)sext(get_bits(w, 0, 21), 21);
    r->f1 = (int)sext(get_bits(w, 21, 21), 21);
    r->f2 = (int)sext(get_bits(w, 42, 21), 21);
    r->gain = (int)get_bits(w, 64, 16);
    r->offset = (int)sext(get_bits(w, 80, 16), 16);
    r->p1 = p1;
    r->p2 = p2;
    f0 = FIR_ONE / ((1.0 - p1) * (1.0 - p2));
    f2 = FIR_ONE * p1 * p2 / ((1.0 - p1) * (1.0 - p2));
    if (fabs(r->f0 - f0) > 0.5 + 1e-6 || fabs(r->f2 - f2) > 0.5 + 1e-6 ||
        (r->f0 + r->f1 + r->f2 != FIR_ONE && !M->loose_taps)) {
      set_error("host word %lld: taps %d, %d and %d are not those of poles "
                "%g and %g", word, r->f0, r->f1, r->f2, p1, p2);
      fclose(fp);
      return -1;
    }
  }
  fclose(fp);
  return 0;
}

/* ============================================================================
 * Tables and DMA
 * ============================================================================
 */

static void decode_desc(const uint64_t *w, desc_t *d)
{
  int p;
  d->kind = (int)get_bits(w, 0, 4);
  d->win_lo = (int)get_bits(w, 8, 8);
  d->win_hi = (int)get_bits(w, 16, 8);
  d->junctions = (int)get_bits(w, 24, 8);
  d->segments = (int)get_bits(w, 32, 10);
  d->shift = (int)get_bits(w, 48, 7);
  d->recip = (int64_t)get_bits(w, 64, 32);
  d->origin = (int64_t)get_bits(w, 128, 64);
  d->pitch = (int64_t)get_bits(w, 192, 64);
  d->length = (int64_t)get_bits(w, 256, 64);
  d->start = (int64_t)get_bits(w, 320, 64);
  d->endpoint = (int64_t)get_bits(w, 384, 64);
  d->seg_first = (int)get_bits(w, 448, 10);
  d->seg_count = (int)get_bits(w, 464, 10);
  for (p = 0; p < N_PIPES; p++) {
    d->row_base[p] = (int)get_bits(w, 512 + 16 * p, 10);
  }
  d->part_end = (int64_t)get_bits(w, 768, 64);
  d->part_lo = (int)get_bits(w, 832, 8);
  d->part_hi = (int)get_bits(w, 840, 8);
}

static void get_desc(int bank, int index, desc_t *d)
{
  decode_desc(M->desc_raw[bank][index & (DESC_DEPTH - 1)], d);
}

static void write_table(int table, int bank, int addr, const uint64_t *w)
{
  int i;
  switch (table) {
    case TBL_IMEM:
      if (addr < IMEM_DEPTH / 2) {
        M->imem[2 * addr][0] = w[0];
        M->imem[2 * addr][1] = w[1];
        M->imem[2 * addr + 1][0] = w[2];
        M->imem[2 * addr + 1][1] = w[3];
      }
      break;
    case TBL_COEF: {
      int p = (addr >> 9) & 15;
      int row = (addr & 511) * 2;
      for (i = 0; i < 2; i++) {
        coef_t *c = &M->coef[bank][p][row + i];
        c->a = (int32_t)sext(get_bits(w, 96 * i + 0, 24), 24);
        c->b = (int32_t)sext(get_bits(w, 96 * i + 24, 24), 24);
        c->c = (int32_t)sext(get_bits(w, 96 * i + 48, 24), 24);
        c->d = (int32_t)sext(get_bits(w, 96 * i + 72, 24), 24);
      }
      break;
    }
    case TBL_SEG:
      if (addr < SEG_DEPTH) {
        seg_t *s = &M->seg[bank][addr];
        s->d1 = (int64_t)w[0];
        s->d2 = (int64_t)w[1];
        s->d3 = (int64_t)w[2];
        s->n = (uint32_t)w[3];
      }
      break;
    case TBL_DESC:
      if (addr < DESC_DEPTH * 4) {
        memcpy(&M->desc_raw[bank][addr >> 2][(addr & 3) * 4], w,
               4 * sizeof(uint64_t));
      }
      break;
    case TBL_CAL:
      if (addr < CAL_WORDS) {
        cal_t *c = &M->cal[bank][addr];
        c->f0 = (int)sext(get_bits(w, 0, 21), 21);
        c->f1 = (int)sext(get_bits(w, 21, 21), 21);
        c->f2 = (int)sext(get_bits(w, 42, 21), 21);
        c->gain = (int)get_bits(w, 64, 16);
        c->offset = (int)sext(get_bits(w, 80, 16), 16);
        c->code_min = (int)sext(get_bits(w, 96, 16), 16);
        c->code_max = (int)sext(get_bits(w, 112, 16), 16);
        c->safe = (int)sext(get_bits(w, 128, 16), 16);
        c->step = (int)get_bits(w, 144, 12);
        for (i = 0; i < N_TERMS; i++) {
          c->term_offset[i] = term_offset(
              (int)get_bits(w, CAL_TERM_AT + CAL_TERM_BITS * i, 5));
          c->term_coef[i] = (int)sext(
              get_bits(w, CAL_TERM_AT + CAL_TERM_BITS * i + 5, 16), 16);
        }
        c->rest = (int)sext(get_bits(w, CAL_REST_AT, 16), 16);
        M->cal_loaded[bank][addr >> 6] |= 1ull << (addr & 63);

        /* Taps that do not sum to one void the waveform bound, so a case
           must say when it loads them on purpose. */
        if (c->f0 + c->f1 + c->f2 != FIR_ONE && !M->loose_taps &&
            !model_error[0]) {
          set_error("calibration word %d of bank %d has taps %d, %d and %d, "
                    "which do not sum to %d", addr, bank, c->f0, c->f1,
                    c->f2, FIR_ONE);
        }
      }
      break;
    default:
      break;
  }
}

static int bank_referenced(int bank)
{
  int l;
  for (l = 0; l < N_LANES; l++) {
    lane_t *ln = &M->lane[l];
    if (ln->staged.valid && ln->staged.bank == bank &&
        ln->staged.cmd.op != LCMD_RELEASE) {
      return 1;
    }
    if ((ln->playing || cam_correcting(l, 0)) && ln->bank == bank) {
      return 1;
    }
  }
  return 0;
}

static int cal_complete(int bank)
{
  return M->cal_loaded[bank][0] == ~0ull && M->cal_loaded[bank][1] == ~0ull &&
         M->cal_loaded[bank][2] == ~0ull;
}

/* ----------------------------------------------------------------------------
 * Completion bounds from the script
 * ----------------------------------------------------------------------------
 */

/* Latest tick in which the testbench performs script line j, or -1 when
 * the script does not bound it: a set-up line, or one behind a poll, an
 * idle, a load end or a result pop of its group. */
static int64_t script_latest(int j)
{
  int k;
  if (M->regs[j].time < 0) {
    return -1;
  }
  for (k = j - 1; k >= 0; k--) {
    int kind = M->regs[k].kind;
    if (kind == BCY_OP_TIME || kind == BCY_OP_WRITE_AT ||
        kind == BCY_OP_READ_AT) {
      break;
    }
    if (kind != BCY_OP_WRITE && kind != BCY_OP_READ && kind != BCY_OP_RANGE) {
      return -1;
    }
  }
  return M->regs[j].time + 2 + M->regs[j].late;
}

/* Latest tick by which every descriptor pushed up to script line push has
 * left the queue, from the first later R line that expects the queue empty
 * (DMA_STATUS count 0 or STATUS.DMA_BUSY clear), or NEVER. The expected
 * value is the generator's and the testbench compares the block's with it,
 * so a block that keeps a descriptor longer fails that line. */
static int64_t script_empty_by(int push)
{
  int j;
  for (j = push + 1; j < M->n_regs; j++) {
    const reg_op_t *r = &M->regs[j];
    int64_t at;
    if (r->kind != BCY_OP_READ) {
      continue;
    }
    if (!(r->addr == REG_DMA_STATUS &&
          (r->mask & DMA_STATUS_COUNT) == DMA_STATUS_COUNT &&
          (r->data & DMA_STATUS_COUNT) == 0) &&
        !(r->addr == REG_STATUS && (r->mask & STATUS_DMA_BUSY) &&
          !(r->data & STATUS_DMA_BUSY))) {
      continue;
    }
    at = script_latest(j);
    if (at >= 0) {
      return at + 1;
    }
  }
  return NEVER;
}

static int swap_push(const reg_op_t *r)
{
  return (r->kind == BCY_OP_WRITE || r->kind == BCY_OP_WRITE_AT ||
          r->kind == BCY_OP_LOAD_END) &&
         r->addr == REG_DMA_PUSH && (r->data & 1);
}

/* Latest sample point of the swap pushed at script line push that makes
 * bank playing, from the first later R line that expects STATUS.BANK to
 * show it, or NEVER. Only a line made a frame after the latest sample
 * point of the swap before (after) counts, because before that swap the
 * bank read the same, and the search ends at the next swap's push. */
static int64_t script_swap_by(int push, int bank, int64_t after)
{
  int j;
  for (j = push + 1; j < M->n_regs; j++) {
    const reg_op_t *r = &M->regs[j];
    int64_t at;
    if (swap_push(r)) {
      break;
    }
    if (r->kind != BCY_OP_READ || r->addr != REG_STATUS ||
        !(r->mask & STATUS_BANK) ||
        !!(r->data & STATUS_BANK) != bank || r->time < after + 16) {
      continue;
    }
    at = script_latest(j);
    if (at >= 0) {
      return 16 * ((at + 1) / 16);
    }
  }
  return NEVER;
}

/* Tick of the D line that places the last beat of the load pushed at
 * script line push, or -1. The line belongs to the last load pushed
 * before it. */
static int64_t script_beat_at(int push)
{
  int j;
  for (j = push + 1; j < M->n_regs; j++) {
    const reg_op_t *r = &M->regs[j];
    if (r->kind == BCY_OP_BEAT_AT) {
      return r->value;
    }
    if (r->kind == BCY_OP_LOAD_END ||
        (r->kind == BCY_OP_WRITE && r->addr == REG_DMA_PUSH &&
         !(r->data & 1))) {
      return -1;
    }
  }
  return -1;
}

/* Completion window of a load of words words that starts between start_lo
 * and start_hi. Its first address leaves two ticks after the start, its
 * first beat is accepted a tick after that at the earliest and the rest one
 * a tick, and the load completes 5 ticks after its last beat. The latest
 * completion is the bound of the testbench's host memory. */
static void load_done(int64_t start_lo, int64_t start_hi, int64_t words,
                      int push)
{
  int64_t beat = script_beat_at(push);

  /* A last beat placed by the script must come after the host memory's
     bound on the beats before it, so that it is the one that ends the
     load */
  if (beat >= 0 && words > 0) {
    int64_t before = start_hi + DMA_ADDR_TICKS + DMA_SLACK +
                     DMA_TICKS * (words - 1);
    if (beat <= before) {
      set_error("the last beat of the load at script line %d is placed in "
                "tick %lld, not after tick %lld", push, (long long)beat,
                (long long)before);
    }
    M->dma_free_lo = beat + DMA_DONE_TICKS;
    M->dma_free_hi = beat + DMA_DONE_TICKS;
    return;
  }
  if (words == 0) {
    M->dma_free_lo = start_lo;
    M->dma_free_hi = start_hi;
  } else {
    M->dma_free_lo = start_lo + DMA_ADDR_TICKS + words + DMA_DONE_TICKS;
    M->dma_free_hi = start_hi + DMA_ADDR_TICKS + DMA_SLACK +
                     DMA_TICKS * words + DMA_DONE_TICKS;
  }
  M->dma_free_hi = imax64(M->dma_free_lo,
                          imin64(M->dma_free_hi, script_empty_by(push)));
}

/* The swap applied last may have come at a later sample point, up to
 * swap_hi, so anything that reads the bank before then is counted once. */
static int swap_unsure(int64_t tick)
{
  return !M->swap_counted && tick >= M->swap_lo && tick < M->swap_hi;
}

static void swap_ambiguous(void)
{
  M->ambiguous++;
  M->swap_counted = 1;
}

/* Runs the DMA queue head as far as it can go. A load writes its words at
 * once but holds the queue until its completion window, and a swap waits for
 * the first sample point after the earliest completion of every earlier
 * descriptor (or the set-up). Fault windows grow with the words the DMA has
 * to move before reaching the descriptor. */
static void dma_service(int64_t frame, int setup, int sample)
{
  int64_t words = 0;
  while (M->dma_count > 0) {
    dma_desc_t *d = &M->dma_q[0];
    int64_t tick = 16 * frame;
    int64_t start_lo = imax64(d->push_lo, M->dma_free_lo);
    int64_t start_hi = imax64(d->push_hi, M->dma_free_hi);
    int64_t flo = setup ? 0 : frame;
    int64_t from = imax64(frame, d->push_hi / 16);
    int64_t fhi = setup ? M->frames
                        : from + 2 + (words * DMA_TICKS + 15) / 16;
    if (d->swap) {
      if (!setup && !sample) {
        return;
      }
      if (M->dma_discard) {
        post_fault(FLT_SWAP_CANCELLED, 0, flo, fhi);
        M->dma_discard = 0;
      } else {
        if (!setup && tick <= M->dma_free_lo) {
          return;
        }
        if (bank_referenced(M->bank ^ 1)) {
          return;
        }
        M->bank ^= 1;
        if (cal_complete(M->bank)) {
          M->cal_valid = 1;
        }
        if (!setup) {
          int64_t after = M->swap_hi;
          int64_t by = imin64(script_empty_by(d->push_op),
                              script_swap_by(d->push_op, M->bank, after));
          M->swap_lo = tick;
          M->swap_hi = M->dma_free_hi < tick ? tick
                                             : 16 * (M->dma_free_hi / 16 + 1);
          M->swap_hi = imax64(tick, imin64(M->swap_hi, 16 * (by / 16)));
          M->swap_counted = 0;

          /* a swap behind it may follow at the same sample point */
          M->dma_free_lo = M->swap_lo - 1;
          M->dma_free_hi = M->swap_hi - 1;
        }
      }
    } else if (M->dma_discard) {
      /* dropped until the next swap */
    } else if (d->table != TBL_IMEM && d->bank == M->bank) {
      post_fault(FLT_DMA_REFUSED, d->table, flo, fhi);
      M->dma_discard = 1;
    } else if (d->table == TBL_IMEM && M->seq_running) {
      post_fault(FLT_DMA_REFUSED, d->table, flo, fhi);
      M->dma_discard = 1;
    } else {
      int i;
      if (d->table != TBL_IMEM && bank_referenced(d->bank)) {
        return;
      }
      if (d->table != TBL_IMEM && !setup &&
          16 * frame < M->load_begin[d->bank]) {
        return;
      }
      if (d->table != TBL_IMEM) {
        start_lo = imax64(start_lo, M->load_begin[d->bank]);
        start_hi = imax64(start_hi, M->load_begin[d->bank]);
      }
      for (i = 0; i < d->length; i++) {
        int64_t off = (d->addr - M->host_base) / 32 + i;
        static const uint64_t zero[4] = {0, 0, 0, 0};
        const uint64_t *w = zero;
        words++;
        if (!M->dma_err_used && M->dma_err_addr >= 0 &&
            d->addr + 32 * (int64_t)i == M->dma_err_addr) {
          /* the error beat ends the load, later beats are dropped */
          M->dma_err_used = 1;
          fhi = setup ? M->frames
                      : from + 2 + (words * DMA_TICKS + 15) / 16;
          post_fault(FLT_DMA_ERROR, d->table, flo, fhi);
          M->dma_discard = 1;
          i++;
          break;
        }
        if (off >= 0 && off < M->host_words) {
          w = M->host[off];
        } else {
          warn("DMA reads outside the host image at word %lld",
               (long long)off);
        }
        write_table(d->table, d->bank, d->first + i, w);
      }
      if (!setup) {
        load_done(start_lo, start_hi, i, d->push_op);
      }
    }
    memmove(&M->dma_q[0], &M->dma_q[1],
            (size_t)(M->dma_count - 1) * sizeof(dma_desc_t));
    M->dma_count--;
  }
}

/* ============================================================================
 * Registers
 * ============================================================================
 */

static void seq_run(int64_t tick);
static void abort_clear(void);

/* ----------------------------------------------------------------------------
 * Tick load
 * ----------------------------------------------------------------------------
 *
 * The model keeps its own tick and holds every timestamp and due tick in
 * it. A load replaces tick bits 63:5 in its load cycle while bits 4:0 keep
 * counting, so the block's stamps, which do not change, move against the
 * model's tick by the change of offset.
 */

#define LOAD_TICKS     7    /* write performed to its load cycle         */

static void ttl_advance(int64_t limit);

static void stamps_shift(int64_t *lo, int64_t *hi, int64_t by)
{
  *lo -= by;
  *hi -= by;
}

static void tick_load(int64_t cycle)
{
  uint64_t now = (uint64_t)cycle + (uint64_t)M->tick_offset;
  uint64_t next = (M->load_value & ~31ull) | (now & 31ull);
  int64_t by = (int64_t)(next - now);
  int unit;
  int i;
  int l;
  int ch;

  M->tick_offset += by;
  for (unit = 0; unit < N_UNITS; unit++) {
    for (i = 0; i < M->cmd_buf_n[unit]; i++) {
      cmd_buf_t *b = &M->cmd_buf[unit][i];
      stamps_shift(&b->ts_lo, &b->ts_hi, by);
      stamps_shift(&b->lane_cmd.ts_lo, &b->lane_cmd.ts_hi, by);
    }
  }
  for (l = 0; l < N_LANES; l++) {
    lane_t *ln = &M->lane[l];
    for (i = 0; i < ln->qcount; i++) {
      stamps_shift(&ln->queue[i].ts_lo, &ln->queue[i].ts_hi, by);
    }
    if (ln->staged.valid) {
      stamps_shift(&ln->staged.cmd.ts_lo, &ln->staged.cmd.ts_hi, by);
    }
  }
  for (ch = 0; ch < N_DET; ch++) {
    chan_t *c = &M->chan[ch];
    for (i = 0; i < c->n; i++) {
      if (!c->win[i].opened) {
        stamps_shift(&c->win[i].ts_lo, &c->win[i].ts_hi, by);
      }
    }
  }

  /* a due tick the new count has passed applies in the load cycle */
  for (ch = 0; ch < N_TTL; ch++) {
    for (i = 0; i < M->ttl_qn[ch]; i++) {
      M->ttl_q[ch][i].tick = imax64(M->ttl_q[ch][i].tick - by, cycle);
    }
    M->ttl_last_apply[ch] -= by;
  }
}

/* Applies a load whose cycle is at or before limit, once the events of the
 * old count before it have been applied */
static void tick_load_due(int64_t limit)
{
  if (M->load_pending && M->load_cycle <= limit) {
    ttl_advance(M->load_cycle);
    M->load_pending = 0;
    tick_load(M->load_cycle);
  }
}

/* The model does not time the DMA, so a RUN written while an instruction
 * load is queued is only judged when the testbench holds that load's last
 * beat for a later L or D line. Any other such RUN fails the case. */
static int imem_load_held(void)
{
  int j;
  for (j = M->imem_push_op + 1; j < M->n_regs; j++) {
    const reg_op_t *r = &M->regs[j];
    if (r->kind == BCY_OP_LOAD_END || r->kind == BCY_OP_BEAT_AT) {
      return 1;
    }
    if (r->kind == BCY_OP_WRITE && r->addr == REG_DMA_PUSH &&
        !(r->data & 1)) {
      return 0;
    }
  }
  return 0;
}

static void zone_write(int ch, int off, uint32_t v)
{
  zone_t *z = &M->zone_sh[ch];
  uint64_t lo;
  switch (off) {
    case 0x00: z->lane = v & 7; break;
    case 0x04: lo = (uint64_t)v; z->x_lo = (int64_t)(((uint64_t)z->x_lo & ~0xffffffffull) | lo); break;
    case 0x08: z->x_lo = (int64_t)(((uint64_t)z->x_lo & 0xffffffffull) | ((uint64_t)v << 32)); break;
    case 0x0c: lo = (uint64_t)v; z->x_hi = (int64_t)(((uint64_t)z->x_hi & ~0xffffffffull) | lo); break;
    case 0x10: z->x_hi = (int64_t)(((uint64_t)z->x_hi & 0xffffffffull) | ((uint64_t)v << 32)); break;
    case 0x14: lo = (uint64_t)v; z->v_max = (int64_t)(((uint64_t)z->v_max & ~0xffffffffull) | lo); break;
    case 0x18: z->v_max = (int64_t)(((uint64_t)z->v_max & 0xffffffffull) | ((uint64_t)v << 32)); break;
    case 0x1c: z->w1 = (int)(v & 0xffff); break;
    case 0x20: z->w0 = (int)(v & 0xffff); break;
    case 0x24: z->thr_bright = (int)sext(v, 24); break;
    case 0x28: z->thr_dark = (int)sext(v, 24); break;
    case 0x2c: z->gate_delay = (int)(v & 0xff); break;
    default: break;
  }
}

static void reg_write(int addr, uint32_t v, int64_t tick, int setup)
{
  int64_t frame = setup ? 0 : tick / 16;
  if (cam_reg_write(addr, v, setup ? 0 : tick)) {
    /* a target write applies at the first sample point after it is
       performed, which the script may not pin down */
    if (!setup && cam_target_write(addr) && tick / 16 != M->write_hi / 16) {
      M->ambiguous++;
    }
    return;
  }
  if (addr >= REG_ZONE_BASE && addr < REG_ZONE_BASE + 64 * N_DET) {
    zone_write((addr - REG_ZONE_BASE) / 64, (addr - REG_ZONE_BASE) % 64, v);
    return;
  }
  if (addr >= REG_TTL_BASE && addr < REG_TTL_BASE + 8 * N_TTL) {
    int ch = (addr - REG_TTL_BASE) / 8;
    if ((addr & 7) == 0) {
      M->ttl_sh[ch].delay = (int)(v & 0xffff);
    } else if ((addr & 7) == 4) {
      M->ttl_sh[ch].safe = (int)(v & 1);
    }
    return;
  }
  switch (addr) {
    case REG_CTRL:
      if (v & CTRL_COMMIT) {
        M->commit_pending = 1;
      }
      /* A bit whose clamp fault may still wait inside the block is kept,
       * as if every such fault still waits. The testbench reads back the
       * bits that a clear in that stretch did clear, because the order in
       * which the block posts clamp faults is not specified. */
      if (v & CTRL_CLAMP_CLEAR) {
        int e;
        for (e = 0; e < N_ELEC; e++) {
          if (M->clamp_wait[e] < frame) {
            M->sticky[e] = 0;
          }
        }
        M->clear_frame = frame;
      }
      if ((v & CTRL_ABORT) && !M->aborted && !M->abort_req) {
        M->abort_req = 1;
        M->abort_req_tick = tick;
        M->abort_req_exact = M->write_exact;
      }
      if ((v & CTRL_ABORT_CLEAR) && M->aborted && M->abort_done &&
          tick + 1 >= M->abort_done_tick) {
        abort_clear();
      }
      if ((v & CTRL_HALT) && M->seq_running) {
        M->seq_running = 0;
      }
      if (v & CTRL_TICK_LOAD) {
        if (!M->seq_running) {
          if (M->load_pending) {
            warn("tick load at %lld before the last one took effect",
                 (long long)tick);
          }
          M->load_pending = 1;
          M->load_cycle = tick + LOAD_TICKS;
          M->load_value = M->tick_load;
        }
      } else if ((v & CTRL_RUN) && !M->seq_running && !M->aborted) {
        if (M->imem_pending == 0) {
          seq_run(tick);
        } else if (!imem_load_held()) {
          set_error("regs.txt line %d: CTRL.RUN while a load into the "
                    "instruction memory may have left the queue",
                    M->next_reg + 1);
        }
      }
      break;
    case REG_TICK_LOAD_LO:
      M->tick_load = (M->tick_load & ~0xffffffffull) | v;
      break;
    case REG_TICK_LOAD_HI:
      M->tick_load = (M->tick_load & 0xffffffffull) | ((uint64_t)v << 32);
      break;
    case REG_SEQ_START:
      M->seq_start = (int)(v & (IMEM_DEPTH - 1));
      break;
    case REG_DMA_ADDR_LO:
      M->dma_addr = (int64_t)(((uint64_t)M->dma_addr & ~0xffffffffull) |
                              (v & ~0x1fu));
      break;
    case REG_DMA_ADDR_HI:
      M->dma_addr = (int64_t)(((uint64_t)M->dma_addr & 0xffffffffull) |
                              ((uint64_t)v << 32));
      break;
    case REG_DMA_LENGTH:
      M->dma_length = (int)(v & 0x3fff);
      break;
    case REG_DMA_DEST:
      M->dma_dest = (int)v;
      break;
    case REG_DMA_PUSH:
      if (M->dma_count < 64) {
        dma_desc_t *d = &M->dma_q[M->dma_count++];
        d->swap = (int)(v & 1);
        d->addr = M->dma_addr;
        d->length = M->dma_length;
        d->table = M->dma_dest & 7;
        d->bank = (M->dma_dest >> 4) & 1;
        d->first = (M->dma_dest >> 16) & 0x1fff;
        d->push_lo = M->write_exact ? M->write_lo : M->write_lo + 2;
        d->push_hi = M->write_hi;
        d->push_op = M->next_reg;
        if (!d->swap && d->table == TBL_IMEM) {
          M->imem_pending++;
          M->imem_push_op = M->next_reg;
        }
      }
      dma_service(frame, setup, 0);
      break;
    case REG_ABORT_ENABLE:
      M->abort_en_sh = v;
      break;
    case REG_ACQ_TIMEOUT:
      M->acq_timeout = (int)(v & 0xffff);
      break;
    case REG_LATE_START_EN:
      M->late_start_fault = (int)(v & 1);
      break;
    default:
      break;
  }
}

/* Applies every script operation whose time has come */
static void script_advance(int64_t tick, int setup)
{
  while (M->next_reg < M->n_regs) {
    reg_op_t *r = &M->regs[M->next_reg];
    if (setup ? r->time >= 0 : r->time >= tick) {
      return;
    }
    if (r->kind == BCY_OP_WRITE || r->kind == BCY_OP_LOAD_END) {
      /* an L line performed after the load's completion tick finds
         every instruction load gone */
      if (r->kind == BCY_OP_LOAD_END && r->value >= 1) {
        M->imem_pending = 0;
      }
      M->write_lo = imax64(r->time, 0);
      M->write_hi = imax64(r->time, 0) + 2 + r->late;
      M->write_exact = 0;
      reg_write(r->addr, (uint32_t)r->data,
                setup ? 0 : imax64(r->time, 0) + 2, setup);
    } else if (r->kind == BCY_OP_WRITE_AT) {
      M->write_lo = r->time;
      M->write_hi = r->time;
      M->write_exact = 1;
      reg_write(r->addr, (uint32_t)r->data, r->time, 0);
    } else if (r->kind == BCY_OP_POLL &&
               ((r->addr == REG_DMA_STATUS &&
                 (r->mask & DMA_STATUS_COUNT) == DMA_STATUS_COUNT &&
                 (r->data & DMA_STATUS_COUNT) == 0) ||
                (r->addr == REG_STATUS && (r->mask & STATUS_DMA_BUSY) &&
                 !(r->data & STATUS_DMA_BUSY)))) {
      M->imem_pending = 0;
    }
    M->next_reg++;
  }
}

/* ============================================================================
 * Sequencer
 * ============================================================================
 */

static void seq_run(int64_t tick)
{
  int ch;
  if (M->load_pending) {
    warn("CTRL.RUN at %lld before the tick load took effect", (long long)tick);
  }
  M->seq_running = 1;
  M->pc = M->seq_start;
  M->exec_t = tick + 1;
  M->exec_slack = 0;
  M->cursor_lo = tick + 1 + ISSUE_LATENCY;
  M->cursor_hi = tick + 1 + ISSUE_LATENCY;
  memset(M->loops, 0, sizeof M->loops);

  /* Window numbers run on from reset. Only the count of windows issued in
   * this run restarts, so a window held over a halt is never named by the
   * new run. */
  for (ch = 0; ch < N_DET; ch++) {
    M->win_issued[ch] = 0;
  }
  cam_run();
}

static int instr_field(int pc, int lo, int width)
{
  return (int)get_bits(M->imem[pc & (IMEM_DEPTH - 1)], lo, width);
}

static uint64_t instr_imm(int pc)
{
  return M->imem[pc & (IMEM_DEPTH - 1)][0];
}

static void lane_push(int l, const lane_cmd_t *c);
static int chan_room(int ch, int64_t now, int64_t *lo, int64_t *hi);
static void chan_push(int ch, const cmd_buf_t *b);
static void ttl_push(int ch, int level, int64_t ts, int64_t ts_hi,
                     int64_t queued);

/* A command is checked for lateness in the tick it leaves the sequencer */
static void late_check(int unit, int64_t leave_lo, int64_t leave_hi,
                       int64_t ts_lo, int64_t ts_hi)
{
  if (leave_lo > ts_hi) {
    post_fault(FLT_LATE_CMD, unit, leave_lo / 16, leave_hi / 16 + 1);
    M->late_cmds++;
  } else if (leave_hi > ts_lo) {
    M->ambiguous++;
  }
}

/* ----------------------------------------------------------------------------
 * Command buffers
 * ----------------------------------------------------------------------------
 */

/* Ticks from which the target has room for one more command, or 0 while
 * the model cannot tell yet. A lane with nothing staged takes its queue
 * head at once, so that entry does not count against the queue's two. */
static int unit_room(int unit, int target, int64_t now, int64_t *lo,
                     int64_t *hi)
{
  lane_t *ln;
  int taken;
  *lo = now;
  *hi = now;
  switch (unit) {
    case UNIT_LANE:
      ln = &M->lane[target];
      taken = !ln->staged.valid && ln->qcount > 0 && !M->aborted;
      return ln->qcount - taken < 2;
    case UNIT_WINDOW:
      return chan_room(target, now, lo, hi);
    default:
      *lo = imax64(now, M->ttl_free[target] + 1);
      *hi = *lo;
      return M->ttl_qn[target] < 4;
  }
}

/* Windows are checked for lateness by the channel, because the tick they
 * leave at can still lie ahead of the model and an abort before it drops
 * them unchecked. */
static void unit_deliver(int unit, const cmd_buf_t *b)
{
  lane_cmd_t c;
  switch (unit) {
    case UNIT_LANE:
      late_check(unit, b->leave_lo, b->leave_hi, b->ts_lo, b->ts_hi);
      c = b->lane_cmd;
      c.arrive = b->leave_lo;
      c.arrive_hi = b->leave_hi;
      lane_push(b->target, &c);
      break;
    case UNIT_WINDOW:
      chan_push(b->target, b);
      break;
    default:
      late_check(unit, b->leave_lo, b->leave_hi, b->ts_lo, b->ts_hi);
      ttl_push(b->target, b->level, b->ts_lo, b->ts_hi, b->leave_lo);
      break;
  }
}

/* Hands the buffered commands of a unit to their targets in issue order,
 * each once its target has room and the one ahead of it has left.
 * Returns the number handed over. */
static int cmd_buf_send(int unit, int64_t now)
{
  int i;
  int sent = 0;
  for (i = 0; i < M->cmd_buf_n[unit]; i++) {
    cmd_buf_t *b = &M->cmd_buf[unit][i];
    int64_t lo;
    int64_t hi;
    if (b->sent) {
      continue;
    }
    if (!unit_room(unit, b->target, now, &lo, &hi)) {
      break;
    }
    b->leave_lo = imax64(imax64(lo, b->issued_lo + ARRIVE_TICKS),
                         M->cmd_buf_leave[unit]);
    b->leave_hi = imax64(imax64(hi, b->issued_hi + ARRIVE_TICKS),
                         M->cmd_buf_leave_hi[unit]);
    if (b->leave_lo > b->issued_lo + ARRIVE_TICKS) {
      b->leave_hi += ARRIVE_TICKS;
    }
    b->sent = 1;
    M->cmd_buf_leave[unit] = b->leave_lo;
    M->cmd_buf_leave_hi[unit] = b->leave_hi;
    unit_deliver(unit, b);
    sent++;
  }
  return sent;
}

static void cmd_buf_pop(int unit)
{
  memmove(&M->cmd_buf[unit][0], &M->cmd_buf[unit][1],
          (size_t)(CMD_BUF_DEPTH - 1) * sizeof(cmd_buf_t));
  M->cmd_buf_n[unit]--;
}

/* Moves the earliest and latest execution ticks forward */
static void exec_wait_range(int64_t lo, int64_t hi)
{
  int64_t top = imax64(M->exec_t + M->exec_slack, hi);
  M->exec_t = imax64(M->exec_t, lo);
  M->exec_slack = top - M->exec_t;
}

/* Issues a command into its unit's buffer. A command stays in the buffer
 * through its leave tick, and an instruction that finds two there issues
 * in the tick after the head leaves. Returns 0 while that tick is not
 * before limit or not yet known, and the sequencer then retries. */
static int seq_issue(int unit, cmd_buf_t *b, int64_t limit)
{
  while (M->cmd_buf_n[unit] > 0 && M->cmd_buf[unit][0].sent) {
    cmd_buf_t *head = &M->cmd_buf[unit][0];
    if (M->cmd_buf_n[unit] >= CMD_BUF_DEPTH) {
      if (head->leave_lo + 1 >= limit) {
        return 0;
      }
      exec_wait_range(head->leave_lo + 1, head->leave_hi + 1);
    } else if (head->leave_lo >= M->exec_t) {
      break;
    }
    cmd_buf_pop(unit);
  }
  if (M->cmd_buf_n[unit] >= CMD_BUF_DEPTH) {
    return 0;
  }
  b->issued_lo = M->exec_t;
  b->issued_hi = M->exec_t + M->exec_slack;
  b->sent = 0;
  M->cmd_buf[unit][M->cmd_buf_n[unit]++] = *b;
  cmd_buf_send(unit, M->exec_t + ARRIVE_TICKS);
  return 1;
}

/* Resolves a named window: 1 decided, 0 pending, -1 overwritten */
static int named_result(int ch, int64_t window, int64_t at, int *result,
                        int64_t *when_lo, int64_t *when_hi)
{
  rentry_t *e = &M->rfile[ch][window & 3];
  if (e->window != window) {
    return -1;
  }
  if (e->state == RES_PENDING || e->state == RES_NONE) {
    return 0;
  }
  if (e->tick_lo > at) {
    return 0;
  }
  *result = e->state;
  *when_lo = e->tick_lo;
  *when_hi = e->tick_hi;
  return 1;
}

/* Moves the earliest execution tick forward while the sequencer waits */
static void exec_wait_until(int64_t t)
{
  if (t > M->exec_t) {
    M->exec_slack = imax64(0, M->exec_t + M->exec_slack - t);
    M->exec_t = t;
  }
}

/* Applies the result named by a wait or branch, found by named_result or
 * cam_named_result with status st. Returns 0 when the instruction goes on
 * with its result seen, and 1 when the sequencer stops or waits. */
static int take_named_result(int st, int index, int64_t lo, int64_t hi, int64_t limit)
{
  if (st < 0) {
    post_fault(FLT_RESULT_LOST, index, M->exec_t / 16,
               (M->exec_t + M->exec_slack) / 16 + 1);
    M->seq_running = 0;
    return 1;
  }
  if (st == 0) {
    exec_wait_until(limit);
    return 1;
  }
  lo += SEE_TICKS;
  hi += SEE_TICKS;
  if (lo >= limit) {
    exec_wait_until(limit);
    return 1;
  }
  hi = imax64(M->exec_t + M->exec_slack, hi);
  M->exec_t = imax64(M->exec_t, lo);
  M->exec_slack = hi - M->exec_t;
  M->cursor_lo = M->exec_t + ISSUE_LATENCY;
  M->cursor_hi = hi + ISSUE_LATENCY;
  return 0;
}

/* Runs instructions until the sequencer reaches tick limit or blocks */
static void seq_advance(int64_t limit)
{
  int guard = 0;
  while (M->seq_running && M->exec_t < limit && guard < 100000) {
    int pc = M->pc;
    int op = instr_field(pc, 120, 8);
    int fa = instr_field(pc, 112, 8);
    int fb = instr_field(pc, 104, 8);
    int fc = instr_field(pc, 96, 8);
    int fd = instr_field(pc, 88, 8);
    int fe = instr_field(pc, 80, 8);
    int target = instr_field(pc, 64, 14);
    uint64_t imm = instr_imm(pc);
    int next = (pc + 1) & (IMEM_DEPTH - 1);
    int64_t cost = 1;
    guard++;

    switch (op) {
      case OP_NOP:
      case OP_IRQ:
        break;
      case OP_DELAY:
        M->cursor_lo += (int64_t)imm;
        M->cursor_hi += (int64_t)imm;
        break;
      case OP_WAIT_TIME: {
        int64_t t = (int64_t)(imm - (uint64_t)M->tick_offset);
        int64_t r = imax64(M->exec_t, t);
        if (r >= limit) {
          exec_wait_until(imin64(r, limit));
          return;
        }
        M->exec_slack = imax64(M->exec_t + M->exec_slack, t) - r;
        M->cursor_lo = r + ISSUE_LATENCY;
        M->cursor_hi = r + M->exec_slack + ISSUE_LATENCY;
        M->exec_t = r;
        break;
      }
      case OP_WAIT_TRIG: {
        int64_t lo;
        int64_t hi;
        while (M->trig_next < M->n_pulses &&
               M->pulses[M->trig_next].channel != BCY_MODEL_TRIGGER) {
          M->trig_next++;
        }
        if (M->trig_next >= M->n_pulses) {
          exec_wait_until(limit);
          return;
        }
        lo = M->pulses[M->trig_next].rise + TRIG_MIN;
        hi = M->pulses[M->trig_next].rise + TRIG_MAX;
        if (imax64(lo, M->exec_t) >= limit) {
          exec_wait_until(imin64(lo, limit));
          return;
        }
        M->trig_next++;
        hi = imax64(M->exec_t + M->exec_slack, hi);
        M->exec_t = imax64(M->exec_t, lo);
        M->exec_slack = hi - M->exec_t;
        M->cursor_lo = M->exec_t + ISSUE_LATENCY;
        M->cursor_hi = hi + ISSUE_LATENCY;
        break;
      }
      case OP_WAIT_RESULT:
      case OP_BRANCH: {
        int ch = fa & 31;
        int64_t window = M->win_num[ch] - fc;
        int result = 0;
        int64_t lo = 0;
        int64_t hi = 0;
        int st;

        /* A window never issued since CTRL.RUN is lost whatever its
         * entry holds, which may be a decision left by an earlier run. */
        if (fc >= RESULT_ENTRIES || fc >= M->win_issued[ch]) {
          st = -1;
        } else {
          st = named_result(ch, window, limit, &result, &lo, &hi);
        }
        if (take_named_result(st, ch, lo, hi, limit)) {
          return;
        }
        if (op == OP_BRANCH && ((fd >> result) & 1)) {
          next = target;
          cost = BRANCH_TICKS;
        }
        break;
      }
      case OP_CAM_WAIT:
      case OP_CAM_BRANCH: {
        int result = 0;
        int64_t lo = 0;
        int64_t hi = 0;
        int st = cam_named_result(fa & 7, fc, limit, &result, &lo, &hi);
        if (take_named_result(st, fa & 7, lo, hi, limit)) {
          return;
        }
        if (op == OP_CAM_BRANCH && ((fd >> result) & 1)) {
          next = target;
          cost = BRANCH_TICKS;
        }
        break;
      }
      case OP_CAM_WINDOW: {
        /* A lane that still holds a window holds up the sequencer. The
           window is taken one tick after the instruction executes, and
           a slack that moves its opening frame is an ambiguity. */
        int64_t free_at = cam_window_free(fa & 7);
        int64_t at;
        if (free_at == INT64_MAX || free_at > limit) {
          exec_wait_until(limit);
          return;
        }
        at = imax64(M->exec_t + ARRIVE_TICKS, free_at);
        if (at >= limit) {
          exec_wait_until(limit);
          return;
        }
        if (at / 16 != (at + M->exec_slack) / 16) {
          M->ambiguous++;
        }
        exec_wait_until(at - ARRIVE_TICKS);
        cam_window(fa & 7, (int)(imm & 0xffff), at);
        break;
      }
      case OP_JUMP:
        next = target;
        cost = BRANCH_TICKS;
        break;
      case OP_LOOP_SET:
        M->loops[fa & 3] = (uint32_t)imm;
        break;
      case OP_LOOP:
        M->loops[fa & 3]--;
        if (M->loops[fa & 3] != 0) {
          next = target;
          cost = BRANCH_TICKS;
        }
        break;
      case OP_LANE_START:
      case OP_LANE_ARM:
      case OP_LANE_RELEASE:
      case OP_SPLIT:
      case OP_MERGE: {
        cmd_buf_t b;
        lane_cmd_t c;
        int l = fa & 7;
        memset(&b, 0, sizeof b);
        memset(&c, 0, sizeof c);
        c.op = op == OP_LANE_START ? LCMD_START
             : op == OP_LANE_ARM ? LCMD_ARM
             : op == OP_LANE_RELEASE ? LCMD_RELEASE
             : op == OP_SPLIT ? LCMD_SPLIT : LCMD_MERGE;
        c.desc_a = fb;
        c.desc_b = fc;
        c.partner = fc & 7;
        c.rate = op == OP_LANE_RELEASE ? 1 : (int)(imm & RATE_MASK) + 1;
        if (op == OP_LANE_ARM) {
          c.arm_channel = fd & 31;
          c.arm_window = M->win_num[fd & 31] - fe;
          c.arm_marked = fe >= RESULT_ENTRIES || fe >= M->win_issued[fd & 31];
        }
        c.ts_lo = M->cursor_lo;
        c.ts_hi = M->cursor_hi;
        b.target = l;
        b.lane_cmd = c;
        b.ts_lo = M->cursor_lo;
        b.ts_hi = M->cursor_hi;
        if (!seq_issue(UNIT_LANE, &b, limit)) {
          return;
        }
        break;
      }
      case OP_WINDOW: {
        cmd_buf_t b;
        int ch = fa & 31;
        memset(&b, 0, sizeof b);
        b.target = ch;
        b.number = M->win_num[ch] + 1;
        b.length = (int)(imm & 0xffff);
        b.ts_lo = M->cursor_lo;
        b.ts_hi = M->cursor_hi;
        if (!seq_issue(UNIT_WINDOW, &b, limit)) {
          return;
        }
        M->win_num[ch] = b.number;
        if (M->win_issued[ch] < RESULT_ENTRIES) {
          M->win_issued[ch]++;
        }
        M->rfile[ch][b.number & 3].window = b.number;
        M->rfile[ch][b.number & 3].state = RES_PENDING;
        break;
      }
      case OP_TTL: {
        cmd_buf_t b;
        memset(&b, 0, sizeof b);
        b.target = fa & 63;
        b.level = fb & 1;
        b.ts_lo = M->cursor_lo;
        b.ts_hi = M->cursor_hi;
        if (!seq_issue(UNIT_TTL, &b, limit)) {
          return;
        }
        break;
      }
      case OP_ABORT:
        if (!M->aborted && !M->abort_req) {
          M->abort_req = 1;
          M->abort_req_tick = M->exec_t;
        }
        M->seq_running = 0;
        return;
      case OP_HALT:
        M->seq_running = 0;
        return;
      default:
        post_fault(FLT_ILLEGAL_INSTR, pc & 0xff, M->exec_t / 16,
                   M->exec_t / 16 + 1);
        M->seq_running = 0;
        return;
    }
    M->pc = next;
    M->exec_t += cost;
  }
}

/* ============================================================================
 * TTL
 * ============================================================================
 */

static void ttl_push(int ch, int level, int64_t ts, int64_t ts_hi,
                     int64_t queued)
{
  int64_t due = ts + M->ttl[ch].delay;
  int64_t width = ts_hi - ts;
  ttl_evt_t *e;

  /* too late to land on its tick: applied at once */
  if (due < queued + TTL_LEAD) {
    post_fault(FLT_LATE_TTL, ch, queued / 16, (queued + TTL_LEAD) / 16 + 1);
    M->late_ttls++;
    due = queued;
    width = TTL_LEAD;
  }
  if (due < M->ttl_last_apply[ch]) {
    due = M->ttl_last_apply[ch];
  }
  M->ttl_last_apply[ch] = due;
  e = &M->ttl_q[ch][M->ttl_qn[ch]++];
  e->level = level;
  e->tick = due;
  e->width = width;
}

/* Applies TTL events due before tick limit. Events due at one exact
 * tick apply together, so only the last level can make an edge. */
static void ttl_apply(int64_t limit)
{
  int ch;
  for (ch = 0; ch < N_TTL; ch++) {
    while (M->ttl_qn[ch] > 0 && M->ttl_q[ch][0].tick < limit) {
      ttl_evt_t e = M->ttl_q[ch][0];
      int n = 1;
      while (n < M->ttl_qn[ch] && e.width == 0 &&
             M->ttl_q[ch][n].tick == e.tick && M->ttl_q[ch][n].width == 0) {
        e.level = M->ttl_q[ch][n].level;
        n++;
      }
      if (e.level != M->ttl_level[ch]) {
        post_edge(ch, e.level, e.tick, e.tick + e.width);
        M->ttl_level[ch] = e.level;
      }
      memmove(&M->ttl_q[ch][0], &M->ttl_q[ch][n],
              (size_t)(M->ttl_qn[ch] - n) * sizeof(ttl_evt_t));
      M->ttl_qn[ch] -= n;
      M->ttl_free[ch] = e.tick;
    }
  }
}

/* Every event applied frees a queue entry for the sequencer's buffer, so
 * the events are applied one due tick at a time */
static void ttl_advance(int64_t limit)
{
  for (;;) {
    int64_t next = limit;
    int ch;
    for (ch = 0; ch < N_TTL; ch++) {
      if (M->ttl_qn[ch] > 0 && M->ttl_q[ch][0].tick < next) {
        next = M->ttl_q[ch][0].tick;
      }
    }
    if (next < limit) {
      ttl_apply(next + 1);
    }
    if (!cmd_buf_send(UNIT_TTL, 0) && next >= limit) {
      return;
    }
  }
}

/* ============================================================================
 * Readout
 * ============================================================================
 */

/* ----------------------------------------------------------------------------
 * Readout fault source
 * ----------------------------------------------------------------------------
 */

/* Arbiter order of the source that offers a fault code */
static int fault_source(int code)
{
  switch (code) {
    case FLT_DMA_ERROR:
    case FLT_DMA_REFUSED:
    case FLT_SWAP_CANCELLED:
      return 0;
    case FLT_ILLEGAL_INSTR:
    case FLT_LATE_CMD:
      return 1;
    case FLT_RESULT_LOST:
    case FLT_ILLEGAL_LANE:
    case FLT_ARM_NO_DECISION:
    case FLT_ACQUIRE_TIMEOUT:
    case FLT_DEADLOCK:
    case FLT_LATE_START:
      return 2;
    case FLT_ENDPOINT:
    case FLT_SHORT_SEGMENT:
      return 3;
    case FLT_OUTSIDE_GRID:
      return 4;
    case FLT_WINDOW_CLAMP:
    case FLT_STEP_CLAMP:
      return 5;
    case FLT_UNDERRUN:
      return 6;
    case FLT_READOUT_TIMEOUT:
      return 7;
    case FLT_LATE_TTL:
      return 8;
    default:
      return 9;
  }
}

/* Other sources that may offer a fault in each of span ticks from tick
 * from, taken from the frame windows of their fault records */
static void fault_contention(int64_t from, int64_t span, uint8_t *others)
{
  uint16_t *mask = (uint16_t *)calloc((size_t)span, sizeof *mask);
  int64_t t;
  int i;
  for (i = 0; i < M->n_faults; i++) {
    const fault_rec_t *f = &M->faults[i];
    int src = fault_source(f->code);
    int64_t lo = imax64(16 * f->frame_lo, from);
    int64_t hi = imin64(16 * f->frame_hi + 15, from + span - 1);
    if (src == 7) {
      continue;
    }
    for (t = lo; t <= hi; t++) {
      mask[t - from] |= (uint16_t)(1u << src);
    }
  }
  for (t = 0; t < span; t++) {
    others[t] = (uint8_t)__builtin_popcount(mask[t]);
  }
  free(mask);
}

/* Works out the latest acceptance of the READOUT_TIMEOUT faults from index
 * first on. The readout source offers the faults of its channels in an
 * order that the specification leaves open, so any of them can be the
 * last of a busy stretch. Each is given the end of its stretch, worked out
 * as if every other source that may offer went first in every tick. */
static void ro_schedule(int first)
{
  ro_fault_t *r = M->ro_faults;
  int n = M->n_ro_faults;
  int64_t from;
  int64_t span;
  uint8_t *others;
  int stretch;
  int k;

  while (first > 0 && r[first].post <= r[first - 1].accept) {
    first--;
  }
  from = r[first].post;
  span = r[n - 1].post - from + 10 * (int64_t)(n - first) + 16;
  others = (uint8_t *)calloc((size_t)span, 1);
  fault_contention(from, span, others);

  stretch = first;
  for (k = first; k < n; k++) {
    int64_t t = r[k].post;
    int j;
    if (k > first) {
      if (t > r[k - 1].accept) {
        for (j = stretch; j < k; j++) {
          r[j].end = r[k - 1].accept;
        }
        stretch = k;
      }
      t = imax64(t, r[k - 1].accept + 1);
    }
    r[k].accept = t + others[imin64(t - from, span - 1)];
  }
  for (k = stretch; k < n; k++) {
    r[k].end = r[n - 1].accept;
  }
  free(others);

  /* A window that waited for its channel's place was given an end that a
     later fault now moves, so its leave tick may have been later */
  for (k = first; k < n; k++) {
    fault_rec_t *f = &M->faults[r[k].fault];
    f->frame_hi = imax64(f->frame_hi, (r[k].end + 2) / 16);
    if (r[k].used >= 0 && r[k].end > r[k].used) {
      M->ambiguous++;
      warn("READOUT_TIMEOUT of channel %d window %lld accepted by tick %lld, "
           "after its place was given up at %lld", r[k].channel,
           (long long)r[k].number, (long long)r[k].end, (long long)r[k].used);
      r[k].used = r[k].end;
    }
  }
}

/* Posts READOUT_TIMEOUT for a window whose TIMEOUT is posted in tick post */
static void ro_post(int ch, int64_t number, int64_t post)
{
  ro_fault_t *r;
  int i;
  M->ro_faults = (ro_fault_t *)grow(M->ro_faults, &M->cap_ro_faults,
                                    M->n_ro_faults, sizeof *r);
  i = M->n_ro_faults++;
  while (i > 0 && M->ro_faults[i - 1].post > post) {
    M->ro_faults[i] = M->ro_faults[i - 1];
    i--;
  }
  r = &M->ro_faults[i];
  r->channel = ch;
  r->number = number;
  r->post = post;
  r->accept = post;
  r->end = post;
  r->used = -1;
  r->fault = M->n_faults;
  post_fault(FLT_READOUT_TIMEOUT, ch, post / 16, (post + 2) / 16);
  ro_schedule(i);
}

static ro_fault_t *ro_find(int ch, int64_t number)
{
  int i;
  for (i = M->n_ro_faults - 1; i >= 0; i--) {
    if (M->ro_faults[i].channel == ch && M->ro_faults[i].number == number) {
      return &M->ro_faults[i];
    }
  }
  return NULL;
}

/* Ticks in which a decided window gives up its place. Returns 0 while a
 * READOUT_TIMEOUT that the model does not know yet can still move the
 * latest of them. */
static int win_release(int ch, const win_t *w, int64_t *lo, int64_t *hi)
{
  ro_fault_t *r;
  int64_t unknown = 16 * (M->readout_done + 1) + END_AHEAD + POST_TICKS;
  *lo = w->post_lo;
  *hi = w->post_hi;
  if (!w->timed_out || !(r = ro_find(ch, w->number))) {
    return 1;
  }
  *hi = imax64(*hi, r->end);
  return r->end < unknown;
}

/* The release ticks as a waiting window uses them */
static void win_release_use(int ch, const win_t *w)
{
  ro_fault_t *r;
  if (w->timed_out && (r = ro_find(ch, w->number)) != NULL) {
    r->used = imax64(r->used, r->end);
  }
}

/* Places held by undecided windows, and the held decided window whose
 * result is posted first */
static int chan_held(chan_t *c, win_t **first)
{
  int i;
  int held = 0;
  *first = NULL;
  for (i = 0; i < c->n; i++) {
    win_t *w = &c->win[i];
    if (!w->held) {
      continue;
    }
    held++;
    if (w->decided && (!*first || w->post_lo < (*first)->post_lo)) {
      *first = w;
    }
  }
  return held;
}

/* A window leaves the sequencer once the channel holds fewer than two, at
 * the earliest in the tick in which a held window's result is posted. A
 * held window still undecided can post before a decided one, as a blind
 * window after a long gate delay does, so the leave tick waits until no
 * interval that ends before the decided post is left to count. */
static int chan_room(int ch, int64_t now, int64_t *lo, int64_t *hi)
{
  chan_t *c = &M->chan[ch];
  win_t *first;
  int64_t release_lo;
  int64_t release_hi;
  int i;
  *lo = now;
  *hi = now;
  if (chan_held(c, &first) < CHAN_PLACES) {
    return 1;
  }
  if (!first) {
    return 0;
  }
  for (i = 0; i < c->n; i++) {
    if (c->win[i].held && !c->win[i].decided &&
        first->post_lo > now + END_AHEAD) {
      return 0;
    }
  }
  if (!win_release(ch, first, &release_lo, &release_hi)) {
    c->deferred = 1;
    return 0;
  }
  win_release_use(ch, first);
  c->release_lo = release_lo;
  *lo = imax64(now, release_lo);
  *hi = imax64(now, release_hi);
  return 1;
}

static void chan_push(int ch, const cmd_buf_t *b)
{
  chan_t *c = &M->chan[ch];
  win_t *first;
  win_t *w;
  int taken = 0;
  int i;
  if (chan_held(c, &first) >= CHAN_PLACES && first) {
    first->held = 0;

    /* A place found only once its READOUT_TIMEOUT's end was known can
       have been free before a frame that the model has already run */
    if (c->deferred && c->release_lo < 16 * M->readout_done &&
        b->ts_lo <= 16 * M->readout_done) {
      M->ambiguous++;
    }
  }
  c->deferred = 0;
  if (c->n >= CHAN_SLOTS) {
    warn("channel %d has no slot for window %lld", ch, (long long)b->number);
    return;
  }

  /* a place is free again from the tick of its window's post */
  for (i = 0; i < c->n; i++) {
    const win_t *x = &c->win[i];
    if (x->held && !(x->decided && x->post_lo <= b->leave_lo)) {
      taken |= 1 << x->place;
    }
  }
  w = &c->win[c->n++];
  memset(w, 0, sizeof *w);
  w->place = (taken & 1) ? 1 : 0;
  w->number = b->number;
  w->length = b->length < 1 ? 1 : b->length;
  w->ts_lo = b->ts_lo;
  w->ts_hi = b->ts_hi;
  w->leave_lo = b->leave_lo;
  w->leave_hi = b->leave_hi;
  w->held = 1;
}

/* Late checks of the windows that left before tick */
static void chan_check_late(int ch, int64_t tick)
{
  chan_t *c = &M->chan[ch];
  int i;
  for (i = 0; i < c->n; i++) {
    win_t *w = &c->win[i];
    if (!w->checked && w->leave_hi < tick) {
      late_check(UNIT_WINDOW, w->leave_lo, w->leave_hi, w->ts_lo, w->ts_hi);
      w->checked = 1;
    }
  }
}

/* Drops windows that neither hold a place nor stay open in frame f */
static void chan_retire(int ch, int64_t f)
{
  chan_t *c = &M->chan[ch];
  int i = 0;
  while (i < c->n) {
    win_t *w = &c->win[i];
    int64_t release_lo;
    int64_t release_hi;
    int known = w->decided && win_release(ch, w, &release_lo, &release_hi);
    if (known && w->f_last < f && (!w->held || release_hi < 16 * f)) {
      memmove(&c->win[i], &c->win[i + 1],
              (size_t)(c->n - i - 1) * sizeof(win_t));
      c->n--;
    } else {
      i++;
    }
  }
}

/* The other decided window of a channel whose interval ended in end_tick */
static win_t *same_end(int ch, const win_t *w, int64_t end_tick)
{
  chan_t *c = &M->chan[ch];
  int i;
  for (i = 0; i < c->n; i++) {
    win_t *x = &c->win[i];
    if (x != w && x->decided && x->end_tick == end_tick) {
      return x;
    }
  }
  return NULL;
}

/* Posts a decided window's result one tick later, with its entry, its
 * record and the pulses that count only before the post */
static void post_later(int ch, win_t *x)
{
  rentry_t *e = &M->rfile[ch][x->number & 3];
  int i;
  x->post_lo++;
  x->post_hi++;
  x->post_moved = 1;
  if (x->timed_out) {
    ro_fault_t *r = ro_find(ch, x->number);
    if (r) {
      r->post++;
      M->faults[r->fault].frame_lo = r->post / 16;
      ro_schedule((int)(r - M->ro_faults));
    }
  }
  if (e->window == x->number) {
    e->tick_lo++;
    e->tick_hi++;
  }
  for (i = M->n_results - 1; i >= 0; i--) {
    result_rec_t *r = &M->results[i];
    if (r->channel == ch && r->number == x->number) {
      r->tick_lo++;
      r->tick_hi++;
      break;
    }
  }
  for (i = 0; i < M->n_counted; i++) {
    counted_t *k = &M->counted[i];
    if (k->channel == ch && k->window == x->number) {
      k->post_lo++;
      k->post_hi++;
    }
  }
}

/* Both windows of a channel end an interval in one tick. The older one
 * decides first in the model, so it is moved once the newer one's
 * interval is known, when it holds the second place. */
static void interval_meet(int ch, win_t *w, int64_t end_tick)
{
  win_t *x = same_end(ch, w, end_tick);
  if (x && x->place == 1 && !x->post_moved) {
    post_later(ch, x);
  }
}

static void decide(int ch, win_t *w, int result, int64_t f, int64_t end_tick)
{
  rentry_t *e = &M->rfile[ch][w->number & 3];
  int64_t lo = end_tick + POST_TICKS;
  int64_t hi;
  int64_t last = w->f_open + w->length - 1;
  if (w->place == 1 && same_end(ch, w, end_tick)) {
    lo++;
    w->post_moved = 1;
  }
  hi = lo;
  w->decided = 1;
  w->f_decided = f;
  w->end_tick = end_tick;
  w->post_lo = lo;
  w->post_hi = hi;

  /* An early decision keeps the window open until its result is posted.
     A result posted by tick 16F + 3 lets the next window open in F. */
  if (f < last) {
    w->f_last = imin64(last, tick_frame_ceil(hi - 3) - 1);
    w->f_last_lo = imin64(last, tick_frame_ceil(lo - 3) - 1);
  }
  if (e->window == w->number) {
    e->state = result;
    e->tick_lo = lo;
    e->tick_hi = hi;
  }
  post_result(ch, w->number, result, lo, hi);
  if (result == RES_TIMEOUT) {
    w->timed_out = 1;
    ro_post(ch, w->number, lo);
  }
}

/* Pulses seen in ticks lo to hi - 1, each kept for ZONE_COUNT. cond names
 * the decided window when they count only if seen before its result. */
static int count_pulses(int ch, int64_t lo, int64_t hi, const win_t *cond)
{
  int i;
  int n = 0;
  for (i = 0; i < M->n_pulses; i++) {
    int64_t t = M->pulses[i].rise + 3;
    counted_t *c;
    if (M->pulses[i].channel != ch || t < lo || t >= hi) {
      continue;
    }
    n++;
    M->counted = (counted_t *)grow(M->counted, &M->cap_counted,
                                   M->n_counted, sizeof *c);
    c = &M->counted[M->n_counted++];
    c->channel = ch;
    c->seen = t;
    c->window = cond ? cond->number : -1;
    c->post_lo = cond ? cond->post_lo : 0;
    c->post_hi = cond ? cond->post_hi : 0;
  }
  return n;
}

/* An abort at sample point tick counts the pulses seen up to tick + 1 */
static void zone_abort(int64_t tick)
{
  int i;
  int n = 0;
  for (i = 0; i < M->n_counted; i++) {
    if (M->counted[i].seen <= tick + 1) {
      M->counted[n++] = M->counted[i];
    }
  }
  M->n_counted = n;
}

/* A window opens at the first sample point at or after its timestamp and
 * after its leave tick: 1 for certain, 0 not yet, -1 only at the early
 * ends of its ranges */
static int win_ready(const win_t *w, int64_t f)
{
  int64_t t = 16 * f;
  if (t >= w->ts_hi && t > w->leave_hi) {
    return 1;
  }
  return t >= w->ts_lo && t > w->leave_lo ? -1 : 0;
}

/* Gate of the current frame on channel ch, from its zone's lane */
static int zone_gate(int ch)
{
  const zone_t *z = &M->zone[ch];
  const lane_t *ln = &M->lane[z->lane & 7];
  uint64_t av = ln->frame_vel < 0 ? (uint64_t)0 - (uint64_t)ln->frame_vel
                                  : (uint64_t)ln->frame_vel;
  return ln->frame_x >= z->x_lo && ln->frame_x <= z->x_hi &&
         (z->v_max > 0 && av < (uint64_t)z->v_max);
}

static void readout_frame(int64_t f)
{
  int ch;
  for (ch = 0; ch < N_DET; ch++) {
    chan_t *c = &M->chan[ch];
    zone_t *z = &M->zone[ch];
    win_t *w = NULL;
    win_t *next = NULL;
    int64_t start;
    int64_t end;
    int gate;
    int n;
    int i;

    chan_check_late(ch, 16 * f);
    chan_retire(ch, f);

    /* the open window, or the oldest waiting one */
    for (i = 0; i < c->n; i++) {
      win_t *x = &c->win[i];
      if (x->opened && f <= x->f_last) {
        w = x;
      } else if (!x->opened && !next) {
        next = x;
      }
    }
    if (next && win_ready(next, f) < 0 && (!w || f > w->f_last_lo)) {
      M->ambiguous++;
    } else if (next && w && f > w->f_last_lo && win_ready(next, f) > 0) {
      M->ambiguous++;
    }
    if (!w && next && win_ready(next, f) > 0) {
      w = next;
      w->opened = 1;
      w->f_open = f;
      w->f_last = f + w->length - 1;
      w->f_last_lo = w->f_last;
      w->gate_delay = z->gate_delay;
      w->llr = 0;
      w->any_open = 0;
    }
    if (!w) {
      continue;
    }

    /* interval in progress at an early decision */
    if (w->decided) {
      if (f == w->f_decided + 1 && f < w->f_open + w->length) {
        start = 16 * f + STROBE_TICK + w->gate_delay;
        end = 16 * f + STROBE_TICK + 16 + w->gate_delay;
        if (zone_gate(ch)) {
          count_pulses(ch, start, imin64(end, w->post_hi), w);
        }
      }
      continue;
    }

    /* An interval that begins before the end of the channel's previous
       one is blind. It counts nothing, leaves the SPRT and the previous
       end alone, and is no open frame. */
    gate = zone_gate(ch);
    start = 16 * f + STROBE_TICK + w->gate_delay;
    end = 16 * f + STROBE_TICK + 16 + w->gate_delay;
    interval_meet(ch, w, end);
    if (start < c->prev_end) {
      if (f == w->f_open + w->length - 1) {
        decide(ch, w, w->any_open ? RES_UNDECIDED : RES_TIMEOUT, f, end);
      }
      continue;
    }
    c->prev_end = end;

    if (gate) {
      int64_t llr;
      n = count_pulses(ch, start, end, NULL);
      if (n > 255) {
        n = 255;
      }
      llr = w->llr + (int64_t)n * z->w1 - z->w0;
      if (llr > LLR_MAX) llr = LLR_MAX;
      if (llr < LLR_MIN) llr = LLR_MIN;
      w->llr = llr;
      w->any_open = 1;
      if (llr >= z->thr_bright) {
        decide(ch, w, RES_BRIGHT, f, end);
      } else if (llr <= z->thr_dark) {
        decide(ch, w, RES_DARK, f, end);
      }

      /* The next interval has begun when the result is posted, so its
         nominal end is the previous end for the next window */
      if (w->decided && f < w->f_open + w->length - 1) {
        c->prev_end = end + 16;
      }
    }
    if (!w->decided && f == w->f_open + w->length - 1) {
      decide(ch, w, w->any_open ? RES_UNDECIDED : RES_TIMEOUT, f, end);
    }
  }
}

/* ============================================================================
 * Lanes and ownership
 * ============================================================================
 */

static int kind_state(int kind)
{
  switch (kind) {
    case KIND_LINEAR: return LANE_MOVE;
    case KIND_APPROACH: return LANE_APPROACH;
    case KIND_PASS: return LANE_PASS;
    case KIND_EXIT: return LANE_EXIT;
    case KIND_SPLIT: return LANE_SPLIT;
    case KIND_MERGE: return LANE_MERGE;
    default: return LANE_MOVE;
  }
}

static void set_bit(uint64_t *m, int b) { m[b >> 6] |= 1ull << (b & 63); }
static int get_bit(const uint64_t *m, int b) { return (int)((m[b >> 6] >> (b & 63)) & 1); }

static void window_mask(const desc_t *d, uint64_t *m)
{
  int e;
  for (e = d->win_lo; e <= d->win_hi && e < N_ELEC; e++) {
    set_bit(m, e);
  }
}

static void lane_push(int l, const lane_cmd_t *c)
{
  lane_t *ln = &M->lane[l];
  abort_rec_t *a = M->n_aborts > 0 ? &M->aborts[M->n_aborts - 1] : NULL;
  if (a && a->end_lo != NEVER && a->first_cmd[l] == NEVER) {
    a->first_cmd[l] = c->arrive;
  }
  ln->queue[ln->qcount++] = *c;
}

static void stage_drop(lane_t *ln)
{
  memset(&ln->staged, 0, sizeof ln->staged);
}

/* Window held by a result entry at a tick. The model writes the entry
 * when the window is issued, but the block writes it when the window
 * leaves the window buffer, so until then the entry still holds the
 * window four before. */
static int64_t entry_window(int ch, int slot, int64_t tick)
{
  int64_t window = M->rfile[ch][slot].window;
  int i;
  for (i = 0; i < M->cmd_buf_n[UNIT_WINDOW]; i++) {
    const cmd_buf_t *b = &M->cmd_buf[UNIT_WINDOW][i];
    if (b->target == ch && b->number == window &&
        (!b->sent || b->leave_lo > tick)) {
      return window - RESULT_ENTRIES;
    }
  }
  return window;
}

/* An arm is lost when the sequencer marked it at issue, or once a later
 * window has taken its entry. Numbers are counted without a bound, so a
 * window whose number equals the named one modulo 256 is still later. */
static int arm_lost(const lane_cmd_t *c, int64_t tick)
{
  int64_t held = entry_window(c->arm_channel, (int)(c->arm_window & 3), tick);
  return c->arm_marked || held > c->arm_window;
}

/* Decision of an arm's named window as the lane sees it at tick: 1 with
 * its result and ticks, 0 while it is not known. The model has already
 * given the entry to a window issued four later when that window still
 * waits in the buffer, so the decision is then found in the results. */
static int arm_decision(const lane_cmd_t *c, int64_t tick, int *result,
                        int64_t *lo, int64_t *hi)
{
  const rentry_t *e = &M->rfile[c->arm_channel][c->arm_window & 3];
  int i;
  if (e->window == c->arm_window) {
    if (e->state == RES_PENDING || e->state == RES_NONE) {
      return 0;
    }
    *result = e->state;
    *lo = e->tick_lo;
    *hi = e->tick_hi;
    return e->tick_lo + ARM_TICKS <= tick;
  }
  for (i = M->n_results - 1; i >= 0; i--) {
    const result_rec_t *r = &M->results[i];
    if (r->channel == c->arm_channel && r->number == c->arm_window) {
      *result = r->result;
      *lo = r->tick_lo;
      *hi = r->tick_hi;
      return r->tick_lo + ARM_TICKS <= tick;
    }
  }
  return 0;
}

/* An arm still waiting whose named window ends neither BRIGHT nor DARK,
 * with the result broadcast by tick. The broadcast ticks are returned. */
static int arm_disarmed(const staged_t *s, int64_t tick, int64_t *lo,
                        int64_t *hi)
{
  int result = RES_NONE;
  if (s->cmd.op != LCMD_ARM || s->arm_choice >= 0 ||
      !arm_decision(&s->cmd, tick + 1, &result, lo, hi) ||
      result == RES_BRIGHT || result == RES_DARK) {
    return 0;
  }
  (*lo)++;
  (*hi)++;
  return 1;
}

/* Descriptor words that a lane command reads */
static int stage_words(int op)
{
  switch (op) {
    case LCMD_ARM: return WORDS_ARM;
    case LCMD_SPLIT: return WORDS_SPLIT;
    case LCMD_RELEASE: return 0;
    default: return WORDS_START;
  }
}

/* Reads the descriptor words of a lane that starts staging in tick at and
 * returns the tick of its last word. The port serves whole lanes in the
 * order they ask, the lower lane first within one tick. The model takes
 * commands in that order, except for a command that leaves the sequencer
 * in the tick of a sample point at which another lane takes its next one,
 * which is counted when the lane order breaks. */
static int64_t port_read(int l, int64_t at, int words)
{
  int64_t ask = imax64(at + STAGE_ASK, M->lane[l].ask_floor);
  int64_t first = imax64(ask + 1, M->port_free);
  if (ask < M->port_ask || (ask == M->port_ask && l < M->port_lane)) {
    M->ambiguous++;
  }
  M->port_ask = ask;
  M->port_lane = l;
  M->port_free = first + words;
  return first + words - 1;
}

/* Ticks that staging the first jump adds */
static int64_t stage_jump(const lane_cmd_t *c)
{
  if (c->rate <= 1 || c->op == LCMD_RELEASE) {
    return 0;
  }
  return c->op == LCMD_ARM ? JUMP_TICKS_ARM : JUMP_TICKS;
}

/* First or second segment, not the last, shorter than the rate */
static int short_lead(int bank, const desc_t *d, int rate)
{
  int i;
  for (i = 0; i < 2 && i < d->seg_count - 1; i++) {
    if (M->seg[bank][(d->seg_first + i) & (SEG_DEPTH - 1)].n <
        (uint32_t)rate) {
      return 1;
    }
  }
  return 0;
}

/* Last tick of a bank reference. A load into that bank starts in the tick
 * after the first sample point later than it. */
static void ref_end(int bank, int64_t tick)
{
  M->load_begin[bank] = imax64(M->load_begin[bank], 16 * (tick / 16 + 1) + 1);
}

/* A refused or lost command is dropped in tick E + 2 of its last word E.
 * Its fault is offered two ticks later, when the lane takes its next
 * command, which asks for the port once the dropped command's start
 * location is staged (E + 13, E + 12 for a split). */
static void drop_staging(lane_t *ln, const lane_cmd_t *c, int64_t last_word)
{
  ref_end(ln->staged.bank, last_word + 2);
  stage_drop(ln);
  ln->take_from = last_word + 3;
  ln->ask_floor = imax64(ln->ask_floor,
                         last_word + (c->op == LCMD_SPLIT ? 13 : 14));
  ln->ask_by = ln->ask_floor;
}

/* Tick in which an idle lane takes its queue head */
static int64_t take_tick(const lane_t *ln, int64_t tick)
{
  int64_t at = imax64(imax64(ln->queue[0].arrive, tick), ln->take_from);
  at = imax64(at, cam_busy_until((int)(ln - M->lane)));
  if (ln->queue[0].op == LCMD_MERGE) {
    at = imax64(at, cam_busy_until(ln->queue[0].partner & 7));
  }
  return at;
}

/* Takes the queue head into staging, or refuses it. A command for a
 * reserved split partner or merge donor is refused as it is taken, and any
 * other refused or lost command once its descriptor words have been read. */
static void lane_take(int l, int64_t tick)
{
  lane_t *ln = &M->lane[l];
  if (!ln->staged.valid && ln->qcount > 0 && !M->aborted &&
      take_tick(ln, tick) != INT64_MAX) {
    lane_cmd_t c = ln->queue[0];
    staged_t *s = &ln->staged;
    int64_t at = take_tick(ln, tick);
    int64_t frame = at / 16;
    int64_t last_word = at;
    int refuse = 0;
    int i;
    memmove(&ln->queue[0], &ln->queue[1],
            (size_t)(ln->qcount - 1) * sizeof(lane_cmd_t));
    ln->qcount--;

    /* Reserved lane: refused in its take tick without the port, also when
       it takes the command in the tick of the boundary that ends the
       reservation. The lane takes its next command when its fault is
       offered, two ticks later. */
    if (ln->reserved_by >= 0 || at + 1 <= ln->reserved_end) {
      post_fault(FLT_ILLEGAL_LANE, l, frame,
                 imax64(frame + 2, (at + 1 + FAULT_TICKS) / 16 + 1));
      stage_drop(ln);
      ln->take_from = at + 2;
      ln->ask_by = ln->take_from + STAGE_ASK;
      return;
    }

    memset(s, 0, sizeof *s);
    s->cmd = c;
    /* staging that starts at the sample point of a swap latches the bank
       from before the swap */
    s->bank = at == M->sample_tick ? M->sample_bank : M->bank;
    ln->bank_current = 1;
    if (c.op != LCMD_RELEASE && swap_unsure(at - 1)) {
      swap_ambiguous();
    }
    s->arm_choice = -1;
    if (c.op != LCMD_RELEASE) {
      last_word = port_read(l, at, stage_words(c.op));
      if (c.rate > 1) {
        ln->ask_floor = last_word + STAGE_READY - 1 + stage_jump(&c);
      }

      /* After a drop the lane asks once the dropped command's staging
         ends, which may take the 17 ticks after its last word. The model
         asks at the earliest and counts the frames that this can move. */
      if (at == ln->take_from &&
          tick_frame_ceil(last_word + STAGE_READY) !=
          tick_frame_ceil(imax64(ln->ask_by + stage_words(c.op),
                                 last_word) + STAGE_READY)) {
        M->ambiguous++;
      }
    }
    if (c.op != LCMD_RELEASE) {
      get_desc(s->bank, c.desc_a, &s->cand[0]);
      s->ncand = 1;
      if (c.op == LCMD_ARM) {
        get_desc(s->bank, c.desc_b, &s->cand[1]);
        s->ncand = 2;
      }
      for (i = 0; i < s->ncand; i++) {
        desc_t *d = &s->cand[i];
        int pairs = d->kind == KIND_SPLIT || d->kind == KIND_MERGE;
        if (pairs != (c.op == LCMD_SPLIT || c.op == LCMD_MERGE) ||
            (c.op == LCMD_SPLIT && d->kind != KIND_SPLIT) ||
            (c.op == LCMD_MERGE && d->kind != KIND_MERGE)) {
          refuse = 1;
        }
        if (d->kind == KIND_PASS) {
          int j;
          for (j = 0; j < N_JUNC; j++) {
            if (((d->junctions >> j) & 1) && M->junc_owner[j] != l) {
              refuse = 1;
            }
          }
        }
        if (d->kind == KIND_EXIT &&
            (!ln->has_primitive || ln->last_kind != KIND_PASS)) {
          refuse = 1;
        }
        window_mask(d, s->req_elec);
        if (d->kind == KIND_APPROACH) {
          s->req_junc |= d->junctions;
        }
      }
      if (c.op == LCMD_SPLIT) {
        lane_t *p = &M->lane[c.partner];
        if (c.partner == l || p->state != LANE_IDLE || p->qcount != 0 ||
            p->staged.valid || p->reserved_by >= 0) {
          refuse = 1;
        }
      }
      if (c.op == LCMD_MERGE) {
        lane_t *p = &M->lane[c.partner];
        if (c.partner == l || p->state != LANE_HOLD || p->qcount != 0 ||
            p->staged.valid || p->reserved_by >= 0) {
          refuse = 1;
        }
      }
    }
    if (refuse) {
      post_fault(FLT_ILLEGAL_LANE, l, frame,
                 imax64(frame + 2, (last_word + FAULT_TICKS) / 16 + 1));
      drop_staging(ln, &c, last_word);
      return;
    }

    /* Arm check once the descriptors are read, before any request. A
       window that takes the entry during staging is found by the check
       or by the lane's wait, in the same frames, unless the entry showed
       the decision before. */
    if (c.op == LCMD_ARM && arm_lost(&c, last_word + STAGE_READY)) {
      int result;
      int64_t lo;
      int64_t hi;
      if (arm_lost(&c, at) || !arm_decision(&c, at, &result, &lo, &hi)) {
        post_fault(FLT_RESULT_LOST, c.arm_channel, frame,
                   (last_word + STAGE_READY + FAULT_TICKS) / 16);
        drop_staging(ln, &c, last_word);
        return;
      }
      M->ambiguous++;
    }
    s->valid = 1;
    s->ready_tick = last_word + STAGE_READY;
    s->start_tick = s->ready_tick + stage_jump(&c);
    s->ready_hi = s->start_tick + imax64(0, c.arrive_hi - at);

    /* Extra segment reads of a short lead-in have no fixed time, so the
       start is kept as a range of frames */
    for (i = 0; i < s->ncand; i++) {
      if (short_lead(s->bank, &s->cand[i], c.rate)) {
        s->ready_hi += JUMP_SLACK;
        break;
      }
    }
    if (c.op == LCMD_SPLIT || c.op == LCMD_MERGE) {
      M->lane[c.partner].reserved_by = l;
      M->lane[c.partner].reserved_until = -1;
    }
  }
}

/* Idle lanes take their queue heads in the order of their port requests,
 * lower lane first within one tick, so that the port serves them in the
 * order they ask */
static void lanes_take(int64_t tick)
{
  for (;;) {
    int best = -1;
    int64_t best_ask = 0;
    int l;
    for (l = 0; l < N_LANES; l++) {
      lane_t *ln = &M->lane[l];
      int64_t ask;
      if (ln->staged.valid || ln->qcount == 0 || M->aborted ||
          take_tick(ln, tick) == INT64_MAX) {
        continue;
      }
      ask = imax64(take_tick(ln, tick) + STAGE_ASK, ln->ask_floor);
      if (best < 0 || ask < best_ask) {
        best = l;
        best_ask = ask;
      }
    }
    if (best < 0) {
      return;
    }
    lane_take(best, tick);
  }
}

static void release_all(int l)
{
  int e;
  for (e = 0; e < N_ELEC; e++) {
    if (M->elec_owner[e] == l) {
      M->elec_owner[e] = -1;
    }
  }
  for (e = 0; e < N_JUNC; e++) {
    if (M->junc_owner[e] == l) {
      M->junc_owner[e] = -1;
    }
  }
}

/* Wait-for relation and grants at a sample point */
static void arbitrate(int64_t frame)
{
  int wait[N_LANES][N_LANES];
  int req[N_LANES];
  int hold[N_LANES][N_LANES];
  int reach[N_LANES][N_LANES];
  int i, j, k, e;
  int any = 0;

  for (i = 0; i < N_LANES; i++) {
    staged_t *s = &M->lane[i].staged;
    req[i] = s->valid && s->cmd.op != LCMD_RELEASE && !s->granted &&
             s->ready_tick <= 16 * frame;
    if (req[i] && !s->requesting) {
      s->requesting = 1;
      s->age_frame = frame;
      s->wait_frames = 0;
    }
    any |= req[i];
  }
  if (!any) {
    return;
  }

  /* hold edges */
  for (i = 0; i < N_LANES; i++) {
    staged_t *s = &M->lane[i].staged;
    int donor = (s->cmd.op == LCMD_MERGE) ? s->cmd.partner : -1;
    for (j = 0; j < N_LANES; j++) {
      hold[i][j] = 0;
    }
    if (!req[i]) {
      continue;
    }
    for (e = 0; e < N_ELEC; e++) {
      int o = M->elec_owner[e];
      if (get_bit(s->req_elec, e) && o >= 0 && o != i && o != donor) {
        hold[i][o] = 1;
      }
    }
    for (e = 0; e < N_JUNC; e++) {
      int o = M->junc_owner[e];
      if (((s->req_junc >> e) & 1) && o >= 0 && o != i && o != donor) {
        hold[i][o] = 1;
      }
    }
  }

  /* reachability over hold edges */
  for (i = 0; i < N_LANES; i++) {
    for (j = 0; j < N_LANES; j++) {
      reach[i][j] = hold[i][j];
    }
  }
  for (k = 0; k < N_LANES; k++) {
    for (i = 0; i < N_LANES; i++) {
      for (j = 0; j < N_LANES; j++) {
        if (reach[i][k] && reach[k][j]) {
          reach[i][j] = 1;
        }
      }
    }
  }

  /* age edges on free resources */
  for (i = 0; i < N_LANES; i++) {
    for (j = 0; j < N_LANES; j++) {
      int older;
      int shared = 0;
      staged_t *si = &M->lane[i].staged;
      staged_t *sj = &M->lane[j].staged;
      wait[i][j] = hold[i][j];
      if (i == j || !req[i] || !req[j]) {
        continue;
      }
      older = sj->age_frame < si->age_frame ||
              (sj->age_frame == si->age_frame && j < i);
      if (!older || reach[j][i]) {
        continue;
      }
      for (e = 0; e < N_ELEC && !shared; e++) {
        if (get_bit(si->req_elec, e) && get_bit(sj->req_elec, e) &&
            M->elec_owner[e] < 0) {
          shared = 1;
        }
      }
      for (e = 0; e < N_JUNC && !shared; e++) {
        if (((si->req_junc & sj->req_junc) >> e & 1) &&
            M->junc_owner[e] < 0) {
          shared = 1;
        }
      }
      if (shared) {
        wait[i][j] = 1;
      }
    }
  }

  /* cycles */
  for (i = 0; i < N_LANES; i++) {
    for (j = 0; j < N_LANES; j++) {
      reach[i][j] = wait[i][j];
    }
  }
  for (k = 0; k < N_LANES; k++) {
    for (i = 0; i < N_LANES; i++) {
      for (j = 0; j < N_LANES; j++) {
        if (reach[i][k] && reach[k][j]) {
          reach[i][j] = 1;
        }
      }
    }
  }
  {
    int mask = 0;
    int report = 0;
    int gone = 0;
    int64_t raise_tick = 16 * (frame - 1) + DROP_PHASE + 1;

    /* A lane disarmed by the raise tick takes down every lane that waits
       for it and that it waits for. A lane dropped in the tick before
       still counts. */
    for (i = 0; i < N_LANES; i++) {
      int64_t lo;
      int64_t hi;
      if (req[i] && reach[i][i] &&
          arm_disarmed(&M->lane[i].staged, 16 * frame, &lo, &hi)) {
        if (lo <= raise_tick && hi > raise_tick) {
          M->ambiguous++;
        }
        if (hi <= raise_tick) {
          gone |= 1 << i;
        }
      }
    }
    for (i = 0; i < N_LANES; i++) {
      int fallen = 0;
      for (j = 0; j < N_LANES; j++) {
        if (((gone >> j) & 1) && reach[i][j] && reach[j][i]) {
          fallen = 1;
        }
      }
      if (req[i] && reach[i][i] && !fallen) {
        mask |= 1 << i;
        if (!M->lane[i].staged.deadlock_reported) {
          report = 1;
        }
      }
    }
    if (mask && report) {
      post_fault(FLT_DEADLOCK, mask, frame - WAIT_SLACK,
                 frame + WAIT_SLACK + 1);
      for (i = 0; i < N_LANES; i++) {
        if ((mask >> i) & 1) {
          M->lane[i].staged.deadlock_reported = 1;
        }
      }
    }
  }

  /* Grants. A lane's request is eligible only once its previous primitive
     has ended its last settle frame, and until then is neither granted nor
     counted, while it still takes part in the age order and the wait-for
     relation above. */
  for (i = 0; i < N_LANES; i++) {
    int blocked = 0;
    staged_t *s = &M->lane[i].staged;
    int64_t drop = 16 * (frame - 1) + DROP_PHASE;
    int64_t gone_lo = NEVER;
    int64_t gone_hi = NEVER;
    if (!req[i] || M->lane[i].playing) {
      continue;
    }
    for (j = 0; j < N_LANES; j++) {
      blocked |= wait[i][j];
    }

    /* A grant or drop lands only on a request that is still staged. An
       arm disarmed before the sample point is granted nothing, and one
       disarmed by the drop's tick is not dropped, so it posts
       ARM_NO_DECISION alone (lanes_sample). */
    if (arm_disarmed(s, 16 * frame, &gone_lo, &gone_hi)) {
      if (!blocked) {
        continue;
      }
      if (gone_lo <= drop && gone_hi > drop) {
        M->ambiguous++;
      }
      if (gone_hi <= drop) {
        continue;
      }
    }

    /* An arm found lost has left its lane too. The lane sees a window
       leave the buffer two ticks after it leaves, so it sees the loss
       before the sample point when the window left by tick 16 * frame - 3,
       and by the drop's tick when it left by drop - 2. A decision taken
       first keeps the arm (lanes_sample). */
    if (s->cmd.op == LCMD_ARM && s->arm_choice < 0) {
      int result = RES_NONE;
      if (!arm_decision(&s->cmd, 16 * frame + 1, &result, &gone_lo,
                        &gone_hi) &&
          arm_lost(&s->cmd, blocked ? drop - 2 : 16 * frame - 3)) {
        continue;
      }
    }
    if (blocked) {
      s->wait_frames++;
      if (M->acq_timeout && s->wait_frames >= M->acq_timeout) {
        post_fault(FLT_ACQUIRE_TIMEOUT, i, frame - WAIT_SLACK,
                   frame + WAIT_SLACK + 1);
        ref_end(s->bank, 16 * frame);
        if (s->cmd.op == LCMD_SPLIT || s->cmd.op == LCMD_MERGE) {
          M->lane[s->cmd.partner].reserved_by = -1;
        }
        stage_drop(&M->lane[i]);
      }
      continue;
    }

    /* nothing is granted at the sample point at which an abort acts */
    if (M->abort_req && M->abort_req_tick < 16 * frame) {
      continue;
    }
    s->granted = 1;
    for (e = 0; e < N_ELEC; e++) {
      if (get_bit(s->req_elec, e)) {
        M->elec_owner[e] = i;
      }
    }
    for (e = 0; e < N_JUNC; e++) {
      if ((s->req_junc >> e) & 1) {
        M->junc_owner[e] = i;
      }
    }
    if (s->cmd.op == LCMD_MERGE) {
      int donor = s->cmd.partner;
      lane_t *dl = &M->lane[donor];
      for (e = 0; e < N_ELEC; e++) {
        if (M->elec_owner[e] == donor) {
          M->elec_owner[e] = i;
        }
      }
      dl->state = LANE_IDLE;
      dl->reserved_by = -1;
      dl->reserved_end = 16 * frame;
    }
  }
}

/* ============================================================================
 * Trajectory
 * ============================================================================
 */

static void traj_load(traj_t *t, const seg_t *table)
{
  const seg_t *sg = &table[t->seg_index & (SEG_DEPTH - 1)];
  t->d1 = sg->d1;
  t->d2 = sg->d2;
  t->d3 = sg->d3;
  t->steps_left = sg->n;
  t->seg_index++;
  t->segs_left--;
}

/* Single fine steps, so that the model does not share the jump formula */
static int traj_steps(traj_t *t, int count)
{
  int taken = 0;
  while (taken < count && t->steps_left > 0) {
    t->x = (int64_t)((uint64_t)t->x + (uint64_t)t->d1);
    t->d1 = (int64_t)((uint64_t)t->d1 + (uint64_t)t->d2);
    t->d2 = (int64_t)((uint64_t)t->d2 + (uint64_t)t->d3);
    t->steps_left--;
    taken++;
  }
  return taken;
}

/* Segments read ahead at a start: the first two, of which the first frame
 * loads one. Staging reads whatever the first two frames enter. */
static void traj_begin(traj_t *t, int count)
{
  t->segs_left = count;
  t->steps_left = 0;
  t->ahead = count < 2 ? count : 2;
  t->staged = 2;
}

/* Read allowance after a frame that entered `entered` segments. Staged
 * frames find what they need, later ones gain one segment a frame up to
 * the two-entry buffer. */
static void traj_allow(traj_t *t, int entered)
{
  t->ahead = (t->staged > 0 && t->ahead < entered ? entered : t->ahead) -
             entered;
  if (t->staged < 2) {
    t->ahead = t->ahead < 1 ? t->ahead + 1 : 2;
  }
  if (t->staged > 0) {
    t->staged--;
  }
}

/* One frame at rate r. Returns the steps taken, and sets done once no
 * step is left. */
static int traj_frame(traj_t *t, const seg_t *table, int rate, int *done)
{
  int taken;
  int entered = 0;

  /* leave a finished segment, not a crossing */
  while (t->steps_left == 0 && t->segs_left > 0) {
    traj_load(t, table);
    entered++;
  }

  taken = traj_steps(t, rate);

  /* one crossing at most, into a segment already read */
  if (taken < rate && t->segs_left > 0 &&
      (t->staged > 0 || entered < t->ahead)) {
    traj_load(t, table);
    entered++;
    taken += traj_steps(t, rate - taken);
  }
  traj_allow(t, entered);

  *done = t->steps_left == 0 && t->segs_left == 0;
  return taken;
}

/* Frames that take steps, from the step counts alone */
static int64_t traj_frames(const seg_t *table, int first, int count,
                           int rate)
{
  traj_t t;
  int64_t frames = 0;
  int64_t left = 0;
  int next = first;

  memset(&t, 0, sizeof t);
  traj_begin(&t, count);
  for (;;) {
    int entered = 0;
    int64_t taken;
    while (left == 0 && t.segs_left > 0) {
      left = table[next++ & (SEG_DEPTH - 1)].n;
      t.segs_left--;
      entered++;
    }
    if (left == 0) {
      return frames;
    }

    /* whole frames inside the segment, once the allowance is settled */
    if (t.staged == 0 && entered == 0 && left > rate) {
      int64_t whole = (left - 1) / rate;
      frames += whole;
      left -= whole * rate;
      t.ahead = t.ahead + whole < 2 ? t.ahead + (int)whole : 2;
      continue;
    }

    /* one frame, which may end the trajectory or cross once */
    taken = left < rate ? left : rate;
    left -= taken;
    if (taken < rate && t.segs_left > 0 &&
        (t.staged > 0 || entered < t.ahead)) {
      int64_t n = table[next++ & (SEG_DEPTH - 1)].n;
      t.segs_left--;
      entered++;
      left = n > rate - taken ? n - (rate - taken) : 0;
    }
    traj_allow(&t, entered);
    frames++;
  }
}

static void traj_get(const lane_t *ln, traj_t *t)
{
  t->x = ln->x;
  t->d1 = ln->d1;
  t->d2 = ln->d2;
  t->d3 = ln->d3;
  t->seg_index = ln->seg_index;
  t->segs_left = ln->segs_left;
  t->steps_left = ln->seg_steps_left;
  t->ahead = ln->seg_ahead;
  t->staged = ln->seg_staged;
}

static void traj_put(lane_t *ln, const traj_t *t)
{
  ln->x = t->x;
  ln->d1 = t->d1;
  ln->d2 = t->d2;
  ln->d3 = t->d3;
  ln->seg_index = t->seg_index;
  ln->segs_left = t->segs_left;
  ln->seg_steps_left = t->steps_left;
  ln->seg_ahead = t->ahead;
  ln->seg_staged = t->staged;
}

/* Positions of a trajectory played alone, for the unit check */
int64_t bcy_model_traj(const int64_t *segs, int count, int rate,
                       int64_t start, int max_frames, int64_t *pos,
                       int *steps)
{
  seg_t *table;
  traj_t t;
  int64_t frames;
  int m;
  int done = count == 0;
  if (count < 0 || count > SEG_DEPTH || rate < 1 || rate > RATE_MASK + 1 ||
      max_frames < 1) {
    return -1;
  }
  table = (seg_t *)calloc(SEG_DEPTH, sizeof *table);
  if (!table) {
    return -1;
  }
  for (m = 0; m < count; m++) {
    table[m].d1 = segs[4 * m];
    table[m].d2 = segs[4 * m + 1];
    table[m].d3 = segs[4 * m + 2];
    table[m].n = (uint32_t)segs[4 * m + 3];
  }
  memset(&t, 0, sizeof t);
  t.x = start;
  traj_begin(&t, count);
  frames = traj_frames(table, 0, count, rate);
  for (m = 0; m < max_frames; m++) {
    pos[m] = t.x;
    steps[m] = done ? 0 : traj_frame(&t, table, rate, &done);
  }
  free(table);
  return frames;
}

/* Makes a staged candidate the lane's playing primitive */
static void lane_go(int l, int cand, int64_t frame)
{
  lane_t *ln = &M->lane[l];
  staged_t *s = &ln->staged;
  desc_t *d = &s->cand[cand];
  traj_t begin;
  int e;
  int64_t due;
  uint64_t keep[3] = {0, 0, 0};

  window_mask(d, keep);
  for (e = 0; e < N_ELEC; e++) {
    if (M->elec_owner[e] == l && !get_bit(keep, e)) {
      M->elec_owner[e] = -1;
    }
  }
  if (s->ncand == 2) {
    int other = s->cand[cand ^ 1].junctions & ~d->junctions;
    if (s->cand[cand ^ 1].kind == KIND_APPROACH) {
      for (e = 0; e < N_JUNC; e++) {
        if (((other >> e) & 1) && M->junc_owner[e] == l &&
            !((d->kind == KIND_APPROACH) && ((d->junctions >> e) & 1))) {
          M->junc_owner[e] = -1;
        }
      }
    }
  }

  ln->playing = 1;
  ln->left_frame = frame;
  ln->desc = *d;
  ln->bank = s->bank;
  ln->f_start = frame;
  ln->state = kind_state(d->kind);
  ln->last_kind = d->kind;
  ln->has_primitive = 1;
  ln->outside_reported = 0;
  ln->split_partner = s->cmd.op == LCMD_SPLIT ? s->cmd.partner : -1;
  ln->x = d->start;
  ln->d1 = 0;
  ln->d2 = 0;
  ln->d3 = 0;
  ln->seg_index = d->seg_first;
  traj_get(ln, &begin);
  traj_begin(&begin, d->seg_count);
  traj_put(ln, &begin);
  ln->rate = s->cmd.rate;
  ln->frames_total = traj_frames(M->seg[ln->bank], d->seg_first,
                                 d->seg_count, ln->rate);
  ln->short_reported = 0;
  if (ln->n_starts < 4096) {
    int64_t late = tick_frame_ceil(imax64(imax64(s->cmd.ts_hi, s->ready_hi),
                                          s->arm_ready_tick));
    ln->start_late[ln->n_starts] = imax64(frame, late);
    ln->start_frames[ln->n_starts++] = frame;
    if (late > frame) {
      M->start_ranges++;
    }
  }

  /* Late start, whatever held it back, and an arm waits by design. The
     stamps have followed every tick load (tick_load), so the compare is
     with the tick shown at this sample point. */
  due = tick_frame_ceil(s->cmd.ts_lo);
  if (s->cmd.op != LCMD_ARM && frame > due) {
    if (frame <= tick_frame_ceil(s->cmd.ts_hi)) {
      M->ambiguous++;
    }
    M->late_starts++;
    if (M->late_start_fault) {
      post_fault(FLT_LATE_START, l, frame, frame + 1);
    }
  } else if (s->cmd.op != LCMD_ARM && ln->n_starts > 0 &&
             ln->start_late[ln->n_starts - 1] > due) {
    M->ambiguous++;
  }
  if (s->cmd.op == LCMD_SPLIT) {
    lane_t *p = &M->lane[s->cmd.partner];
    p->reserved_by = l;
    p->reserved_until = frame + ln->frames_total + SETTLE_FRAMES;
  }
  stage_drop(ln);
}

/* Trajectory frames, then the settle frames at the endpoint */
static int lane_eval(const lane_t *ln, int64_t frame)
{
  if (cam_correcting((int)(ln - M->lane), frame)) {
    return 1;
  }
  return ln->playing && frame >= ln->f_start &&
         frame <= ln->f_start + ln->frames_total + SETTLE_FRAMES;
}

/* Ends of the last settle frames at the sample point of a frame */
static void lanes_settle(int64_t frame)
{
  int l;

  for (l = 0; l < N_LANES; l++) {
    lane_t *ln = &M->lane[l];

    /* end of the last settle frame */
    if (ln->playing &&
        frame == ln->f_start + ln->frames_total + SETTLE_FRAMES + 1) {
      ref_end(ln->bank, 16 * frame);
      ln->playing = 0;
      ln->state = LANE_HOLD;
      if (ln->desc.kind == KIND_EXIT) {
        int j;
        for (j = 0; j < N_JUNC; j++) {
          if (M->junc_owner[j] == l) {
            M->junc_owner[j] = -1;
          }
        }
      }
      if (ln->split_partner >= 0) {
        lane_t *p = &M->lane[ln->split_partner];
        int e;
        for (e = ln->desc.part_lo; e <= ln->desc.part_hi && e < N_ELEC;
             e++) {
          if (M->elec_owner[e] == l) {
            M->elec_owner[e] = ln->split_partner;
          }
        }
        p->state = LANE_HOLD;
        cam_split(l, ln->split_partner, frame);
        p->x = ln->desc.part_end;
        p->vel = 0;
        p->reserved_by = -1;
        p->reserved_end = 16 * frame;
        ln->split_partner = -1;
      }
    }
  }
}

/* Buffered lane commands that found room, taken at once by idle lanes */
static void lanes_drain(int64_t tick)
{
  do {
    lanes_take(tick);
  } while (cmd_buf_send(UNIT_LANE, tick));
}

/* Decisions, releases and starts at the sample point of a frame, after
 * the grants of arbitrate */
static void lanes_sample(int64_t frame)
{
  int l;
  int64_t tick = 16 * frame;

  for (l = 0; l < N_LANES; l++) {
    lane_t *ln = &M->lane[l];
    staged_t *s = &ln->staged;
    int64_t ts_frame;
    if (!s->valid) {
      continue;
    }

    /* Armed lane waiting for its decision, granted or not. A decision
       always comes before the window that overwrites its entry can
       leave the buffer, so it is looked at first. */
    if (s->cmd.op == LCMD_ARM && s->arm_choice < 0) {
      int result = RES_NONE;
      int64_t lo = 0;
      int64_t hi = 0;
      int known = arm_decision(&s->cmd, tick + 1, &result, &lo, &hi);
      int select = result == RES_BRIGHT || result == RES_DARK;

      /* A selection counts from the tick after the broadcast, while a
         disarm ends the bank reference in the broadcast tick itself, so
         one broadcast in the tick of the sample point already frees the
         bank for a swap there. */
      if (known && select && lo + ARM_TICKS > tick) {
        known = 0;
      }
      if (known && !select) {
        if (hi + 1 > tick) {
          M->ambiguous++;
        }
        /* the fault may be stamped from the decision's frame on */
        post_fault(FLT_ARM_NO_DECISION, l, lo / 16, frame + 1);
        ref_end(s->bank, hi + 1);
        stage_drop(ln);
        continue;
      }
      if (known) {
        if ((lo + ARM_TICKS) / 16 != (hi + ARM_TICKS) / 16) {
          M->ambiguous++;
        }
        s->arm_ready_tick = hi + ARM_TICKS;
        s->arm_choice = result == RES_BRIGHT ? 0 : 1;
      } else if (arm_lost(&s->cmd, tick)) {
        /* Overwritten by a window that left the buffer in the frame
           before, after the arbiter's snapshot for this sample point,
           so the request still took part in this frame's arbitration. */
        post_fault(FLT_RESULT_LOST, s->cmd.arm_channel, frame - 1,
                   frame + 1);
        ref_end(s->bank, tick);
        stage_drop(ln);
        continue;
      }
    }

    /* a start that the later ends of these ranges would move is kept as
       a range of frames (lane_go) */
    ts_frame = tick_frame_ceil(s->cmd.ts_lo);
    if (frame < ts_frame || ln->playing) {
      continue;
    }
    if (s->cmd.op == LCMD_RELEASE) {
      ln->left_frame = frame;
      cam_clear(l, tick);
      release_all(l);
      ln->state = LANE_IDLE;
      ln->has_primitive = 0;
      stage_drop(ln);
      continue;
    }
    if (!s->granted || tick < s->start_tick) {
      continue;
    }
    if (s->cmd.op == LCMD_ARM) {
      if (s->arm_choice < 0) {
        continue;
      }
      lane_go(l, s->arm_choice, frame);
    } else {
      lane_go(l, 0, frame);
    }
  }
  lanes_drain(tick);
}

/* ============================================================================
 * Frame datapath
 * ============================================================================
 */

static void locate_lane(int l, int64_t frame)
{
  lane_t *ln = &M->lane[l];
  desc_t *d = &ln->desc;
  int outside = bcy_model_locate(ln->x + cam_trim_located(l, frame),
                                 d->origin,
                                 d->pitch, d->length,
                                 d->recip, d->shift, d->segments,
                                 &ln->loc_k, &ln->loc_u);
  ln->loc_outside = outside;
  if (outside && !ln->outside_reported) {
    ln->outside_reported = 1;
    post_fault(FLT_OUTSIDE_GRID, l, frame - 2, frame + 1);
  }
}

/* Double-precision spline value at the exact position, in codes */
static double eval_double(const lane_t *ln, const coef_t *row)
{
  const desc_t *d = &ln->desc;
  i128 dx = (i128)ln->x +
            (i128)cam_trim_located((int)(ln - M->lane), M->cur_frame) -
            (i128)d->origin;
  double t = 0.0;
  if (dx >= 0 && dx <= (i128)d->length) {
    i128 k = dx / (i128)d->pitch;
    if (k >= d->segments) {
      t = 0.0;
    } else {
      i128 rem = dx - k * (i128)d->pitch;
      t = (double)(int64_t)rem / (double)d->pitch;
    }
  }
  return ((double)row->a + t * ((double)row->b +
          t * ((double)row->c + t * (double)row->d))) / 256.0;
}

/* Trajectory faults of a frame, lane masks of its short frames and missed
 * endpoints. SHORT_SEGMENT is raised in the fan-out cycle and ENDPOINT two
 * ticks later, when the source has passed on two short frames at most, so
 * any later short frames wait behind the endpoints. Short frames go in
 * round-robin order from the lane after the one posted last. */
static void traj_faults(int64_t frame, int shorts, int ends)
{
  int order[N_LANES];
  int count = 0;
  int i;

  for (i = 1; i <= N_LANES; i++) {
    int l = (M->short_last + i) % N_LANES;
    if ((shorts >> l) & 1) {
      order[count++] = l;
    }
  }

  for (i = 0; i < count && i < 2; i++) {
    post_fault(FLT_SHORT_SEGMENT, order[i], frame, frame + 1);
  }
  for (i = 0; i < N_LANES; i++) {
    if ((ends >> i) & 1) {
      post_fault(FLT_ENDPOINT, i, frame, frame + 1);
    }
  }
  for (i = 2; i < count; i++) {
    post_fault(FLT_SHORT_SEGMENT, order[i], frame, frame + 1 + i / 4);
  }
  if (count > 0) {
    M->short_last = order[count - 1];
  }
}

/* An electrode rests when its owner does not evaluate it, its history is
 * not empty and bank P gives it a coupling term */
static int coupled(const cal_t *cal)
{
  int t;
  for (t = 0; t < N_TERMS; t++) {
    if (cal->term_coef[t] != 0) {
      return 1;
    }
  }
  return 0;
}

/* Counts the swap as ambiguous when a code of this frame depends on whether
 * it has been applied: an electrode that rests in either bank, or the rest
 * value of an electrode without history that an evaluated code mixes in. */
static void swap_check(const int *kind, const int *bank_of)
{
  int e;
  int t;
  for (e = 0; e < N_ELEC; e++) {
    int same = memcmp(&M->cal[0][e], &M->cal[1][e], sizeof(cal_t)) == 0;
    if (kind[e] != ELEC_EVALUATED && M->elec_owner[e] >= 0 && M->depth[e] > 0 &&
        !same && (coupled(&M->cal[0][e]) || coupled(&M->cal[1][e]))) {
      swap_ambiguous();
      return;
    }
    if (kind[e] != ELEC_EVALUATED) {
      continue;
    }
    for (t = 0; t < N_TERMS; t++) {
      const cal_t *c = &M->cal[bank_of[e]][e];
      int j = e + c->term_offset[t];
      if (c->term_coef[t] != 0 && j >= 0 && j < N_ELEC && M->depth[j] == 0 &&
          M->cal[0][j].rest != M->cal[1][j].rest) {
        swap_ambiguous();
        return;
      }
    }
  }
}

static void frame_datapath(int64_t frame)
{
  int l;
  int e;
  int16_t *code = &M->out_code[frame * N_ELEC];
  double *value = &M->out_value[frame * N_ELEC];
  uint8_t *flags = &M->out_flags[frame * N_ELEC];
  int active = 0;
  int shorts = 0;
  int ends = 0;
  int clamp_faults = 0;
  int clamp_code[N_ELEC];
  int clamp_elec[N_ELEC];
  int kind[N_ELEC];
  int bank_of[N_ELEC];
  int64_t h[N_ELEC];
  int64_t n[N_ELEC];
  double hd[N_ELEC];
  double nd[N_ELEC];
  int8_t *terms_offset = &M->out_term_offset[frame * N_ELEC * N_TERMS];
  int16_t *terms_coef = &M->out_term_coef[frame * N_ELEC * N_TERMS];

  for (e = 0; e < N_ELEC; e++) {
    value[e] = NAN;
    flags[e] = (uint8_t)((M->rec_bank[e] < 0 ? M->bank : M->rec_bank[e]) << 5);
  }

  if (M->aborted && swap_unsure(16 * frame)) {
    swap_ambiguous();
  }
  if (M->aborted) {
    int done = 1;
    for (e = 0; e < N_ELEC; e++) {
      cal_t *c = &M->cal[M->bank][e];
      int v = M->last[e];
      if (v < c->safe) {
        v = (int)imin64((int64_t)v + c->step, c->safe);
      } else if (v > c->safe) {
        v = (int)imax64((int64_t)v - c->step, c->safe);
      }
      M->last[e] = v;
      code[e] = (int16_t)v;
      if (v != c->safe) {
        done = 0;
      }
    }
    if (done && !M->abort_done) {
      M->abort_done = 1;
      M->abort_done_tick = 16 * frame + ABORT_DONE_TICK;
      if (M->n_aborts > 0) {
        M->aborts[M->n_aborts - 1].done = M->abort_done_tick;
      }
    }
    for (l = 0; l < N_LANES; l++) {
      M->out_pos[frame * N_LANES + l] = M->lane[l].x;
      M->out_vel[frame * N_LANES + l] = 0;
    }
    M->out_active[frame] = 0;
    return;
  }

  /* This frame's jump, kept until the frame has been evaluated. The
     velocity is the position change to the next frame. */
  for (l = 0; l < N_LANES; l++) {
    lane_t *ln = &M->lane[l];
    if (ln->playing && frame >= ln->f_start &&
        frame <= ln->f_start + ln->frames_total) {
      int done;
      int taken;
      traj_get(ln, &ln->next);
      taken = traj_frame(&ln->next, M->seg[ln->bank], ln->rate, &done);
      ln->vel = (int64_t)((uint64_t)ln->next.x - (uint64_t)ln->x);
      if (taken > 0 && done &&
          frame + 1 != ln->f_start + ln->frames_total) {
        warn("lane %d ends its steps in frame %lld, planned %lld", l,
             (long long)frame, (long long)(ln->f_start + ln->frames_total));
      }
      if (taken > 0 && taken < ln->rate && !done && !ln->short_reported) {
        ln->short_reported = 1;
        shorts |= 1 << l;
      }
      if (frame == ln->f_start + ln->frames_total &&
          ln->x != ln->desc.endpoint) {
        ends |= 1 << l;
      }
      locate_lane(l, frame);
    } else {
      ln->vel = 0;
      if (cam_correcting(l, frame)) {
        locate_lane(l, frame);
      }
    }
    ln->frame_x = ln->x;
    ln->frame_vel = ln->vel;
    M->out_pos[frame * N_LANES + l] = ln->x;
    M->out_vel[frame * N_LANES + l] = ln->vel;
  }
  traj_faults(frame, shorts, ends);

  /* Horner values of the evaluated electrodes, and the resting ones */
  for (e = 0; e < N_ELEC; e++) {
    int o = M->elec_owner[e];
    lane_t *ln;
    desc_t *d;
    int p = e % N_PIPES;
    int s = e / N_PIPES;
    int rank;
    int row;
    coef_t *cf;

    kind[e] = ELEC_HELD;
    if (o < 0) {
      continue;
    }
    ln = &M->lane[o];
    if (!lane_eval(ln, frame)) {
      if (M->depth[e] > 0 && coupled(&M->cal[M->bank][e])) {
        kind[e] = ELEC_RESTING;
        bank_of[e] = M->bank;
        h[e] = M->hl[e];
        hd[e] = M->hl_d[e];
      }
      continue;
    }
    d = &ln->desc;

    /* Owned outside the window being played, which no grant should give:
     * held, and counted */
    if (e < d->win_lo || e > d->win_hi) {
      M->ambiguous++;
      continue;
    }
    active = 1;
    rank = s - ((d->win_lo + 15 - p) >> 4);
    row = (d->row_base[p] + rank * (d->segments + 1) + ln->loc_k) &
          (COEF_ROWS - 1);
    cf = &M->coef[ln->bank][p][row];
    kind[e] = ELEC_EVALUATED;
    bank_of[e] = ln->bank;
    h[e] = bcy_model_horner(cf->a, cf->b, cf->c, cf->d, ln->loc_u);
    hd[e] = eval_double(ln, cf);
  }

  if (swap_unsure(16 * frame)) {
    swap_check(kind, bank_of);
  }

  /* neighbor values, in Horner units */
  for (e = 0; e < N_ELEC; e++) {
    if (kind[e] == ELEC_EVALUATED) {
      n[e] = h[e];
      nd[e] = hd[e];
    } else if (M->depth[e] > 0) {
      n[e] = M->hl[e];
      nd[e] = M->hl_d[e];
    } else {
      n[e] = (int64_t)M->cal[M->bank][e].rest * (1 << GUARD_BITS);
      nd[e] = (double)M->cal[M->bank][e].rest;
    }
  }

  /* mixing and post-processing */
  for (e = 0; e < N_ELEC; e++) {
    cal_t *cal;
    int64_t w;
    int clamp = 0;
    int c2;
    int t;
    double wd;
    double hpd1;
    double hpd2;
    double y;

    if (kind[e] == ELEC_HELD) {
      code[e] = (int16_t)M->last[e];
      continue;
    }
    cal = &M->cal[bank_of[e]][e];
    w = h[e] + sra64(mix_sum(e, cal->term_offset, cal->term_coef, n),
                     COUPLE_FRAC);
    c2 = bcy_model_post(w, M->hp1[e], M->hp2[e], M->depth[e], cal->f0,
                        cal->f1, cal->f2, cal->gain, cal->offset,
                        cal->code_min, cal->code_max, M->last[e], cal->step,
                        &clamp);

    /* double path, same history rule */
    wd = hd[e] + mix_double(e, cal->term_offset, cal->term_coef, nd);
    hpd1 = M->depth[e] >= 1 ? M->hp1_d[e] : wd;
    hpd2 = M->depth[e] >= 2 ? M->hp2_d[e] : hpd1;
    y = ((double)cal->f0 * wd + (double)cal->f1 * hpd1 +
         (double)cal->f2 * hpd2) / 32768.0;
    value[e] = (double)cal->gain * y / 32768.0 + (double)cal->offset;

    if (clamp) {
      M->clamp_count++;
      if (!M->sticky[e]) {
        clamp_code[clamp_faults] = clamp == 1 ? FLT_WINDOW_CLAMP
                                              : FLT_STEP_CLAMP;
        clamp_elec[clamp_faults++] = e;
      }
      M->sticky[e] = 1;
    }
    flags[e] = (uint8_t)((kind[e] == ELEC_EVALUATED ? FLAG_EVALUATED
                                                     : FLAG_RESTED) |
                         (clamp << 1) | (M->depth[e] << 3) |
                         (bank_of[e] << 5));
    for (t = 0; t < N_TERMS; t++) {
      terms_offset[e * N_TERMS + t] = (int8_t)cal->term_offset[t];
      terms_coef[e * N_TERMS + t] = (int16_t)cal->term_coef[t];
    }
    M->rec_bank[e] = bank_of[e];
    M->last[e] = c2;
    M->hp2[e] = M->hp1[e];
    M->hp1[e] = w;
    M->hp2_d[e] = M->hp1_d[e];
    M->hp1_d[e] = wd;
    if (M->depth[e] < 2) {
      M->depth[e]++;
    }
    if (kind[e] == ELEC_EVALUATED) {
      M->hl[e] = h[e];
      M->hl_d[e] = hd[e];
    }
    code[e] = (int16_t)c2;
  }
  M->out_active[frame] = (uint8_t)active;

  /* The clamp faults of a frame leave one a cycle, in an order that the
   * testbench does not check, so each gets the window of the last. A
   * CTRL.CLAMP_CLEAR can land before an electrode's post-processing of the
   * frame it was written in, so the faults after it may carry that frame. */
  for (e = 0; e < clamp_faults; e++) {
    post_fault(clamp_code[e], clamp_elec[e],
               frame == M->clear_frame + 1 ? M->clear_frame : frame,
               frame + 2 + (clamp_faults - 1) / 16);
    M->clamp_wait[clamp_elec[e]] = frame + 2 + (clamp_faults - 1) / 16;
  }

  /* step to the next frame */
  for (l = 0; l < N_LANES; l++) {
    lane_t *ln = &M->lane[l];
    if (!ln->playing || frame < ln->f_start ||
        frame > ln->f_start + ln->frames_total) {
      continue;
    }
    traj_put(ln, &ln->next);
  }
}

/* ============================================================================
 * Abort
 * ============================================================================
 */

static void abort_start(int64_t frame)
{
  abort_rec_t *a;
  int l;
  int ch;
  int e;
  M->abort_req = 0;
  M->aborted = 1;
  for (l = 0; l < N_LANES; l++) {
    if (cam_correcting(l, frame)) {
      ref_end(M->lane[l].bank, 16 * frame);
    }
  }
  cam_abort(frame);
  M->abort_done = 0;
  M->abort_done_tick = NEVER;
  M->abort_frame = frame;
  M->aborts = (abort_rec_t *)grow(M->aborts, &M->cap_aborts, M->n_aborts,
                                  sizeof *M->aborts);
  a = &M->aborts[M->n_aborts++];
  a->req = M->abort_req_tick;
  a->req_margin = M->abort_req_exact ? 0 : 16;
  M->abort_req_exact = 0;
  a->start = 16 * frame;
  a->done = NEVER;
  a->end_lo = NEVER;
  a->end_hi = NEVER;
  for (l = 0; l < N_LANES; l++) {
    a->first_cmd[l] = NEVER;
  }
  M->seq_running = 0;
  memset(M->cmd_buf_n, 0, sizeof M->cmd_buf_n);
  memset(M->cmd_buf_leave, 0, sizeof M->cmd_buf_leave);
  memset(M->cmd_buf_leave_hi, 0, sizeof M->cmd_buf_leave_hi);
  for (l = 0; l < N_LANES; l++) {
    lane_t *ln = &M->lane[l];
    if (ln->staged.valid && ln->staged.cmd.op != LCMD_RELEASE) {
      ref_end(ln->staged.bank, 16 * frame);
    }
    if (ln->playing) {
      ref_end(ln->bank, 16 * frame);
    }
    ln->qcount = 0;
    stage_drop(ln);
    ln->playing = 0;
    ln->state = LANE_ABORT;
    ln->vel = 0;
  }
  zone_abort(16 * frame);

  /* Windows still in the sequencer's buffer are dropped unchecked, and
     every undecided window that has left ends ABORTED */
  for (ch = 0; ch < N_DET; ch++) {
    chan_t *c = &M->chan[ch];
    int i;
    for (i = 0; i < c->n; i++) {
      win_t *w = &c->win[i];
      rentry_t *r = &M->rfile[ch][w->number & 3];
      if (w->leave_lo >= 16 * frame) {
        continue;
      }
      if (w->leave_hi >= 16 * frame) {
        M->ambiguous++;
      }
      if (!w->checked) {
        late_check(UNIT_WINDOW, w->leave_lo, w->leave_hi, w->ts_lo,
                   w->ts_hi);
      }
      if (w->decided) {
        continue;
      }
      if (r->window == w->number) {
        r->state = RES_ABORTED;
        r->tick_lo = 16 * frame;
        r->tick_hi = 16 * frame + 4;
      }
      post_result(ch, w->number, RES_ABORTED, 16 * frame, 16 * frame + 4);
    }
    c->n = 0;
    c->prev_end = 0;
    c->deferred = 0;
  }
  for (ch = 0; ch < N_TTL; ch++) {
    M->ttl_qn[ch] = 0;
    if (M->ttl_level[ch] != M->ttl[ch].safe) {
      M->ttl_level[ch] = M->ttl[ch].safe;
      post_edge(ch, M->ttl[ch].safe, 16 * frame, 16 * frame + 4);
    }
  }
  for (e = 0; e < N_ELEC; e++) {
    M->depth[e] = 0;
    M->rec_bank[e] = -1;
  }
}

static void abort_clear(void)
{
  int l;
  for (l = 0; l < N_LANES; l++) {
    lane_t *ln = &M->lane[l];
    release_all(l);
    ln->state = LANE_IDLE;
    ln->qcount = 0;
    ln->has_primitive = 0;
    ln->reserved_by = -1;
    stage_drop(ln);
  }
  M->aborted = 0;
  M->abort_done = 0;
  cam_clear(-1, M->write_lo + 2);
  if (M->n_aborts > 0) {
    M->aborts[M->n_aborts - 1].end_lo = M->write_lo + 2;
    M->aborts[M->n_aborts - 1].end_hi = M->write_hi + 2 +
                                        (M->write_exact ? 0 : WRITE_SLACK);
  }
}

/* ============================================================================
 * Frame loop
 * ============================================================================
 */

static void commit_copy(void)
{
  memcpy(M->zone, M->zone_sh, sizeof M->zone);
  memcpy(M->ttl, M->ttl_sh, sizeof M->ttl);
  M->abort_en = M->abort_en_sh;
  cam_commit();
  M->commit_pending = 0;
}

/* Camera correction at the sample point, after its swaps */
static void cam_frame(int64_t f)
{
  cam_lane_status_t st[N_LANES];
  int l;
  for (l = 0; l < N_LANES; l++) {
    lane_t *ln = &M->lane[l];
    if (M->bank != M->cam_bank) {
      ln->bank_current = 0;
    }
    st[l].correctable = ln->state == LANE_HOLD && !ln->playing &&
                        ln->qcount == 0 && !ln->staged.valid &&
                        ln->bank_current && ln->has_primitive;

    /* not yet at the sample point that ends the last settle frame */
    if (ln->has_primitive &&
        f == ln->f_start + ln->frames_total + SETTLE_FRAMES + 1) {
      st[l].correctable = 0;
    }

    /* A merge donor meets every rule of a correctable lane, but a play
       there would race the merge, so the model refuses it. The case is
       counted only where a play would start or a record is decided. */
    if (st[l].correctable && ln->reserved_by >= 0) {
      st[l].correctable = 0;
      M->ambiguous += cam_would_correct(l, f);
    }
    st[l].leave = ln->left_frame == f && f > 0;
    st[l].idle = ln->state == LANE_IDLE;
    st[l].x = ln->x;
  }
  M->cam_bank = M->bank;
  cam_sample(f, st, M->aborted);
}

static void run_model(void)
{
  int64_t f;
  int l;

  /* set-up before the first timed operation */
  script_advance(0, 1);
  if (M->commit_pending) {
    commit_copy();
  }

  for (f = 0; f < M->frames; f++) {
    int64_t tick = 16 * f;
    M->cur_frame = f;

    script_advance(tick, 0);
    tick_load_due(tick);
    seq_advance(tick);
    ttl_advance(tick);

    if (!M->aborted) {
      lanes_settle(f);
      lanes_take(0);
      lanes_drain(tick);
    }
    if (M->commit_pending) {
      commit_copy();
    }
    /* Drops and DEADLOCK of the frame before land ahead of an abort at
       this sample point, and their faults can request it themselves */
    if (!M->aborted) {
      arbitrate(f);
    }
    if (M->abort_req && M->abort_req_tick < tick) {
      abort_start(f);
    }
    /* Swaps come after the sample point's grants, starts and drops, so
       a reference that a drop ends there no longer holds the swap back,
       while staging at the sample point latches the bank from before. */
    M->sample_bank = M->bank;
    M->sample_tick = tick;
    if (!M->aborted) {
      lanes_sample(f);
    }
    if (!M->aborted) {
      int ended = cam_settle(f);
      for (l = 0; l < N_LANES; l++) {
        if ((ended >> l) & 1) {
          ref_end(M->lane[l].bank, tick);
        }
      }
    }
    dma_service(f, 0, 1);
    cam_frame(f);
    for (l = 0; l < N_LANES; l++) {
      if (M->lane[l].reserved_by >= 0 && M->lane[l].reserved_until >= 0 &&
          f > M->lane[l].reserved_until) {
        M->lane[l].reserved_by = -1;
      }
    }
    frame_datapath(f);
    if (!M->aborted) {
      readout_frame(f);
    }
    M->readout_done = f;
    if (!M->aborted) {
      cmd_buf_send(UNIT_WINDOW, tick);
    }
  }
  seq_advance(16 * M->frames);
  ttl_advance(16 * M->frames + 1000000);
  for (f = 0; f < N_DET; f++) {
    chan_check_late((int)f, 16 * M->frames);
  }
}

/* ============================================================================
 * Sorting of the output lists
 * ============================================================================
 */

static int cmp_result(const void *pa, const void *pb)
{
  const result_rec_t *a = (const result_rec_t *)pa;
  const result_rec_t *b = (const result_rec_t *)pb;
  if (a->tick_lo != b->tick_lo) return a->tick_lo < b->tick_lo ? -1 : 1;
  return a->channel - b->channel;
}

static int cmp_edge(const void *pa, const void *pb)
{
  const ttl_edge_t *a = (const ttl_edge_t *)pa;
  const ttl_edge_t *b = (const ttl_edge_t *)pb;
  if (a->tick_lo != b->tick_lo) return a->tick_lo < b->tick_lo ? -1 : 1;
  return a->channel - b->channel;
}

static int cmp_fault(const void *pa, const void *pb)
{
  const fault_rec_t *a = (const fault_rec_t *)pa;
  const fault_rec_t *b = (const fault_rec_t *)pb;
  if (a->frame_lo != b->frame_lo) return a->frame_lo < b->frame_lo ? -1 : 1;
  return a->order < b->order ? -1 : 1;
}

/* ============================================================================
 * DPI-C entry points
 * ============================================================================
 */

void bcy_model_close(void)
{
  cam_close();
  if (!M) {
    return;
  }
  free(M->host);
  free(M->regs);
  free(M->pulses);
  free(M->counted);
  free(M->out_code);
  free(M->out_pos);
  free(M->out_vel);
  free(M->out_value);
  free(M->line_plan);
  free(M->poles);
  free(M->out_flags);
  free(M->out_term_offset);
  free(M->out_term_coef);
  free(M->out_active);
  free(M->results);
  free(M->edges);
  free(M->faults);
  free(M->ro_faults);
  free(M->aborts);
  free(M);
  M = NULL;
}

static void cam_post_result(int lane, int64_t window, int result,
                            int64_t lo, int64_t hi)
{
  post_result(CAM_SOURCE + lane, window, result, lo, hi);
}

static int cam_lane_pos(int frame, int lane, int64_t *pos)
{
  int64_t vel;
  return bcy_model_lane_pos(frame, lane, pos, &vel);
}

int bcy_model_open(const char *case_dir)
{
  int l;
  int e;
  bcy_model_close();
  model_error[0] = 0;
  M = (model_t *)calloc(1, sizeof *M);
  if (!M) {
    set_error("out of memory");
    return -1;
  }
  snprintf(M->dir, sizeof M->dir, "%s", case_dir);
  if (read_case_txt() || read_host() || read_regs() || read_pulses() ||
      read_line_plan() || read_poles()) {
    fprintf(stderr, "bcy_model: %s\n", model_error);
    return -1;
  }
  M->out_code = (int16_t *)calloc((size_t)M->frames * N_ELEC, sizeof(int16_t));
  M->out_value = (double *)calloc((size_t)M->frames * N_ELEC, sizeof(double));
  M->out_flags = (uint8_t *)calloc((size_t)M->frames * N_ELEC, 1);
  M->out_term_offset = (int8_t *)calloc((size_t)M->frames * N_ELEC * N_TERMS,
                                        sizeof(int8_t));
  M->out_term_coef = (int16_t *)calloc((size_t)M->frames * N_ELEC * N_TERMS,
                                       sizeof(int16_t));
  M->out_active = (uint8_t *)calloc((size_t)M->frames, 1);
  M->out_pos = (int64_t *)calloc((size_t)M->frames * N_LANES, sizeof(int64_t));
  M->out_vel = (int64_t *)calloc((size_t)M->frames * N_LANES, sizeof(int64_t));
  if (!M->out_code || !M->out_value || !M->out_flags || !M->out_active ||
      !M->out_pos || !M->out_vel || !M->out_term_offset ||
      !M->out_term_coef) {
    set_error("out of memory for %lld frames", (long long)M->frames);
    return -1;
  }
  for (l = 0; l < N_LANES; l++) {
    M->lane[l].reserved_by = -1;
    M->lane[l].split_partner = -1;
  }
  M->readout_done = -1;
  for (e = 0; e < N_ELEC; e++) {
    M->elec_owner[e] = -1;
    M->rec_bank[e] = -1;
  }
  for (e = 0; e < N_JUNC; e++) {
    M->junc_owner[e] = -1;
  }
  M->dma_err_addr = bcy_model_param("dma_err_addr");
  M->clear_frame = -2;
  for (l = 0; l < N_LANES; l++) {
    M->lane[l].left_frame = -1;
  }
  {
    cam_host_t host;
    host.post_result = cam_post_result;
    host.post_fault = post_fault;
    host.ttl_edge = bcy_model_ttl_edge;
    host.ttl_count = bcy_model_ttl_count;
    host.lane_pos = cam_lane_pos;
    if (cam_open(case_dir, bcy_model_param("clock_ps"), &host)) {
      set_error("cannot read %s/camera.txt", case_dir);
      fprintf(stderr, "bcy_model: %s\n", model_error);
      return -1;
    }
    cam_frames(M->frames);
  }

  run_model();
  if (model_error[0]) {
    fprintf(stderr, "bcy_model: %s\n", model_error);
    return -1;
  }

  qsort(M->results, (size_t)M->n_results, sizeof *M->results, cmp_result);
  qsort(M->edges, (size_t)M->n_edges, sizeof *M->edges, cmp_edge);
  qsort(M->faults, (size_t)M->n_faults, sizeof *M->faults, cmp_fault);
  return 0;
}

const char *bcy_model_error(void) { return model_error; }

const char *bcy_model_name(void) { return M ? M->name : ""; }

int64_t bcy_model_run_ticks(void)
{
  if (!M) return 0;
  return M->run_ticks > 0 ? M->run_ticks : 16 * M->frames + 64;
}

int bcy_model_frames(void) { return M ? (int)M->frames : 0; }

int64_t bcy_model_param(const char *key)
{
  int i;
  if (!M) return -1;
  for (i = 0; i < M->n_params; i++) {
    if (!strcmp(M->param_key[i], key)) {
      return M->param_val[i];
    }
  }
  return -1;
}

int bcy_model_host_word(int64_t addr, int part)
{
  int64_t off;
  if (!M || part < 0 || part > 7) return 0;
  off = (addr - M->host_base) / 32;
  if (addr < M->host_base || off >= M->host_words) return 0;
  return (int)(uint32_t)(M->host[off][part >> 1] >> (32 * (part & 1)));
}

int bcy_model_reg_count(void) { return M ? M->n_regs : 0; }

int bcy_model_reg_op(int index, int *kind, int *addr, int *data, int *mask,
                     int64_t *value)
{
  reg_op_t *r;
  if (!M || index < 0 || index >= M->n_regs) return -1;
  r = &M->regs[index];
  *kind = r->kind;
  *addr = r->addr;
  *data = r->data;
  *mask = r->mask;
  *value = r->value;
  return 0;
}

int bcy_model_pulse_count(void) { return M ? M->n_pulses : 0; }

int bcy_model_pulse(int index, int *channel, int64_t *rise_ps,
                    int64_t *fall_ps)
{
  if (!M || index < 0 || index >= M->n_pulses) return -1;
  *channel = M->pulses[index].channel;
  *rise_ps = M->pulses[index].rise_ps;
  *fall_ps = M->pulses[index].fall_ps;
  return 0;
}

int bcy_model_code(int frame, int elec)
{
  if (!M || frame < 0 || frame >= M->frames || elec < 0 || elec >= N_ELEC)
    return BCY_MODEL_NO_CODE;
  return M->out_code[(int64_t)frame * N_ELEC + elec];
}

int bcy_model_evaluated(int frame, int elec)
{
  if (!M || frame < 0 || frame >= M->frames || elec < 0 || elec >= N_ELEC)
    return 0;
  return M->out_flags[(int64_t)frame * N_ELEC + elec] & 1;
}

int bcy_model_rested(int frame, int elec)
{
  if (!M || frame < 0 || frame >= M->frames || elec < 0 || elec >= N_ELEC)
    return 0;
  return (M->out_flags[(int64_t)frame * N_ELEC + elec] & FLAG_RESTED) != 0;
}

int bcy_model_term(int frame, int elec, int t, int *offset, int *coef)
{
  int64_t i;
  if (!M || frame < 0 || frame >= M->frames || elec < 0 || elec >= N_ELEC ||
      t < 0 || t >= N_TERMS)
    return -1;
  i = ((int64_t)frame * N_ELEC + elec) * N_TERMS + t;
  *offset = M->out_term_offset[i];
  *coef = M->out_term_coef[i];
  return 0;
}

int bcy_model_clamped(int frame, int elec)
{
  if (!M || frame < 0 || frame >= M->frames || elec < 0 || elec >= N_ELEC)
    return 0;
  return (M->out_flags[(int64_t)frame * N_ELEC + elec] >> 1) & 3;
}

int bcy_model_cal_bank(int frame, int elec)
{
  if (!M || frame < 0 || frame >= M->frames || elec < 0 || elec >= N_ELEC)
    return -1;
  return (M->out_flags[(int64_t)frame * N_ELEC + elec] >> 5) & 1;
}

int bcy_model_depth(int frame, int elec)
{
  uint8_t flags;
  if (!M || frame < 0 || frame >= M->frames || elec < 0 || elec >= N_ELEC)
    return -1;
  flags = M->out_flags[(int64_t)frame * N_ELEC + elec];
  return (flags & (FLAG_EVALUATED | FLAG_RESTED)) ? (flags >> 3) & 3 : -1;
}

double bcy_model_value(int frame, int elec)
{
  if (!M || frame < 0 || frame >= M->frames || elec < 0 || elec >= N_ELEC)
    return NAN;
  return M->out_value[(int64_t)frame * N_ELEC + elec];
}

double bcy_model_line(int frame, int elec)
{
  if (!M || !M->line_plan || frame < 0 || frame >= M->frames || elec < 0 ||
      elec >= N_ELEC)
    return NAN;
  return M->line_plan[(int64_t)frame * N_ELEC + elec];
}

int bcy_model_cal_poles(int f0, int f1, int f2, int gain, int offset,
                        double *p1, double *p2)
{
  int i;
  if (!M) return -1;
  for (i = 0; i < M->n_poles; i++) {
    const pole_rec_t *r = &M->poles[i];
    if (r->f0 == f0 && r->f1 == f1 && r->f2 == f2 && r->gain == gain &&
        r->offset == offset) {
      *p1 = r->p1;
      *p2 = r->p2;
      return 0;
    }
  }
  return -1;
}

int bcy_model_frame_active(int frame)
{
  if (!M || frame < 0 || frame >= M->frames) return 0;
  return M->out_active[frame];
}

int bcy_model_result_count(void) { return M ? M->n_results : 0; }

int bcy_model_result(int index, int *channel, int *window, int *result,
                     int64_t *tick_lo, int64_t *tick_hi)
{
  result_rec_t *r;
  if (!M || index < 0 || index >= M->n_results) return -1;
  r = &M->results[index];
  *channel = r->channel;
  *window = r->window;
  *result = r->result;
  *tick_lo = r->tick_lo;
  *tick_hi = r->tick_hi;
  return 0;
}

int bcy_model_ttl_count(void) { return M ? M->n_edges : 0; }

int bcy_model_ttl_edge(int index, int *channel, int *level,
                       int64_t *tick_lo, int64_t *tick_hi)
{
  ttl_edge_t *e;
  if (!M || index < 0 || index >= M->n_edges) return -1;
  e = &M->edges[index];
  *channel = e->channel;
  *level = e->level;
  *tick_lo = e->tick_lo;
  *tick_hi = e->tick_hi;
  return 0;
}

int bcy_model_ttl_final(int channel)
{
  if (!M || channel < 0 || channel >= N_TTL) return 0;
  return M->ttl_level[channel];
}

int bcy_model_fault_count(void) { return M ? M->n_faults : 0; }

int bcy_model_fault(int index, int *code, int *fault_index, int *frame_lo,
                    int *frame_hi)
{
  fault_rec_t *f;
  if (!M || index < 0 || index >= M->n_faults) return -1;
  f = &M->faults[index];
  *code = f->code;
  *fault_index = f->index;
  /* records carry the block's frame numbers, which follow a tick load */
  *frame_lo = (int)(f->frame_lo + f->shift);
  *frame_hi = (int)(f->frame_hi + f->shift);
  return 0;
}

int bcy_model_lane_pos(int frame, int lane, int64_t *pos, int64_t *vel)
{
  if (!M || frame < 0 || frame >= M->frames || lane < 0 || lane >= N_LANES) {
    return -1;
  }
  *pos = M->out_pos[(int64_t)frame * N_LANES + lane];
  *vel = M->out_vel[(int64_t)frame * N_LANES + lane];
  return 0;
}

int64_t bcy_model_end_pos(int lane)
{
  if (!M || lane < 0 || lane >= N_LANES) return 0;
  return M->lane[lane].x;
}

int bcy_model_end_state(int lane)
{
  if (!M || lane < 0 || lane >= N_LANES) return 0;
  return M->lane[lane].state;
}

int bcy_model_lane_start_count(int lane)
{
  if (!M || lane < 0 || lane >= N_LANES) return 0;
  return M->lane[lane].n_starts;
}

int bcy_model_lane_start_frame(int lane, int index)
{
  if (!M || lane < 0 || lane >= N_LANES || index < 0 ||
      index >= M->lane[lane].n_starts)
    return -1;
  return (int)M->lane[lane].start_frames[index];
}

int bcy_model_lane_start_late(int lane, int index)
{
  if (!M || lane < 0 || lane >= N_LANES || index < 0 ||
      index >= M->lane[lane].n_starts)
    return -1;
  return (int)M->lane[lane].start_late[index];
}

/* CLAMP_COUNT saturates at 65,535 */
int bcy_model_clamp_count(void)
{
  if (!M) return 0;
  return M->clamp_count < 0xffff ? M->clamp_count : 0xffff;
}

int bcy_model_clamp_sticky(int word)
{
  int bit;
  uint32_t v = 0;
  if (!M || word < 0 || word >= N_ELEC / 32) return 0;
  for (bit = 0; bit < 32; bit++) {
    v |= (uint32_t)(M->sticky[32 * word + bit] != 0) << bit;
  }
  return (int)v;
}

/* LATE_START saturates at 65,535 */
int bcy_model_late_start_count(void)
{
  if (!M) return 0;
  return M->late_starts < 0xffff ? M->late_starts : 0xffff;
}

int bcy_model_late_count(void)
{
  if (!M) return 0;
  return (int)(((uint32_t)(M->late_ttls & 0xffff) << 16) |
               (uint32_t)(M->late_cmds & 0xffff));
}

int bcy_model_fault_kept(void)
{
  if (!M) return 0;
  return M->n_faults < FAULT_DEPTH ? M->n_faults : FAULT_DEPTH;
}

int bcy_model_fault_dropped(void)
{
  if (!M) return 0;
  return M->n_faults - bcy_model_fault_kept();
}

int bcy_model_aborted(void) { return M ? M->aborted : 0; }

int bcy_model_ambiguities(void) { return M ? M->ambiguous : 0; }

/* STATUS.ABORT and ABORT_DONE, and LANE_STATE in and right after an
 * abort, for a read whose address is accepted in tick. The read shows the
 * state of the next tick. Bits are known only away from the ticks that
 * the model places within a range: an abort's request and start, and the
 * end of a clear that the script times within a few ticks. */
int bcy_model_reg_read(int addr, int64_t tick, int *known)
{
  int64_t s = tick + 1;
  int value = 0;
  int i;
  uint32_t cam_value;
  *known = 0;
  if (!M) {
    return 0;
  }
  if (cam_reg_read(addr, tick, &cam_value)) {
    *known = -1;
    return (int)cam_value;
  }
  if (addr == REG_STATUS) {
    *known = STATUS_ABORT | STATUS_ABORT_DONE;
    for (i = 0; i < M->n_aborts; i++) {
      const abort_rec_t *a = &M->aborts[i];
      if (s > a->req - a->req_margin && s < a->start + 2) {
        *known &= ~STATUS_ABORT;
      }
      if (s >= a->end_lo && s < a->end_hi) {
        *known = 0;
      }
      if (s >= a->start + 2 && s < a->end_lo) {
        value |= STATUS_ABORT;
        if (s >= a->done) {
          value |= STATUS_ABORT_DONE;
        }
      }
    }
    if (M->abort_req && s > M->abort_req_tick - 16) {
      *known = 0;
    }
    return value & *known;
  }
  if (addr >= REG_LANE_STATE && addr < REG_LANE_STATE + 4 * N_LANES &&
      addr % 4 == 0) {
    int l = (addr - REG_LANE_STATE) / 4;
    for (i = 0; i < M->n_aborts; i++) {
      const abort_rec_t *a = &M->aborts[i];
      int64_t next = i + 1 < M->n_aborts ? M->aborts[i + 1].start
                     : M->abort_req ? M->abort_req_tick : NEVER;
      if (s >= a->start + 2 && s <= a->end_lo) {
        *known = 0xf;
        return LANE_ABORT;
      }
      if (s > a->end_hi && s < imin64(next, a->first_cmd[l])) {
        *known = 0xf;
        return LANE_IDLE;
      }
    }
  }
  return 0;
}

/* A pulse seen at tick t is in every read accepted from tick t + 1 on */
int bcy_model_zone_count(int channel, int64_t tick)
{
  int i;
  uint32_t n = 0;
  if (!M) return 0;
  for (i = 0; i < M->n_counted; i++) {
    const counted_t *c = &M->counted[i];
    if (c->channel == channel && c->window < 0 && c->seen < tick) {
      n++;
    }
  }
  return (int)n;
}

int bcy_model_zone_cond_count(void)
{
  int i;
  int n = 0;
  if (!M) return 0;
  for (i = 0; i < M->n_counted; i++) {
    n += M->counted[i].window >= 0;
  }
  return n;
}

int bcy_model_zone_cond(int index, int *channel, int *window, int64_t *seen,
                        int64_t *post_lo, int64_t *post_hi)
{
  int i;
  if (!M || index < 0) return -1;
  for (i = 0; i < M->n_counted; i++) {
    const counted_t *c = &M->counted[i];
    if (c->window >= 0 && index-- == 0) {
      *channel = c->channel;
      *window = (int)(c->window & 0xff);
      *seen = c->seen;
      *post_lo = c->post_lo;
      *post_hi = c->post_hi;
      return 0;
    }
  }
  return -1;
}

void bcy_model_summary(void)
{
  int l;
  int64_t evaluated = 0;
  int64_t rested = 0;
  int64_t f;
  int e;
  if (!M) {
    printf("bcy_model: no case open\n");
    return;
  }
  for (f = 0; f < M->frames; f++) {
    for (e = 0; e < N_ELEC; e++) {
      evaluated += M->out_flags[f * N_ELEC + e] & FLAG_EVALUATED;
      rested += (M->out_flags[f * N_ELEC + e] & FLAG_RESTED) != 0;
    }
  }
  printf("bcy_model: case %s, %lld frames, %lld evaluated codes, "
         "%lld resting codes, %d results, %d TTL edges, %d faults, "
         "%d clamps\n",
         M->name, (long long)M->frames, (long long)evaluated,
         (long long)rested, M->n_results, M->n_edges, M->n_faults,
         M->clamp_count);
  for (l = 0; l < N_LANES; l++) {
    if (M->lane[l].n_starts) {
      printf("bcy_model:   lane %d: %d starts, first at frame %lld, "
             "end state %d\n",
             l, M->lane[l].n_starts, (long long)M->lane[l].start_frames[0],
             M->lane[l].state);
    }
  }
  if (M->n_counted) {
    printf("bcy_model:   %d pulses counted, %d of them only if seen before "
           "their result\n", M->n_counted, bcy_model_zone_cond_count());
  }
  if (M->start_ranges) {
    printf("bcy_model: %d lane starts known only to a range of frames\n",
           M->start_ranges);
  }
  if (M->ambiguous || M->warnings) {
    printf("bcy_model: %d timing ambiguities, %d warnings\n", M->ambiguous,
           M->warnings);
  }
  if (cam_active()) {
    printf("bcy_model: %d camera records, %d camera ambiguities\n",
           bcy_model_cam_record_count(), cam_ambiguous());
  }
}
