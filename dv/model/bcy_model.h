/* ============================================================================
 * bcy_model.h : reference model DPI-C interface
 * ============================================================================
 */

#ifndef BCY_MODEL_H
#define BCY_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Constants
 * ============================================================================
 */

#define BCY_MODEL_NO_CODE    (-1000000)   /* frame outside the model's run  */
#define BCY_MODEL_TRIGGER    32           /* pulse channel of i_trigger     */

/* Register script operations */
#define BCY_OP_WRITE         0            /* W addr data                    */
#define BCY_OP_READ          1            /* R addr mask expect             */
#define BCY_OP_POLL          2            /* P addr mask expect             */
#define BCY_OP_IDLE          3            /* I cycles                       */
#define BCY_OP_TIME          4            /* T tick                         */
#define BCY_OP_POP_RESULTS   5            /* Q                              */
#define BCY_OP_WRITE_AT      6            /* X tick addr data               */
#define BCY_OP_READ_AT       7            /* Y tick addr mask               */
#define BCY_OP_LOAD_END      8            /* L offset addr data             */
#define BCY_OP_RANGE         9            /* B addr mask low high           */
#define BCY_OP_BEAT_AT       10           /* D tick                         */

/* ============================================================================
 * Case
 * ============================================================================
 *
 * Every call below returns its value from the case opened last. Functions
 * that take an index return 0 on success and -1 when the index is out of
 * range.
 */

int         bcy_model_open(const char *case_dir);
void        bcy_model_close(void);
const char *bcy_model_error(void);
const char *bcy_model_name(void);
void        bcy_model_summary(void);

/* Timing ambiguities that no read of the case closes. The testbench fails
 * a case that has any. */
int         bcy_model_ambiguities(void);

/* Last tick the testbench needs to run to, and the model's frame range */
int64_t     bcy_model_run_ticks(void);
int         bcy_model_frames(void);

/* Integer value of a case.txt key, -1 when absent */
int64_t     bcy_model_param(const char *key);

/* Host memory, 32-bit part (0 to 7) of the 256-bit word at a byte address */
int         bcy_model_host_word(int64_t addr, int part);

/* Register script */
int         bcy_model_reg_count(void);
int         bcy_model_reg_op(int index, int *kind, int *addr, int *data,
                             int *mask, int64_t *value);

/* Detector and trigger pulses, edge times in ps from the start of tick 0 */
int         bcy_model_pulse_count(void);
int         bcy_model_pulse(int index, int *channel, int64_t *rise_ps,
                            int64_t *fall_ps);

/* ============================================================================
 * Expected outputs
 * ============================================================================
 */

/* Code of electrode e applied by the strobe of frame F (tick 16F + 46).
 * An electrode is post-processed in a frame when it is evaluated from a
 * Horner result or rests (owned, not evaluated, with history and a
 * coupling term in bank P). value is the double-precision reference of a
 * post-processed code, NaN otherwise, and line the generator's planned
 * line filter output. */
int         bcy_model_code(int frame, int elec);
int         bcy_model_evaluated(int frame, int elec);
int         bcy_model_rested(int frame, int elec);
double      bcy_model_value(int frame, int elec);
double      bcy_model_line(int frame, int elec);
int         bcy_model_frame_active(int frame);

/* Crosstalk term t (0 to 3) that mixed the code: offset -16 to 16 and
 * coefficient code (17 fraction bits). The coefficient is 0 when the
 * electrode is not post-processed in the frame, and a term whose neighbor
 * lies outside 0 to 191 adds nothing. */
int         bcy_model_term(int frame, int elec, int t, int *offset,
                           int *coef);

/* Board poles of a calibration record the case loads, found by its taps,
 * gain and offset; -1 when the case lists no such record */
int         bcy_model_cal_poles(int f0, int f1, int f2, int gain, int offset,
                                double *p1, double *p2);
int         bcy_model_clamped(int frame, int elec);
/* Previous mixed values (0 to 2) a post-processed code used, -1 otherwise */
int         bcy_model_depth(int frame, int elec);

/* Bank of the calibration record that shaped the electrode's latest code,
 * or the playing bank while none has, -1 outside the run */
int         bcy_model_cal_bank(int frame, int elec);

/* Readout decisions in queue order, with the tick window of the decision */
int         bcy_model_result_count(void);
int         bcy_model_result(int index, int *channel, int *window,
                             int *result, int64_t *tick_lo,
                             int64_t *tick_hi);

/* TTL pin changes in tick order, first tick at the new level */
int         bcy_model_ttl_count(void);
int         bcy_model_ttl_edge(int index, int *channel, int *level,
                               int64_t *tick_lo, int64_t *tick_hi);
int         bcy_model_ttl_final(int channel);

