/* ============================================================================
 * bcy_model_cam.h : camera correction part of the reference model
 * ============================================================================
 */

#ifndef BCY_MODEL_CAM_H
#define BCY_MODEL_CAM_H

#include <stdint.h>

#define CAM_LANES       8
#define CAM_SOURCE      32     /* result channel of lane l: 32 + l */

#define CAM_APPLIED     2
#define CAM_CLAMPED     3
#define CAM_REJECTED    4
#define CAM_TIMEOUT     5
#define CAM_ABORTED     6
#define CAM_REFUSED     7

#define FLT_CAM_REJECTED 20
#define FLT_CAM_REFUSED  21
#define FLT_CAM_TIMEOUT  22
#define FLT_CAM_STRAY    23

/* Lane status at a sample point, after its starts, releases and staging */
typedef struct {
  int     correctable;
  int     leave;        /* start or release took effect here */
  int     idle;
  int64_t x;
} cam_lane_status_t;

/* Calls back into the main model */
typedef struct {
  void (*post_result)(int lane, int64_t window, int result, int64_t lo,
                      int64_t hi);
  void (*post_fault)(int code, int lane, int64_t frame_lo, int64_t frame_hi);
  int  (*ttl_edge)(int index, int *channel, int *level, int64_t *tick_lo,
                   int64_t *tick_hi);
  int  (*ttl_count)(void);
  int  (*lane_pos)(int frame, int lane, int64_t *pos);
} cam_host_t;

int     cam_open(const char *dir, int64_t clock_ps, const cam_host_t *host);
void    cam_close(void);
void    cam_frames(int64_t frames);
int     cam_active(void);
int     cam_ambiguous(void);

int     cam_reg_write(int addr, uint32_t v, int64_t tick);
int     cam_reg_read(int addr, int64_t tick, uint32_t *value);
int     cam_target_write(int addr);
void    cam_commit(void);
void    cam_run(void);

/* Sequencer side */
int64_t cam_window_free(int lane);
void    cam_window(int lane, int length, int64_t tick);
int     cam_named_result(int lane, int back, int64_t at, int *result,
                         int64_t *lo, int64_t *hi);

/* Frame loop */
void    cam_sample(int64_t frame, const cam_lane_status_t *st, int aborted);
int     cam_settle(int64_t frame);
void    cam_abort(int64_t frame);
void    cam_clear(int lane, int64_t tick);
void    cam_split(int from, int to, int64_t frame);
int     cam_correcting(int lane, int64_t frame);
int     cam_would_correct(int lane, int64_t frame);
int64_t cam_busy_until(int lane);
int64_t cam_trim_located(int lane, int64_t frame);
void    cam_frame_done(int64_t frame);

#endif
