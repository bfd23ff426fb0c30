// ============================================================================
// bcy_junction_pkg.sv : lane control types shared inside bcy_junction
// ============================================================================

package bcy_junction_pkg;

  import bcy_pkg::*;

  // ==========================================================================
  // Frame phases used by lane control
  // ==========================================================================

  // The arbiter samples requests here, after the done pulses of the fan-out
  // cycle have been registered.
  localparam int unsigned PH_SNAP = 2;
  // Lanes decide their starts and releases for the next sample point
  localparam int unsigned PH_PREP = 14;
  // Owner map of the next frame is formed, all but the start trims
  localparam int unsigned PH_PRE = 15;

  // Frames evaluated at the endpoint after the endpoint frame
  localparam int unsigned SETTLE_FRAMES = 2;

  // ==========================================================================
  // Staging of the first jump at r > 1
  // ==========================================================================

  // A command at r > 1 may decide its start JUMP_WAIT_BASE + D cycles after
  // its last descriptor word reaches the lane, which is one cycle after the
  // word is read
  localparam int unsigned JUMP_WAIT_BASE = 14;
  localparam int unsigned JUMP_COUNT_W = $clog2(JUMP_WAIT_BASE + STAGE_JUMP_TICKS_ARM);

  // ==========================================================================
  // Descriptor words
  // ==========================================================================

  localparam int unsigned DESC_WORD_W = $clog2(DESC_WORDS);
  localparam int unsigned DESC_BITS = DESC_WORDS * WORD_W;

  localparam logic [DESC_WORD_W-1:0] WORD_GRID = DESC_WORD_W'(0);
  localparam logic [DESC_WORD_W-1:0] WORD_TRAJ = DESC_WORD_W'(1);
  localparam logic [DESC_WORD_W-1:0] WORD_ROWS = DESC_WORD_W'(2);
  localparam logic [DESC_WORD_W-1:0] WORD_SPLIT = DESC_WORD_W'(3);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef logic [N_JUNC-1:0] junc_mask_t;

  // Inclusive electrode span
  typedef struct packed {
    elec_t lo;
    elec_t hi;
  } span_t;

  // Descriptor read that a lane asks for
  typedef struct packed {
    logic                  bank;
    logic [DESC_IDX_W-1:0] desc0;
    logic [DESC_IDX_W-1:0] desc1;
    logic                  two;
    logic                  split;
    logic [RATE_W-1:0]     rate;
  } fetch_req_t;

  // Resource request of one lane as the arbiter sees it
  typedef struct packed {
    logic       valid;
    logic       tag;
    logic       eligible;
    span_t      win0;
    logic       two;
    span_t      win1;
    junc_mask_t junc;
    logic       donor_valid;
    lane_t      donor;
  } lane_req_t;

  // What a lane does to the owner maps at the coming frame boundary
  typedef struct packed {
    logic       go;
    span_t      go_win;
    junc_mask_t go_jdrop;
    logic       drop_all;
    logic       settle;
    logic       split;
    logic       exit;
    span_t      part;
    lane_t      partner;
    pos_t       part_end;
    logic       land;
    logic       donor_valid;
    lane_t      donor;
  } lane_act_t;

  // ==========================================================================
  // Electrode in a span
  // ==========================================================================

  function automatic logic in_span(span_t span, elec_t elec);
    return (elec >= span.lo) && (elec <= span.hi);
  endfunction

endpackage