/* Faults in the order the model raised them, with a frame window */
int         bcy_model_fault_count(void);
int         bcy_model_fault(int index, int *code, int *fault_index,
                            int *frame_lo, int *frame_hi);

/* Position and velocity of a lane in a frame */
int         bcy_model_lane_pos(int frame, int lane, int64_t *pos,
                               int64_t *vel);

/* State after the last frame */
int64_t     bcy_model_end_pos(int lane);
int         bcy_model_end_state(int lane);
int         bcy_model_lane_start_count(int lane);
int         bcy_model_lane_start_frame(int lane, int index);
int         bcy_model_lane_start_late(int lane, int index);
int         bcy_model_clamp_count(void);
int         bcy_model_clamp_sticky(int word);
int         bcy_model_late_count(void);
int         bcy_model_late_start_count(void);
int         bcy_model_aborted(void);

/* Register value that a read accepted in tick returns, with the bits the
 * model knows in known (STATUS abort bits and LANE_STATE around aborts) */
int         bcy_model_reg_read(int addr, int64_t tick, int *known);

/* ZONE_COUNT of a channel for a read accepted in tick, from the pulses
 * counted for certain, and the pulses of an interval in progress at an
 * early decision, which count only when seen before the result is posted
 * (post_lo to post_hi) */
int         bcy_model_zone_count(int channel, int64_t tick);
int         bcy_model_zone_cond_count(void);
int         bcy_model_zone_cond(int index, int *channel, int *window,
                                int64_t *seen, int64_t *post_lo,
                                int64_t *post_hi);

/* Fault queue at the end of a run that popped nothing before it */
int         bcy_model_fault_kept(void);
int         bcy_model_fault_dropped(void);

/* ============================================================================
 * Camera correction
 * ============================================================================
 *
 * Camera records of a case with camera.txt, times in fs from the start of
 * tick 0. accept_fs and tick are -1 for a record never accepted, and tick
 * is -1 for one dropped after its accept. Correction results are in the
 * result list with channel 32 + lane.
 */

#define BCY_MODEL_CAM_SOURCE 32

int         bcy_model_cam_active(void);
int         bcy_model_cam_clock(int64_t *period_fs, int64_t *phase_fs);
int         bcy_model_cam_record_count(void);
int         bcy_model_cam_record(int index, int64_t *data, int64_t *offer_fs,
                                 int64_t *accept_fs, int64_t *tick);
int         bcy_model_cam_record_info(int index, int *lane, int *shot,
                                      int *fate);
int         bcy_model_cam_reset_count(void);
int         bcy_model_cam_reset(int index, int64_t *assert_fs,
                                int64_t *release_fs);
int         bcy_model_cam_trim(int lane, int frame, int64_t *trim,
                               int64_t *target);
int         bcy_model_cam_count(void);

/* Record arithmetic: 0 for REJECTED, else APPLIED or CLAMPED with T* */
int         bcy_model_cam_calc(int64_t m, int64_t x, int64_t trim, int gain,
                               int64_t err_max, int64_t trim_max,
                               int64_t *target);
int64_t     bcy_model_cam_step(int64_t trim, int64_t target, int64_t step);
int64_t     bcy_model_cam_measure(int64_t pos, double a, double b);

/* ============================================================================
 * Unit functions
 * ============================================================================
 *
 * Exact arithmetic of the interface specification, section 4. recip is
 * passed as a 64-bit value holding the unsigned 32-bit reciprocal.
 */

int         bcy_model_locate(int64_t x, int64_t origin, int64_t pitch,
                             int64_t length, int64_t recip, int shift,
                             int segments, int *k, int *u);
int64_t     bcy_model_horner(int a, int b, int c, int d, int u);
int         bcy_model_post(int64_t h, int64_t hp1, int64_t hp2, int depth,
                           int f0, int f1, int f2, int gain, int offset,
                           int code_min, int code_max, int last, int step,
                           int *clamp);

/* Mixed value w of electrode elec from its Horner value h, the neighbor
 * values of all 192 electrodes and its four terms (5-bit offset codes and
 * 16-bit coefficient codes) */
int64_t     bcy_model_mix(int elec, int64_t h, const int64_t *neighbor,
                          const int *offset_code, const int *coef);

/* Trajectory of count segments (d1, d2, d3, n in segs[4i] to segs[4i + 3])
 * played at rate from start: the position of each of max_frames frames and
 * the steps each takes. Returns the frames that take steps, -1 on a bad
 * argument. */
int64_t     bcy_model_traj(const int64_t *segs, int count, int rate,
                           int64_t start, int max_frames, int64_t *pos,
                           int *steps);

#ifdef __cplusplus
}
#endif

#endif
