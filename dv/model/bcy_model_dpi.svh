// ============================================================================
// bcy_model_dpi.svh : DPI-C imports of the reference model
// ============================================================================

`ifndef BCY_MODEL_DPI_SVH
`define BCY_MODEL_DPI_SVH

// ============================================================================
// Constants
// ============================================================================

// Each testbench uses only some of these
// verilator lint_off UNUSEDPARAM
localparam int BCY_MODEL_NO_CODE = -1000000;
localparam int BCY_MODEL_TRIGGER = 32;
localparam int BCY_MODEL_CAM_SOURCE = 32;
localparam int BCY_OP_WRITE = 0;
localparam int BCY_OP_READ = 1;
localparam int BCY_OP_POLL = 2;
localparam int BCY_OP_IDLE = 3;
localparam int BCY_OP_TIME = 4;
localparam int BCY_OP_POP_RESULTS = 5;
localparam int BCY_OP_WRITE_AT = 6;
localparam int BCY_OP_READ_AT = 7;
localparam int BCY_OP_LOAD_END = 8;
localparam int BCY_OP_RANGE = 9;
localparam int BCY_OP_BEAT_AT = 10;

// ============================================================================
// Case
// ============================================================================

import "DPI-C" function int bcy_model_open(input string case_dir);
import "DPI-C" function void bcy_model_close();
import "DPI-C" function string bcy_model_error();
import "DPI-C" function string bcy_model_name();
import "DPI-C" function void bcy_model_summary();
import "DPI-C" function int bcy_model_ambiguities();
import "DPI-C" function longint bcy_model_run_ticks();
import "DPI-C" function int bcy_model_frames();
import "DPI-C" function longint bcy_model_param(input string key);
import "DPI-C" function int bcy_model_host_word(
  input longint addr,
  input int     part
);
import "DPI-C" function int bcy_model_reg_count();
import "DPI-C" function int bcy_model_reg_op(
  input  int     index,
  output int     kind,
  output int     addr,
  output int     data,
  output int     mask,
  output longint value
);
import "DPI-C" function int bcy_model_pulse_count();
import "DPI-C" function int bcy_model_pulse(
  input  int     index,
  output int     channel,
  output longint rise_ps,
  output longint fall_ps
);

// ============================================================================
// Expected outputs
// ============================================================================

import "DPI-C" function int bcy_model_code(
  input int frame,
  input int elec
);
import "DPI-C" function int bcy_model_evaluated(
  input int frame,
  input int elec
);
import "DPI-C" function int bcy_model_rested(
  input int frame,
  input int elec
);
import "DPI-C" function real bcy_model_value(
  input int frame,
  input int elec
);
import "DPI-C" function real bcy_model_line(
  input int frame,
  input int elec
);
import "DPI-C" function int bcy_model_frame_active(input int frame);
import "DPI-C" function int bcy_model_term(
  input  int frame,
  input  int elec,
  input  int t,
  output int offset,
  output int coef
);
import "DPI-C" function int bcy_model_cal_poles(
  input  int  f0,
  input  int  f1,
  input  int  f2,
  input  int  gain,
  input  int  offset,
  output real p1,
  output real p2
);
import "DPI-C" function int bcy_model_clamped(
  input int frame,
  input int elec
);
import "DPI-C" function int bcy_model_depth(
  input int frame,
  input int elec
);
import "DPI-C" function int bcy_model_cal_bank(
  input int frame,
  input int elec
);
import "DPI-C" function int bcy_model_result_count();
import "DPI-C" function int bcy_model_result(
  input  int     index,
  output int     channel,
  output int     window,
  output int     result,
  output longint tick_lo,
  output longint tick_hi
);
import "DPI-C" function int bcy_model_ttl_count();
import "DPI-C" function int bcy_model_ttl_edge(
  input  int     index,
  output int     channel,
  output int     level,
  output longint tick_lo,
  output longint tick_hi
);
import "DPI-C" function int bcy_model_ttl_final(input int channel);
import "DPI-C" function int bcy_model_fault_count();
import "DPI-C" function int bcy_model_fault(
  input  int index,
  output int code,
  output int fault_index,
  output int frame_lo,
  output int frame_hi
);
import "DPI-C" function int bcy_model_lane_pos(
  input  int     frame,
  input  int     lane,
  output longint pos,
  output longint vel
);
import "DPI-C" function longint bcy_model_end_pos(input int lane);
import "DPI-C" function int bcy_model_end_state(input int lane);
import "DPI-C" function int bcy_model_lane_start_count(input int lane);
import "DPI-C" function int bcy_model_lane_start_frame(
  input int lane,
  input int index
);
import "DPI-C" function int bcy_model_lane_start_late(
  input int lane,
  input int index
);
import "DPI-C" function int bcy_model_clamp_count();
import "DPI-C" function int bcy_model_clamp_sticky(input int word);
import "DPI-C" function int bcy_model_late_count();
import "DPI-C" function int bcy_model_late_start_count();
import "DPI-C" function int bcy_model_aborted();
import "DPI-C" function int bcy_model_reg_read(
  input  int     addr,
  input  longint tick,
  output int     known
);
import "DPI-C" function int bcy_model_fault_kept();
import "DPI-C" function int bcy_model_fault_dropped();
import "DPI-C" function int bcy_model_zone_count(
  input int     channel,
  input longint tick
);
import "DPI-C" function int bcy_model_zone_cond_count();
import "DPI-C" function int bcy_model_zone_cond(
  input  int     index,
  output int     channel,
  output int     window,
  output longint seen,
  output longint post_lo,
  output longint post_hi
);

// ============================================================================
// Unit functions
// ============================================================================

import "DPI-C" function int bcy_model_locate(
  input  longint x,
  input  longint origin,
  input  longint pitch,
  input  longint length,
  input  longint recip,
  input  int     shift,
  input  int     segments,
  output int     k,
  output int     u
);
import "DPI-C" function longint bcy_model_horner(
  input int a,
  input int b,
  input int c,
  input int d,
  input int u
);
import "DPI-C" function int bcy_model_post(
  input  longint h,
  input  longint hp1,
  input  longint hp2,
  input  int     depth,
  input  int     f0,
  input  int     f1,
  input  int     f2,
  input  int     gain,
  input  int     offset,
  input  int     code_min,
  input  int     code_max,
  input  int     last,
  input  int     step,
  output int     clamp
);
import "DPI-C" function longint bcy_model_mix(
  input int     elec,
  input longint h,
  input longint neighbor   [192],
  input int     offset_code[  4],
  input int     coef       [  4]
);

// ============================================================================
// Camera correction
// ============================================================================

import "DPI-C" function int bcy_model_cam_active();
import "DPI-C" function int bcy_model_cam_clock(
  output longint period_fs,
  output longint phase_fs
);
import "DPI-C" function int bcy_model_cam_record_count();
import "DPI-C" function int bcy_model_cam_record(
  input  int     index,
  output longint data,
  output longint offer_fs,
  output longint accept_fs,
  output longint tick
);
import "DPI-C" function int bcy_model_cam_record_info(
  input  int index,
  output int lane,
  output int shot,
  output int fate
);
import "DPI-C" function int bcy_model_cam_reset_count();
import "DPI-C" function int bcy_model_cam_reset(
  input  int     index,
  output longint assert_fs,
  output longint release_fs
);
import "DPI-C" function int bcy_model_cam_trim(
  input  int     lane,
  input  int     frame,
  output longint trim,
  output longint target
);
import "DPI-C" function int bcy_model_cam_count();

`endif
