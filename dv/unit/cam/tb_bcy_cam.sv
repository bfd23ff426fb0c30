// ============================================================================
// tb_bcy_cam.sv : bcy_cam unit testbench
// ============================================================================

module tb_bcy_cam;
  import bcy_pkg::*;

  import "DPI-C" function int tb_cam_decide(
    input int correctable,
    input longint rec,
    input longint x,
    input int gain,
    input longint err_max,
    input longint trim_max,
    input longint trim,
    output longint target
  );
  import "DPI-C" function longint tb_cam_step(
    input longint trim,
    input longint target,
    input longint step
  );
  import "DPI-C" function longint tb_cam_clamp(
    input longint value,
    input longint trim_max
  );
  import "DPI-C" function int tb_cam_self_check();

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned MAX_PRINTS = 40;

  // Core clock of 575 MHz in ps
  localparam int CORE_HIGH = 869;
  localparam int CORE_LOW  = 870;

  // Outcome codes of cam_ref.c, then the window endings it does not make
  localparam int REF_APPLIED      = 0;
  localparam int REF_CLAMPED      = 1;
  localparam int REF_REJECT_FOUND = 2;
  localparam int REF_REJECT_ERROR = 3;
  localparam int REF_REFUSED      = 4;
  localparam int OUT_TIMEOUT      = 5;
  localparam int OUT_ABORTED      = 6;

  // Register scale of ERR_MAX, TRIM_MAX and TRIM_STEP
  localparam int   REG_SHIFT = 20;
  localparam pos_t TRIM_SAT  = pos_t'(64'h8000_0000) << REG_SHIFT;
  localparam pos_t UM        = pos_t'(1) << 48;

  // Pop cycle after the camera edge of the handshake, counted from the core
  // cycle in progress at that edge. A camera edge at the same time as a core
  // edge belongs to the cycle before it, so it pops one cycle later.
  localparam int POP_MIN = 2;
  localparam int POP_MAX = 3;

  // Decision slots after the sample point D, plus lane
  localparam int SLOT_OUTCOME = 2;
  localparam int SLOT_TARGET  = 5;

  // A made outcome is on o_result from the next cycle, one cycle later for
  // each lower lane that waits. A fault shows from the second cycle after
  // its request.
  localparam int FAULT_LAT  = 2;
  localparam int FAULT_WAIT = 64;

  localparam int SETTLE_FRAMES = 2;

  // Cycles a lane thread waits for its window to end
  localparam int WAIT_BUDGET = 20_000;

  // Camera cycles from an i_rst_n edge until the camera side has seen it
  localparam int RESET_SEEN = 4;

  // ==========================================================================
  // Clocks, resets and frame time
  // ==========================================================================

  logic        clk;
  logic        rst_n;
  logic        cam_clk;
  logic        cam_rst_n;
  int          cam_period;
  logic        both_clocks;
  tick_t       tick;
  frame_time_t frame_time;
  longint      now;
  longint      tick_base;

  initial begin
    clk = 1'b0;
    forever begin
      #(CORE_LOW) clk = 1'b1;
      #(CORE_HIGH) clk = 1'b0;
    end
  end

  // Without +cam_mhz the run takes 250 MHz, then 700 MHz
  initial begin
    int mhz;
    both_clocks = !$value$plusargs("cam_mhz=%d", mhz);
    if (both_clocks) begin
      mhz = 250;
    end
    cam_period = 1_000_000 / mhz;
    cam_clk = 1'b0;
    #($urandom_range(1, cam_period));
    forever begin
      #(cam_period / 2) cam_clk = 1'b1;
      #(cam_period - cam_period / 2) cam_clk = 1'b0;
    end
  end

  initial now = 0;

  always @(posedge clk) begin
    now <= now + 1;
    if (!rst_n) begin
      tick <= '0;
    end else begin
      tick <= tick + 1;
    end
  end

  assign frame_time.tick   = tick;
  assign frame_time.phase  = tick[PHASE_W-1:0];
  assign frame_time.sample = rst_n && (tick[PHASE_W-1:0] == PHASE_W'(PH_SAMPLE));
  assign frame_time.fanout = rst_n && (tick[PHASE_W-1:0] == PHASE_W'(PH_FANOUT));

  // First sample point at or after cycle
  function automatic longint sample_at(input longint cycle);
    longint phase;
    phase = (cycle - tick_base) % FRAME_CYCLES;
    return (phase == 0) ? cycle : cycle + FRAME_CYCLES - phase;
  endfunction

  // Cycle watchdog, so that a unit that never finishes fails the run
  localparam longint CYCLE_BUDGET = 2_000_000;

  always @(posedge clk) begin
    if (now == CYCLE_BUDGET) begin
      $fatal(1, "tb_bcy_cam: watchdog, cycle budget of %0d spent", CYCLE_BUDGET);
    end
  end

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic                            cam_valid;
  logic                            cam_ready;
  cam_rec_t                        cam_data;

  logic        [GAIN_W-1:0]        gain;
  pos_t                            err_max;
  pos_t                            trim_max;
  pos_t                            trim_step;
  logic                            target_wr_valid;
  lane_t                           target_wr_lane;
  pos_t                            target_wr_value;
  logic                            win_valid;
  logic                            win_ready;
  cam_win_t                        win;
  logic        [N_LANES-1:0]       lane_correctable;
  logic        [N_LANES-1:0]       lane_correcting;
  logic        [N_LANES-1:0]       lane_step;
  logic        [N_LANES-1:0]       lane_play_done;
  logic        [N_LANES-1:0]       lane_leave;
  logic        [N_LANES-1:0]       lane_clear;
  logic                            split_valid;
  lane_t                           split_from;
  lane_t                           split_to;
  logic                            abort;
  pos_t        [N_LANES-1:0]       lane_pos;

  pos_t        [N_LANES-1:0]       trim;
  pos_t        [N_LANES-1:0]       target;
  logic        [N_LANES-1:0]       trim_differs;
  logic                            result_valid;
  cam_result_t                     result;
  logic                            fault_valid;
  logic                            fault_ready;
  fault_t                          fault;
  logic        [EVENT_COUNT_W-1:0] stray_count;
  logic        [EVENT_COUNT_W-1:0] drop_count;

  bcy_cam u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cam_clk         (cam_clk),
      .i_cam_rst_n       (cam_rst_n),
      .i_cam_valid       (cam_valid),
      .o_cam_ready       (cam_ready),
      .i_cam_data        (cam_data),
      .i_time            (frame_time),
      .i_gain            (gain),
      .i_err_max         (err_max),
      .i_trim_max        (trim_max),
      .i_trim_step       (trim_step),
      .i_target_wr_valid (target_wr_valid),
      .i_target_wr_lane  (target_wr_lane),
      .i_target_wr_value (target_wr_value),
      .i_win_valid       (win_valid),
      .o_win_ready       (win_ready),
      .i_win             (win),
      .i_lane_correctable(lane_correctable),
      .i_lane_correcting (lane_correcting),
      .i_lane_step       (lane_step),
      .i_lane_play_done  (lane_play_done),
      .i_lane_leave      (lane_leave),
      .i_lane_clear      (lane_clear),
      .i_split_valid     (split_valid),
      .i_split_from      (split_from),
      .i_split_to        (split_to),
      .i_abort           (abort),
      .i_lane_pos        (lane_pos),
      .o_trim            (trim),
      .o_target          (target),
      .o_trim_differs    (trim_differs),
      .o_result_valid    (result_valid),
      .o_result          (result),
      .o_fault_valid     (fault_valid),
      .i_fault_ready     (fault_ready),
      .o_fault           (fault),
      .o_stray_count     (stray_count),
      .o_drop_count      (drop_count)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  typedef struct {
    int       id;
    cam_rec_t rec;
  } record_t;

  typedef struct {
    int     lane;
    int     window;
    int     outcome;
    longint earliest;
    longint latest;
    int     record;
  } result_wait_t;

  typedef struct {
    fault_e code;
    int     index;
    longint req_min;
    longint req_max;
    longint stalls;
    logic   optional;
  } fault_wait_t;

  typedef struct {
    longint earliest;
    longint latest;
    int     record;
    logic   optional;
  } stray_wait_t;

  typedef enum int {
    WIN_NONE,
    WIN_WAIT,
    WIN_OPEN,
    WIN_DECIDE,
    WIN_SETTLE
  } win_state_e;

  typedef struct {
    win_state_e state;
    int         number;
    longint     taken;
    longint     opens;
    longint     ends;
    int         outcome;
    int         record;
  } window_t;

  typedef enum int {
    MODE_IDLE,
    MODE_REST,
    MODE_MOVING,
    MODE_PLAY,
    MODE_SETTLE
  } lane_mode_e;

  int unsigned  passed;
  int unsigned  failed;
  int unsigned  prints;
  string        step_name;
  int unsigned  step_failed [string];

  record_t      cam_queue   [$];
  int           record_next;
  logic         record_done [int];
  result_wait_t result_waits[$];
  fault_wait_t  fault_waits [$];
  stray_wait_t  stray_waits [$];
  longint       stray_seen;
  int           reset_strays;
  longint       drop_seen;
  longint       last_pop_min;
  longint       last_pop_max;

  // Lane model, as the unit must see it
  pos_t         model_trim   [N_LANES];
  pos_t         model_target [N_LANES];
  pos_t         old_target   [N_LANES];
  longint       target_from  [N_LANES];
  longint       target_until [N_LANES];
  window_t      windows      [N_LANES];
  longint       target_cross [N_LANES];
  longint       worst_target;
  int           window_number[N_LANES];

  // Junction model
  lane_mode_e   lane_mode    [N_LANES];
  int           settle_left  [N_LANES];
  lane_mode_e   mode_request [N_LANES];
  logic         leave_planned[N_LANES];
  logic         write_planned[N_LANES];
  pos_t         write_plan_value [N_LANES];
  pos_t         interim_target [N_LANES];
  longint       interim_from [N_LANES];
  longint       interim_until [N_LANES];
  longint       shadow_write_at;
  lane_t        shadow_lane;
  pos_t         shadow_value;
  longint       leave_at     [N_LANES];
  logic         mode_change  [N_LANES];

  // Configuration in use
  int           cfg_gain;
  pos_t         cfg_err_max;
  pos_t         cfg_trim_max;
  pos_t         cfg_trim_step;

  // Inputs for the next cycle
  logic         [N_LANES-1:0] leave_next;
  logic         [N_LANES-1:0] clear_next;
  logic                       split_next;
  lane_t                      split_from_next;
  lane_t                      split_to_next;
  logic                       write_next;
  lane_t                      write_lane_next;
  pos_t                       write_value_next;
  logic                       abort_next;
  logic                       abort_planned;
  longint                     abort_from;
  cam_win_t                   win_queue [$];
  logic                       write_pending;
  lane_t                      write_pending_lane;
  pos_t                       write_pending_value;
  logic                       fault_random;
  logic                       fault_hold;
  logic                       status_glitch;
  longint                     fault_stalls;

  // Coverage counts
  int unsigned  outcomes_seen [8];
  int unsigned  strays_counted;
  int unsigned  steps_made;
  int unsigned  transfers;
  int unsigned  first_transfers;
  int unsigned  full_cycles;
  int unsigned  drops_counted;
  int unsigned  faults_taken;
  int unsigned  leaves_decided;
  int unsigned  second_windows;
  int unsigned  aborts_decided;
  int unsigned  leaves_settling;
  int unsigned  edges_hit [4];
  int unsigned  writes_replaced;

  function automatic void fail(input string what);
    failed++;
    if (!step_failed.exists(step_name)) begin
      step_failed[step_name] = 0;
    end
    step_failed[step_name]++;
    if (prints < MAX_PRINTS) begin
      prints++;
      $error("t=%0d %s: %s", now, step_name, what);
    end
  endfunction

  function automatic void begin_step(input string name);
    step_name = name;
    $display("tb_bcy_cam: %s from cycle %0d", name, now);
  endfunction

  function automatic longint random_long();
    return {$urandom(), $urandom()};
  endfunction

  // ==========================================================================
  // Outcomes, results and faults
  // ==========================================================================

  function automatic int outcome_code(input int code);
    case (code)
      REF_APPLIED:                        return int'(CAM_APPLIED);
      REF_CLAMPED:                        return int'(CAM_CLAMPED);
      REF_REJECT_FOUND, REF_REJECT_ERROR: return int'(CAM_REJECTED);
      REF_REFUSED:                        return int'(CAM_REFUSED);
      OUT_TIMEOUT:                        return int'(CAM_TIMEOUT);
      default:                            return int'(CAM_ABORTED);
    endcase
  endfunction

  function automatic void expect_fault(input fault_e code, input int index, input longint req_min,
                                       input longint req_max, input logic optional);
    fault_wait_t entry;
    entry.code     = code;
    entry.index    = index;
    entry.req_min  = req_min;
    entry.req_max  = req_max;
    entry.stalls   = fault_stalls;
    entry.optional = optional;
    fault_waits.push_back(entry);
  endfunction

  // Outcome made in a cycle from made_min to made_max
  function automatic void expect_result(input int lane, input int window, input int code,
                                        input longint made_min, input longint made_max,
                                        input int record);
    result_wait_t entry;
    entry.lane     = lane;
    entry.window   = window;
    entry.outcome  = code;
    entry.earliest = made_min + 1;
    entry.latest   = made_max + 1 + lane;
    entry.record   = record;
    result_waits.push_back(entry);
    case (code)
      REF_REJECT_FOUND, REF_REJECT_ERROR:
        expect_fault(FLT_CAM_REJECTED, lane, made_min, made_max, 1'b0);
      REF_REFUSED: expect_fault(FLT_CAM_REFUSED, lane, made_min, made_max, 1'b0);
      OUT_TIMEOUT: expect_fault(FLT_CAM_TIMEOUT, lane, made_min, made_max, 1'b0);
      default: ;
    endcase
  endfunction

  function automatic void end_window(input int lane, input int code, input longint made_min,
                                     input longint made_max);
    expect_result(lane, windows[lane].number, code, made_min, made_max, windows[lane].record);
    windows[lane].state = WIN_NONE;
  endfunction

  // ==========================================================================
  // Record prediction at the port
  // ==========================================================================

  // A window is live for a record popped in cycles opens + 1 to ends
  function automatic void record_crossed(input record_t entry);
    longint pop_min;
    longint pop_max;
    longint decide_min;
    longint decide_max;
    int     lane;
    int     number;
    logic   in_window;
    logic   off_window;

    pop_min = now + POP_MIN;
    pop_max = now + POP_MAX;
    if (($time - CORE_LOW) % (CORE_LOW + CORE_HIGH) == 0) begin
      pop_min++;
      pop_max++;
    end
    if (pop_min <= last_pop_min) pop_min = last_pop_min + 1;
    if (pop_max <= last_pop_max) pop_max = last_pop_max + 1;
    last_pop_min = pop_min;
    last_pop_max = pop_max;
    cross_times.push_back(CORE_LOW + pop_max * (CORE_LOW + CORE_HIGH) + 4 * cam_period);
    lane   = int'(entry.rec.lane);
    number = int'(entry.rec.window);
    transfers++;

    in_window  = 1'b0;
    off_window = 1'b1;
    if (windows[lane].state == WIN_WAIT || windows[lane].state == WIN_OPEN) begin
      if (windows[lane].number == number) begin
        in_window  = pop_min > windows[lane].opens && pop_max <= windows[lane].ends;
        off_window = pop_max <= windows[lane].opens || pop_min > windows[lane].ends;
      end
    end
    if (abort || abort_next) begin
      in_window  = 1'b0;
      off_window = 1'b1;
    end
    if (!in_window && !off_window) begin
      $fatal(1, "tb_bcy_cam: record %0d may or may not meet window %0d of lane %0d", entry.id,
             number, lane);
    end

    if (off_window) begin
      stray_wait_t stray;
      stray.earliest = pop_min + 1;
      stray.latest   = pop_max + 1;
      stray.record   = entry.id;
      stray.optional = 1'b0;
      stray_waits.push_back(stray);
      expect_fault(FLT_CAM_STRAY, lane, pop_min, pop_max, 1'b0);
      return;
    end

    decide_min = sample_at(pop_min);
    decide_max = sample_at(pop_max);

    // an abort from the cycle after the decision discards the arithmetic
    if (abort_planned && decide_min == decide_max) begin
      abort_planned        = 1'b0;
      abort_from           = decide_min + 1;
      windows[lane].state  = WIN_DECIDE;
      windows[lane].record = entry.id;
      aborts_decided++;
      return;
    end

    // a leave in the decision frame refuses the record
    if (leave_planned[lane] && decide_min == decide_max) begin
      leave_at[lane]      = decide_min;
      leave_planned[lane] = 1'b0;
      windows[lane].state  = WIN_DECIDE;
      windows[lane].record = entry.id;
      end_window(lane, REF_REFUSED, decide_min + SLOT_OUTCOME + lane,
                 decide_max + SLOT_OUTCOME + lane);
      leaves_decided++;
      return;
    end
    leave_planned[lane] = 1'b0;

    begin
      int   code;
      pos_t new_target;
      pos_t written;
      code = tb_cam_decide(lane_mode[lane] == MODE_REST, entry.rec, lane_pos[lane], cfg_gain,
                           cfg_err_max, cfg_trim_max, model_trim[lane], new_target);
      windows[lane].state   = WIN_DECIDE;
      windows[lane].record  = entry.id;
      windows[lane].outcome = code;

      // A software write applied at D shows until the record's T* replaces
      // it. The write port takes one such write at a time.
      if (write_planned[lane] && decide_min == decide_max && shadow_write_at < now) begin
        written         = tb_cam_clamp(write_plan_value[lane], cfg_trim_max);
        shadow_write_at = decide_min - 1;
        shadow_lane     = lane_t'(lane);
        shadow_value    = write_plan_value[lane];
        writes_replaced++;
        if (code == REF_APPLIED || code == REF_CLAMPED) begin
          interim_target[lane] = written;
          interim_from[lane]   = decide_min + 1;
          interim_until[lane]  = decide_min + SLOT_TARGET + lane;
          old_target[lane]     = model_target[lane];
          model_target[lane]   = new_target;
          target_from[lane]    = decide_min + SLOT_TARGET + lane + 1;
          target_until[lane]   = target_from[lane] - 1;
          if (new_target == model_trim[lane]) begin
            end_window(lane, code, decide_min + SLOT_TARGET + lane,
                       decide_min + SLOT_TARGET + lane);
          end else begin
            windows[lane].state = WIN_SETTLE;
          end
        end else begin
          set_target(lane, written, decide_min);
          end_window(lane, code, decide_min + SLOT_OUTCOME + lane,
                     decide_min + SLOT_OUTCOME + lane);
        end
        write_planned[lane] = 1'b0;
        return;
      end
      write_planned[lane] = 1'b0;

      if (code == REF_REFUSED || code == REF_REJECT_FOUND || code == REF_REJECT_ERROR) begin
        end_window(lane, code, decide_min + SLOT_OUTCOME + lane,
                   decide_max + SLOT_OUTCOME + lane);
      end else if (new_target == model_trim[lane]) begin
        end_window(lane, code, decide_min + SLOT_TARGET + lane, decide_max + SLOT_TARGET + lane);
      end else begin
        target_cross[lane]  = now;
        old_target[lane]    = model_target[lane];
        model_target[lane]  = new_target;
        target_from[lane]   = decide_min + SLOT_TARGET + lane + 1;
        target_until[lane]  = decide_max + SLOT_TARGET + lane + 1;
        windows[lane].state = WIN_SETTLE;
      end
    end
  endfunction

  // ==========================================================================
  // Camera side
  // ==========================================================================

  int          gap_max;
  int          gap_left;
  logic        hold_valid;
  int          core_reset_age;
  logic        recovering;
  logic        ready_fell;
  logic        lose_crossing;
  realtime     cross_times [$];
  int unsigned lost_records;

  function automatic int send(input cam_rec_t rec);
    record_t entry;
    entry.id      = record_next++;
    entry.rec     = rec;
    record_done[entry.id] = 1'b0;
    cam_queue.push_back(entry);
    return entry.id;
  endfunction

  always @(posedge cam_clk) begin
    int gap;
    if (cam_valid && (cam_queue.size() == 0 || cam_data != cam_queue[0].rec)) begin
      $fatal(1, "tb_bcy_cam: camera driver lost its record");
    end

    // ready against the resets of both sides
    if (!rst_n) begin
      core_reset_age++;
    end else begin
      core_reset_age = 0;
    end
    if (!cam_rst_n && cam_ready) begin
      fail("o_cam_ready high while the camera side is in reset");
    end
    if (core_reset_age > RESET_SEEN && cam_ready) begin
      fail("o_cam_ready high while the core is in reset");
    end
    if ((!cam_rst_n || !rst_n) && !recovering) begin
      recovering = 1'b1;
      ready_fell = 1'b0;
    end
    if (recovering && !cam_ready) begin
      ready_fell = 1'b1;
    end
    if (cam_period > CORE_HIGH + CORE_LOW && !recovering && !cam_ready) begin
      fail("o_cam_ready low with a slower camera clock outside a reset");
    end
    // ready may fall for a full FIFO only: eight records whose pops may not
    // have come back to the camera side yet
    while (cross_times.size() != 0 && cross_times[0] < $realtime) begin
      void'(cross_times.pop_front());
    end
    if (!cam_ready && !recovering && cam_rst_n && rst_n) begin
      if (cross_times.size() < CAM_FIFO_DEPTH) begin
        fail($sformatf("o_cam_ready low with %0d records in the FIFO at most",
                       cross_times.size()));
      end else if (cam_valid) begin
        full_cycles++;
      end
    end

    // the first edge with ready after a reset takes the waiting record
    if (recovering && ready_fell && cam_ready && rst_n && cam_rst_n) begin
      recovering = 1'b0;
      ready_fell = 1'b0;
      if (cam_valid) begin
        first_transfers++;
      end
    end

    if (cam_valid && cam_ready) begin
      if (lose_crossing || !rst_n) begin
        record_done[cam_queue[0].id] = 1'b1;
        lost_records++;
      end else begin
        record_crossed(cam_queue[0]);
      end
      cam_queue.pop_front();
      gap = (gap_max == 0) ? 0 : $urandom_range(0, gap_max);
      if (gap == 0 && cam_queue.size() != 0) begin
        cam_data <= cam_queue[0].rec;
      end else begin
        cam_valid <= 1'b0;
      end
      gap_left <= gap;
    end else if (!cam_rst_n && !hold_valid) begin
      cam_valid <= 1'b0;
    end else if (!cam_valid && gap_left > 0) begin
      gap_left <= gap_left - 1;
    end else if (!cam_valid && cam_queue.size() != 0) begin
      cam_valid <= 1'b1;
      cam_data  <= cam_queue[0].rec;
    end
  end

  // ==========================================================================
  // Sequencer, junction and software model
  // ==========================================================================

  // Window commands wait for o_win_ready like the sequencer's
  function automatic void drive_windows();
    if (win_valid && win_ready) begin
      int lane;
      lane = int'(win.lane);
      if (windows[lane].state != WIN_NONE || result_pending(lane)) begin
        fail($sformatf("window %0d taken while lane %0d still has one", win.window, lane));
      end
      windows[lane].state  = WIN_WAIT;
      windows[lane].number = int'(win.window);
      windows[lane].taken  = now;
      windows[lane].opens  = sample_at(now + 1);
      windows[lane].ends   = windows[lane].opens +
          FRAME_CYCLES * ((win.length == 0) ? 1 : longint'(win.length));
      windows[lane].record = -1;
      if (abort) begin
        end_window(lane, OUT_ABORTED, now, now);
      end
      void'(win_queue.pop_front());
      win_valid <= 1'b0;
    end else if (!win_valid && win_queue.size() != 0) begin
      win_valid <= 1'b1;
      win       <= win_queue[0];
    end
  endfunction

  // Lane status counts in sample-point cycles only. The next frame's status
  // follows from what the lane showed in this one.
  function automatic void junction_frame();
    for (int l = 0; l < N_LANES; l++) begin
      lane_step[l] <= 1'b0;
      lane_play_done[l] <= 1'b0;
      if (abort_next) begin
        continue;
      end
      if (mode_change[l]) begin
        lane_mode[l]   = mode_request[l];
        mode_change[l] = 1'b0;
      end
      case (lane_mode[l])
        MODE_REST: begin
          if (trim_differs[l]) begin
            lane_mode[l] = MODE_PLAY;
          end
        end
        MODE_PLAY: begin
          if (!trim_differs[l]) begin
            lane_mode[l]   = MODE_SETTLE;
            settle_left[l] = SETTLE_FRAMES;
          end
        end
        MODE_SETTLE: begin
          settle_left[l]--;
        end
        default: ;
      endcase
      if (lane_mode[l] == MODE_PLAY) begin
        lane_step[l] <= 1'b1;
      end else if (lane_mode[l] == MODE_SETTLE && settle_left[l] == 0) begin
        lane_play_done[l] <= 1'b1;
        lane_mode[l] = MODE_REST;
      end
      lane_correctable[l] <= (lane_mode[l] == MODE_REST);
      lane_correcting[l]  <= (lane_mode[l] == MODE_PLAY || lane_mode[l] == MODE_SETTLE);
    end
  endfunction

  // T* shows the new value from the cycle after sample point S
  function automatic void set_target(input int lane, input pos_t value, input longint sample);
    old_target[lane]   = model_target[lane];
    model_target[lane] = value;
    target_from[lane]  = sample + 1;
    target_until[lane] = sample;
  endfunction

  // What the unit must do in sample-point cycle S
  function automatic void model_sample(input longint sample);
    pos_t trim_before   [N_LANES];
    pos_t target_before [N_LANES];
    pos_t split_trim;
    trim_before   = model_trim;
    target_before = model_target;
    split_trim  = model_trim[split_from];
    if (write_pending && !abort) begin
      set_target(int'(write_pending_lane), tb_cam_clamp(write_pending_value, cfg_trim_max),
                 sample);
    end
    write_pending = 1'b0;
    for (int l = 0; l < N_LANES; l++) begin
      if (lane_step[l] && !abort) begin
        model_trim[l] = tb_cam_step(trim_before[l], target_before[l], cfg_trim_step);
        steps_made++;
      end
      if (lane_leave[l] && windows[l].state != WIN_NONE) begin
        end_window(l, REF_REFUSED, sample + 1 + l, sample + 1 + l);
      end
      if (lane_play_done[l] && windows[l].state == WIN_SETTLE) begin
        end_window(l, windows[l].outcome, sample + 1 + l, sample + 1 + l);
      end
      if ((windows[l].state == WIN_WAIT || windows[l].state == WIN_OPEN) &&
          windows[l].ends == sample) begin
        end_window(l, OUT_TIMEOUT, sample + 1 + l, sample + 1 + l);
      end
    end
    if (split_valid) begin
      model_trim[split_to] = split_trim;
      set_target(int'(split_to), split_trim, sample);
    end
  endfunction

  function automatic void model_cycle();
    begin
      if (abort) begin
        for (int l = 0; l < N_LANES; l++) begin
          if (windows[l].state != WIN_NONE) begin
            end_window(l, OUT_ABORTED, now, now);
          end
        end
      end
      if (frame_time.sample) begin
        model_sample(now);
      end

      // a clear acts in any cycle and drops a waiting write of its lane
      for (int l = 0; l < N_LANES; l++) begin
        if (lane_clear[l]) begin
          model_trim[l] = '0;
          set_target(l, '0, now);
          if (write_pending && int'(write_pending_lane) == l) begin
            write_pending = 1'b0;
          end
        end
      end
      if (target_wr_valid && now != shadow_write_at) begin
        write_pending       = 1'b1;
        write_pending_lane  = target_wr_lane;
        write_pending_value = target_wr_value;
      end

      // inputs of the next cycle, pulses only in sample points
      target_wr_valid <= write_next;
      target_wr_lane  <= write_lane_next;
      target_wr_value <= write_value_next;
      write_next = 1'b0;
      if (shadow_write_at == now + 1) begin
        target_wr_valid <= 1'b1;
        target_wr_lane  <= shadow_lane;
        target_wr_value <= shadow_value;
      end
      if (abort_from == now + 1) begin
        abort_next = 1'b1;
        abort_from = -1;
      end
      abort      <= abort_next;
      fault_ready <= fault_hold ? 1'b0 : fault_random ? ($urandom_range(0, 3) != 0) : 1'b1;
      if (fault_valid && !fault_ready) begin
        fault_stalls++;
      end
      lane_clear <= clear_next;
      clear_next = '0;
      if (sample_at(now + 1) == now + 1) begin
        junction_frame();
        for (int l = 0; l < N_LANES; l++) begin
          if (leave_at[l] == now + 1) leave_next[l] = 1'b1;
        end
        lane_leave  <= leave_next;
        split_valid <= split_next;
        split_from  <= split_from_next;
        split_to    <= split_to_next;
        leave_next = '0;
        split_next = 1'b0;
      end else begin
        lane_step      <= '0;
        lane_play_done <= '0;
        lane_leave     <= '0;
        split_valid    <= 1'b0;

        // the lane status levels count only in sample points
        if (status_glitch) begin
          lane_correctable <= N_LANES'($urandom());
          lane_correcting  <= N_LANES'($urandom());
        end
      end
    end
  endfunction

  // ==========================================================================
  // Core-side checks
  // ==========================================================================

  function automatic void check_results();
    int found;
    if (!result_valid) begin
      return;
    end
    found = -1;
    foreach (result_waits[i]) begin
      if (found < 0 && result_waits[i].lane == int'(result.lane) &&
          result_waits[i].window == int'(result.window) &&
          outcome_code(result_waits[i].outcome) == int'(result.outcome) &&
          result_waits[i].earliest <= now && now <= result_waits[i].latest) begin
        found = i;
      end
    end
    if (found < 0) begin
      fail($sformatf("unexpected result lane %0d window %0d outcome %0d", result.lane,
                     result.window, result.outcome));
      foreach (result_waits[i]) begin
        if (result_waits[i].lane == int'(result.lane)) begin
          $display("tb_bcy_cam:   lane %0d waits for window %0d outcome %0d in %0d to %0d",
                   result_waits[i].lane, result_waits[i].window,
                   outcome_code(result_waits[i].outcome), result_waits[i].earliest,
                   result_waits[i].latest);
        end
      end
    end else begin
      passed++;
      outcomes_seen[int'(result.outcome)]++;
      if (result_waits[found].record >= 0) begin
        record_done[result_waits[found].record] = 1'b1;
      end
      result_waits.delete(found);
    end
  endfunction

  fault_t fault_held;
  logic   fault_was_waiting;
  longint fault_loaded;

  // Requests of one lane and code merge while they wait. A fault offered from
  // cycle L was loaded at the end of L - 1 and holds the requests made up to
  // L - 2. A request made later is offered again after it.
  function automatic void check_faults();
    int found;
    int taken;
    if (fault_was_waiting && (!fault_valid || fault != fault_held)) begin
      fail("fault withdrawn or changed before it was taken");
    end
    if (fault_valid && !fault_was_waiting) begin
      fault_loaded = now - 1;
    end
    fault_was_waiting = fault_valid && !fault_ready;
    fault_held = fault;
    if (!fault_valid) begin
      return;
    end
    found = -1;
    foreach (fault_waits[i]) begin
      if (found < 0 && fault_waits[i].code == fault.code &&
          fault_waits[i].index == int'(fault.index) &&
          fault_waits[i].req_min + FAULT_LAT <= fault_loaded + 1) begin
        found = i;
      end
    end
    if (found < 0) begin
      fail($sformatf("unexpected fault %0d index %0d", fault.code, fault.index));
      return;
    end
    if (!fault_ready) begin
      return;
    end
    taken = 0;
    for (int i = fault_waits.size() - 1; i >= 0; i--) begin
      if (fault_waits[i].code == fault.code && fault_waits[i].index == int'(fault.index)) begin
        if (fault_waits[i].req_max < fault_loaded) begin
          fault_waits.delete(i);
          taken++;
        end else if (fault_waits[i].req_min < fault_loaded) begin
          fault_waits[i].optional = 1'b1;
        end
      end
    end
    if (taken == 0) begin
      fault_waits.delete(found);
    end
    faults_taken++;
    passed++;
  endfunction

  // The count lies between the strays that must have been counted and those
  // that may have been
  function automatic void check_counts();
    longint must;
    longint may;
    must = stray_seen;
    may  = stray_seen;
    foreach (stray_waits[i]) begin
      if (stray_waits[i].latest < now && !stray_waits[i].optional) must++;
      if (stray_waits[i].earliest <= now) may++;
    end
    if (longint'(stray_count) != stray_seen) begin
      if (longint'(stray_count) < stray_seen || longint'(stray_count) > may) begin
        fail($sformatf("stray count %0d, expected %0d to %0d", stray_count, must, may));
      end else begin
        for (longint n = stray_seen; n < longint'(stray_count); n++) begin
          record_done[stray_waits[0].record] = 1'b1;
          reset_strays += stray_waits[0].optional;
          stray_waits.pop_front();
          strays_counted++;
          passed++;
        end
      end
      stray_seen = longint'(stray_count);
    end
    if (longint'(stray_count) < must) begin
      fail($sformatf("stray count %0d, expected at least %0d", stray_count, must));
      while (stray_waits.size() != 0 && stray_waits[0].latest < now) begin
        record_done[stray_waits[0].record] = 1'b1;
        void'(stray_waits.pop_front());
        stray_seen++;
      end
    end
    // A camera reset drops what the FIFO still held, the youngest records,
    // and their strays are never counted
    if (longint'(drop_count) != drop_seen) begin
      int left;
      left = 0;
      for (int i = stray_waits.size() - 1; i >= 0; i--) begin
        if (stray_waits[i].optional) begin
          record_done[stray_waits[i].record] = 1'b1;
          stray_waits.delete(i);
          left++;
        end
      end
      if (longint'(drop_count) - drop_seen != longint'(left)) begin
        fail($sformatf("drop count from %0d to %0d with %0d records left in the FIFO", drop_seen,
                       drop_count, left));
      end else begin
        passed++;
      end
      drops_counted += int'(longint'(drop_count) - drop_seen);
      drop_seen = longint'(drop_count);
    end
  endfunction

  function automatic void check_lanes();
    for (int l = 0; l < N_LANES; l++) begin
      if (now >= interim_from[l] && now <= interim_until[l]) begin
        if (target[l] != interim_target[l]) begin
          fail($sformatf("lane %0d T* %0h before the record replaces it, expected the written %0h",
                         l, target[l], interim_target[l]));
        end
      end else if (now < target_from[l]) begin
        if (target[l] != old_target[l]) begin
          fail($sformatf("lane %0d T* %0h before its record, expected %0h", l, target[l],
                         old_target[l]));
          old_target[l] = target[l];
        end
      end else if (now <= target_until[l] && target[l] == old_target[l]) begin
        // record not written yet
      end else if (target[l] != model_target[l]) begin
        fail($sformatf("lane %0d T* %0h, expected %0h", l, target[l], model_target[l]));
        model_target[l] = target[l];
        old_target[l]   = target[l];
      end else begin
        if (target[l] != old_target[l] && now <= target_until[l] &&
            now - target_cross[l] > worst_target) begin
          worst_target = now - target_cross[l];
        end
        old_target[l]   = model_target[l];
        target_until[l] = now - 1;
      end
      if (trim[l] != model_trim[l]) begin
        fail($sformatf("lane %0d T %0h, expected %0h", l, trim[l], model_trim[l]));
        model_trim[l] = trim[l];
      end
      if (trim_differs[l] != (trim[l] != target[l])) begin
        fail($sformatf("lane %0d o_trim_differs %0b with T %0h and T* %0h", l, trim_differs[l],
                       trim[l], target[l]));
      end
    end
  endfunction

  function automatic void check_waits();
    foreach (result_waits[i]) begin
      if (result_waits[i].latest < now) begin
        fail($sformatf("lane %0d window %0d outcome %0d not posted by cycle %0d",
                       result_waits[i].lane, result_waits[i].window,
                       outcome_code(result_waits[i].outcome), result_waits[i].latest));
        if (result_waits[i].record >= 0) begin
          record_done[result_waits[i].record] = 1'b1;
        end
        result_waits.delete(i);
        break;
      end
    end
    foreach (fault_waits[i]) begin
      // cycles in which a fault waited for ready do not count
      if (fault_waits[i].req_max + FAULT_WAIT + (fault_stalls - fault_waits[i].stalls) < now) begin
        if (!fault_waits[i].optional) begin
          fail($sformatf("fault %0d index %0d not offered by cycle %0d", fault_waits[i].code,
                         fault_waits[i].index, fault_waits[i].req_max + FAULT_WAIT));
        end
        fault_waits.delete(i);
        break;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // a result shown in this cycle still holds its register
      if (!win_ready && win_valid && windows[int'(win.lane)].state == WIN_NONE &&
          !result_pending(int'(win.lane))) begin
        fail($sformatf("o_win_ready low for idle lane %0d", win.lane));
      end
      check_results();
      check_faults();
      check_counts();
      check_lanes();
      check_waits();
      tick_base = now - longint'(tick);
      drive_windows();
      model_cycle();
    end
  end

  function automatic logic result_pending(input int lane);
    foreach (result_waits[i]) begin
      if (result_waits[i].lane == lane) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_sample();
    @(posedge clk);
    while (!frame_time.sample) @(posedge clk);
  endtask

  task automatic set_config(input int new_gain, input pos_t new_err_max, input pos_t new_trim_max,
                            input pos_t new_trim_step);
    @(posedge clk);
    cfg_gain      = new_gain;
    cfg_err_max   = new_err_max;
    cfg_trim_max  = new_trim_max;
    cfg_trim_step = new_trim_step;
    gain      <= GAIN_W'(new_gain);
    err_max   <= new_err_max;
    trim_max  <= new_trim_max;
    trim_step <= new_trim_step;
    @(posedge clk);
  endtask

  // Sets a lane's mode at the next sample point
  task automatic set_mode(input int lane, input lane_mode_e mode);
    mode_request[lane] = mode;
    mode_change[lane]  = 1'b1;
    while (mode_change[lane]) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic set_position(input int lane, input pos_t x);
    @(posedge clk);
    lane_pos[lane] <= x;
    @(posedge clk);
  endtask

  function automatic void queue_window(input int lane, input int number, input int frames);
    cam_win_t command;
    command        = '0;
    command.lane   = lane_t'(lane);
    command.window = win_num_t'(number);
    command.length = WIN_LEN_W'(frames);
    win_queue.push_back(command);
  endfunction

  // Issues a window, waits until it is open and returns its number
  task automatic open_window(input int lane, input int frames, output int number);
    int spent;
    window_number[lane] = (window_number[lane] + 1) % 256;
    number = window_number[lane];
    @(posedge clk);
    queue_window(lane, number, frames);
    spent = 0;
    while (!(windows[lane].state != WIN_NONE && windows[lane].number == number &&
             now > windows[lane].opens + 1) && spent < WAIT_BUDGET) begin
      @(posedge clk);
      spent++;
    end
    if (spent >= WAIT_BUDGET) begin
      $fatal(1, "tb_bcy_cam: window %0d of lane %0d never taken", number, lane);
    end
  endtask

  task automatic wait_lane_done(input int lane, input int budget);
    int spent;
    spent = 0;
    while ((windows[lane].state != WIN_NONE || result_pending(lane)) && spent < budget) begin
      @(posedge clk);
      spent++;
    end
    if (spent >= budget) begin
      fail($sformatf("lane %0d window %0d never ended", lane, windows[lane].number));
    end
  endtask

  task automatic wait_record(input int id, input int budget);
    int spent;
    spent = 0;
    while (!record_done[id] && spent < budget) begin
      @(posedge clk);
      spent++;
    end
    if (spent >= budget) begin
      fail($sformatf("record %0d never had an effect", id));
    end
  endtask

  // Record for lane and window with a measured position off x by offset
  function automatic cam_rec_t make_record(input int lane, input int number, input logic found,
                                           input pos_t x, input longint offset);
    cam_rec_t rec;
    pos_t     position;
    rec          = '0;
    if ($urandom_range(0, 3) == 0) rec.reserved = CAM_RESERVED_W'($urandom());
    rec.lane     = lane_t'(lane);
    rec.window   = win_num_t'(number);
    rec.found    = found;
    position     = x + offset;
    rec.m        = position[63:16];
    return rec;
  endfunction

  // ==========================================================================
  // Scenarios of one lane
  // ==========================================================================

  typedef enum int {
    KIND_SMALL,
    KIND_ZERO,
    KIND_LARGE,
    KIND_NOT_FOUND,
    KIND_TOO_FAR,
    KIND_REFUSED,
    KIND_IDLE,
    KIND_TIMEOUT,
    KIND_TWICE,
    KIND_WRONG,
    KIND_LATE,
    KIND_LEAVE,
    KIND_LEAVE_RECORD,
    KIND_LEAVE_SETTLE,
    KIND_WRITE_RECORD,
    KIND_COUNT
  } kind_e;

  // A lane at rest, a window and at most two records
  task automatic lane_scenario(input int lane, input kind_e kind);
    int       number;
    int       id;
    int       frames;
    pos_t     x;
    longint   offset;
    cam_rec_t rec;

    x = random_long();
    if ($urandom_range(0, 3) == 0) x = x >>> 20;
    if (kind == KIND_ZERO) x[15:0] = '0;
    set_position(lane, x);
    case (kind)
      KIND_REFUSED: set_mode(lane, MODE_MOVING);
      KIND_IDLE:    set_mode(lane, MODE_IDLE);
      default:      set_mode(lane, MODE_REST);
    endcase

    frames = (kind == KIND_TIMEOUT) ? $urandom_range(0, 3) : $urandom_range(12, 40);
    open_window(lane, frames, number);

    // a second window for the lane waits for the first to end
    if (kind == KIND_TIMEOUT && $urandom_range(0, 1) == 0) begin
      window_number[lane] = (window_number[lane] + 1) % 256;
      queue_window(lane, window_number[lane], $urandom_range(0, 2));
      second_windows++;
    end

    offset = random_long() % (cfg_err_max + 1);
    case (kind)
      KIND_ZERO:      offset = 0;
      KIND_LARGE, KIND_LEAVE_SETTLE:
        offset = (random_long() % (cfg_err_max + 1)) | (cfg_err_max >>> 1);
      KIND_TOO_FAR:   offset = cfg_err_max + 65536 + (random_long() % UM);
      default: ;
    endcase
    if ($urandom_range(0, 1) == 0) offset = -offset;
    rec = make_record(lane, number, kind != KIND_NOT_FOUND, x, offset);
    if (kind == KIND_WRONG) rec.window = win_num_t'(number + $urandom_range(1, 255));

    case (kind)
      KIND_TIMEOUT: begin
        wait_lane_done(lane, 200);
        if ($urandom_range(0, 1) == 0) begin
          id = send(rec);
          wait_record(id, 400);
        end
      end
      KIND_LATE: begin
        wait_cycles(FRAME_CYCLES);
        leave_next[lane] = 1'b1;
        wait_lane_done(lane, 200);
        id = send(rec);
        wait_record(id, 400);
      end
      KIND_LEAVE: begin
        wait_cycles($urandom_range(0, 3 * FRAME_CYCLES));
        leave_next[lane] = 1'b1;
        wait_lane_done(lane, 200);
      end
      KIND_TWICE: begin
        id = send(rec);
        rec.m = rec.m ^ 48'h1;
        id = send(rec);
        wait_record(id, 400);
        wait_lane_done(lane, WAIT_BUDGET);
      end
      KIND_LEAVE_SETTLE: begin
        int spent;
        id = send(rec);
        spent = 0;
        while (windows[lane].state != WIN_NONE && lane_mode[lane] != MODE_PLAY &&
               spent < 40 * FRAME_CYCLES) begin
          @(posedge clk);
          spent++;
        end
        if (windows[lane].state == WIN_SETTLE) begin
          leave_next[lane] = 1'b1;
          leaves_settling++;
        end
        wait_lane_done(lane, WAIT_BUDGET);
        wait_rest(lane, WAIT_BUDGET);
      end
      KIND_WRITE_RECORD: begin
        write_planned[lane]    = 1'b1;
        write_plan_value[lane] = random_long() % (cfg_trim_max + cfg_trim_max / 4 + 1);
        void'(send(rec));
        wait_lane_done(lane, WAIT_BUDGET);
        wait_rest(lane, WAIT_BUDGET);
      end
      KIND_LEAVE_RECORD: begin
        leave_planned[lane] = 1'b1;
        id = send(rec);
        wait_lane_done(lane, WAIT_BUDGET);
      end
      KIND_WRONG: begin
        id = send(rec);
        wait_record(id, 400);
        leave_next[lane] = 1'b1;
        wait_lane_done(lane, 200);
      end
      default: begin
        id = send(rec);
        wait_lane_done(lane, WAIT_BUDGET);
      end
    endcase
    set_mode(lane, MODE_REST);
  endtask

  task automatic lane_traffic(input int lane, input int count);
    for (int i = 0; i < count; i++) begin
      lane_scenario(lane, kind_e'($urandom_range(0, KIND_COUNT - 1)));
    end
  endtask

  task automatic all_lanes(input int count);
    for (int l = 0; l < N_LANES; l++) begin
      automatic int lane = l;
      fork
        lane_traffic(lane, count);
      join_none
    end
    wait fork;
  endtask

  // Clear pulse on every lane, so that T = T* = 0 before new limits
  task automatic clear_lanes();
    @(posedge clk);
    while (sample_at(now + 1) != now + 1) @(posedge clk);
    clear_next = '1;
    wait_sample();
    wait_sample();
  endtask

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Stray records on rotating lanes, no windows open
  task automatic stray_burst(input int count);
    for (int i = 0; i < count; i++) begin
      void'(send(make_record(i % N_LANES, 0, 1'b1, random_long(), 0)));
    end
  endtask

  task automatic clear_model();
    for (int l = 0; l < N_LANES; l++) begin
      model_trim[l]    = '0;
      model_target[l]  = '0;
      old_target[l]    = '0;
      target_from[l]   = 0;
      target_until[l]  = 0;
      windows[l].state = WIN_NONE;
      window_number[l] = $urandom_range(200, 255);
      lane_mode[l]     = MODE_REST;
      settle_left[l]   = 0;
    end
    result_waits.delete();
    fault_waits.delete();
    stray_waits.delete();
    win_queue.delete();
    stray_seen        = 0;
    drop_seen         = 0;
    last_pop_min      = 0;
    last_pop_max      = 0;
    write_pending     = 1'b0;
    fault_was_waiting = 1'b0;
  endtask

  task automatic core_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;

    // records taken before the camera side has seen the reset are lost
    lose_crossing = 1'b1;
    fork
      begin
        repeat (RESET_SEEN + 1) @(posedge cam_clk);
        lose_crossing = 1'b0;
      end
    join_none
    foreach (record_done[id]) record_done[id] = 1'b1;
    clear_model();
    win_valid        = 1'b0;
    target_wr_valid  = 1'b0;
    lane_step        = '0;
    lane_play_done   = '0;
    lane_leave       = '0;
    lane_clear       = '0;
    split_valid      = 1'b0;
    abort            = 1'b0;
    lane_correctable = '1;
    lane_correcting  = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Records queued at the camera keep coming through the reset, so one
  // waits on the port when ready returns
  task automatic core_reset_mid(input int burst);
    int first;
    begin_step("core reset alone in traffic");
    stray_burst(burst);
    wait_cycles($urandom_range(0, 40));
    recovering = 1'b1;
    ready_fell = 1'b0;
    core_reset(4 + $urandom_range(0, 20));
    first = send(make_record(3, 0, 1'b1, random_long(), 0));
    wait_record(first, 4000);
    wait_cycles(40);
    $display("tb_bcy_cam: core reset, %0d records lost, stray count %0d after it", lost_records,
             stray_count);
  endtask

  // Records still in the FIFO at a camera reset are dropped and counted,
  // the rest are strays, and none comes twice
  task automatic cam_reset_mid(input int burst, input int keep);
    longint drops_before;
    int     in_flight;
    int     number;
    int     first;
    pos_t   x;
    begin_step("camera reset alone in traffic");
    wait_cycles(50);
    x = random_long();
    set_position(5, x);
    set_mode(5, MODE_REST);
    open_window(5, 200, number);
    // back to back, so that a faster camera fills the FIFO before the reset
    gap_max = 0;
    stray_burst(burst);
    first = send(make_record(5, number, 1'b1, x, 0));
    while (cam_queue.size() > keep) @(posedge cam_clk);
    recovering = 1'b1;
    ready_fell = 1'b0;
    hold_valid = 1'b1;
    cam_rst_n <= 1'b0;
    @(posedge cam_clk);
    reset_strays  = 0;
    drops_before  = drop_seen;
    in_flight     = stray_waits.size();
    foreach (stray_waits[i]) stray_waits[i].optional = 1'b1;
    foreach (fault_waits[i]) fault_waits[i].optional = 1'b1;
    repeat ($urandom_range(1, 6)) @(posedge cam_clk);
    cam_rst_n <= 1'b1;
    @(posedge cam_clk);
    hold_valid = 1'b0;
    wait_record(first, 4000);
    gap_max = 3;
    wait_cycles(40);
    if (reset_strays + (drop_seen - drops_before) != in_flight) begin
      fail($sformatf("%0d records in flight at a camera reset, %0d counted strays and %0d drops",
                     in_flight, reset_strays, drop_seen - drops_before));
    end else begin
      passed++;
    end
    for (int i = stray_waits.size() - 1; i >= 0; i--) begin
      if (stray_waits[i].optional) stray_waits.delete(i);
    end
    $display("tb_bcy_cam: camera reset with %0d in flight, %0d strays, %0d dropped", in_flight,
             reset_strays, drop_seen - drops_before);
  endtask

  // One reset during the other or during its recovery. The core reset clears
  // every count, so nothing of the traffic before it may show afterwards.
  task automatic both_resets(input logic camera_first);
    int first;
    begin_step(camera_first ? "core reset during a camera reset" :
               "camera reset during the recovery from a core reset");
    gap_max = 0;
    stray_burst(30);
    while (cam_queue.size() > 10) @(posedge cam_clk);
    recovering = 1'b1;
    ready_fell = 1'b0;
    hold_valid = 1'b1;
    if (camera_first) begin
      cam_rst_n <= 1'b0;
      @(posedge cam_clk);
      foreach (stray_waits[i]) stray_waits[i].optional = 1'b1;
      foreach (fault_waits[i]) fault_waits[i].optional = 1'b1;
      repeat ($urandom_range(1, 4)) @(posedge cam_clk);
      fork
        core_reset(4 + $urandom_range(0, 8));
        begin
          repeat ($urandom_range(0, 6)) @(posedge cam_clk);
          cam_rst_n <= 1'b1;
        end
      join
    end else begin
      fork
        core_reset(4 + $urandom_range(0, 8));
        begin
          repeat ($urandom_range(2, 8)) @(posedge cam_clk);
          cam_rst_n <= 1'b0;
          repeat ($urandom_range(1, 4)) @(posedge cam_clk);
          cam_rst_n <= 1'b1;
        end
      join
    end
    @(posedge cam_clk);
    hold_valid = 1'b0;
    first = send(make_record(2, 0, 1'b1, random_long(), 0));
    wait_record(first, 4000);
    gap_max = 3;
    wait_cycles(40);
  endtask

  // ==========================================================================
  // Trim, target and abort scenarios
  // ==========================================================================

  task automatic write_target(input int lane, input pos_t value);
    @(posedge clk);
    write_next       = 1'b1;
    write_lane_next  = lane_t'(lane);
    write_value_next = value;
    @(posedge clk);
  endtask

  task automatic wait_rest(input int lane, input int budget);
    int spent;
    spent = 0;
    while ((lane_mode[lane] != MODE_REST || trim_differs[lane]) && spent < budget) begin
      @(posedge clk);
      spent++;
    end
    if (spent >= budget) begin
      fail($sformatf("lane %0d never came to rest at T*", lane));
    end
  endtask

  // One record with a measured position m (Q16.32) against x, on a resting lane
  task automatic edge_record(input int lane, input pos_t x, input longint m, input logic found);
    int       number;
    cam_rec_t rec;
    set_position(lane, x);
    set_mode(lane, MODE_REST);
    open_window(lane, 40, number);
    rec        = '0;
    rec.lane   = lane_t'(lane);
    rec.window = win_num_t'(number);
    rec.found  = found;
    rec.m      = m[47:0];
    void'(send(rec));
    wait_lane_done(lane, WAIT_BUDGET);
  endtask

  // x for a record of m to give the error e, exactly
  function automatic pos_t x_for(input longint m, input pos_t e);
    pos_t m_pos;
    m_pos = pos_t'(m) <<< 16;
    return m_pos - e;
  endfunction

  // Sets T* by a software write and plays to it
  task automatic move_trim(input int lane, input pos_t value);
    write_target(lane, value);
    wait_sample();
    wait_sample();
    wait_rest(lane, WAIT_BUDGET);
  endtask

  // Records at the ends of m, x, ERR_MAX, TRIM_MAX and the gain
  task automatic run_edges();
    localparam longint M_TOP = (longint'(1) <<< 47) - 1;
    localparam longint M_LOW = -(longint'(1) <<< 47);
    pos_t err_top;
    begin_step("records at the limits");
    clear_lanes();
    err_top = pos_t'(64'hffff_ffff) << REG_SHIFT;
    set_config(16'h8000, err_top, TRIM_SAT, err_top);

    // a 64-bit difference would wrap to a small error
    edge_record(0, 64'sh8000_0000_0000_0000, M_TOP, 1'b1);
    edge_record(1, 64'sh7fff_ffff_ffff_ffff, M_LOW, 1'b1);
    edge_record(2, 64'sh8000_0000_0000_0000, M_LOW, 1'b1);
    edge_record(3, x_for(M_TOP, 0), M_TOP, 1'b1);

    // e at ERR_MAX and one beyond, both signs
    edge_record(4, x_for(M_TOP, err_top), M_TOP, 1'b1);
    edge_record(5, x_for(M_TOP, err_top + 1), M_TOP, 1'b1);
    edge_record(6, x_for(M_LOW, -err_top), M_LOW, 1'b1);
    edge_record(7, x_for(M_LOW, -err_top - 1), M_LOW, 1'b1);
    edge_record(0, x_for(0, err_top + 1), 0, 1'b0);

    // T at +TRIM_MAX and -TRIM_MAX, then one ulp past it
    move_trim(1, TRIM_SAT);
    edge_record(1, x_for(5, 0), 5, 1'b1);
    edge_record(1, x_for(5, -1), 5, 1'b1);
    move_trim(2, -TRIM_SAT);
    edge_record(2, x_for(-5, 0), -5, 1'b1);
    edge_record(2, x_for(-5, 1), -5, 1'b1);

    // gain of one ulp and just under one
    set_config(16'h0001, err_top, TRIM_SAT, err_top);
    edge_record(3, x_for(9, -1), 9, 1'b1);
    edge_record(3, x_for(9, 32768), 9, 1'b1);
    edge_record(3, x_for(9, -32769), 9, 1'b1);
    set_config(16'h7fff, err_top, TRIM_SAT, err_top);
    edge_record(4, x_for(-9, 32768), -9, 1'b1);
    edge_record(4, x_for(-9, -1), -9, 1'b1);
    edge_record(4, x_for(-9, -32768), -9, 1'b1);

    // ERR_MAX and TRIM_MAX of zero
    clear_lanes();
    set_config(16'h8000, '0, '0, UM);
    edge_record(5, x_for(3, 0), 3, 1'b1);
    edge_record(5, x_for(3, 1), 3, 1'b1);
    edge_record(5, x_for(3, -1), 3, 1'b1);
    set_config(16'h8000, UM, '0, UM);
    edge_record(6, x_for(3, 12345), 3, 1'b1);

    // TRIM_MAX lowered below T keeps T and T*, and limits the next record
    set_config(16'h8000, err_top, TRIM_SAT, err_top);
    move_trim(3, TRIM_SAT);
    set_config(16'h8000, err_top, UM, UM / 4);
    wait_cycles(3 * FRAME_CYCLES);
    edge_record(3, x_for(7, 0), 7, 1'b1);

    // TRIM_STEP larger than the distance, and of one ulp
    set_config(16'h8000, err_top, TRIM_SAT, err_top);
    edge_record(7, x_for(M_TOP, UM), M_TOP, 1'b1);
    set_config(16'h8000, err_top, TRIM_SAT, pos_t'(1) << REG_SHIFT);
    edge_record(0, x_for(0, -(pos_t'(5) << REG_SHIFT) - 3), 0, 1'b1);
  endtask

  // Software targets, clamped, then played without a window
  task automatic run_writes();
    begin_step("software targets");
    for (int l = 0; l < N_LANES; l++) begin
      set_mode(l, MODE_REST);
    end
    write_target(0, TRIM_SAT + 12345);
    wait_sample();
    write_target(1, -TRIM_SAT - 1);
    wait_sample();
    write_target(2, 64'sh7fff_ffff_ffff_ffff);
    wait_sample();
    write_target(3, random_long() % cfg_trim_max);
    wait_sample();
    // a second target while the lane plays toward the first
    write_target(5, 3 * UM);
    repeat (3) wait_sample();
    write_target(5, -2 * UM);
    wait_sample();

    // a later write before the sample point replaces an earlier one
    while (sample_at(now + 4) != now + 4) @(posedge clk);
    write_target(4, 5 * UM);
    write_target(4, -UM / 3);
    wait_sample();
    wait_sample();
    for (int l = 0; l < 6; l++) begin
      wait_rest(l, WAIT_BUDGET);
    end
  endtask

  // A split partner takes T with T* = T, a clear sets both to zero
  task automatic run_split_clear();
    begin_step("split and clear");
    @(posedge clk);
    while (sample_at(now + 1) != now + 1) @(posedge clk);
    split_next      = 1'b1;
    split_from_next = lane_t'(3);
    split_to_next   = lane_t'(6);
    wait_sample();
    wait_cycles(2);
    wait_rest(6, 100);
    @(posedge clk);
    while (sample_at(now + 1) != now + 1) @(posedge clk);
    clear_next = 8'b0000_0101;
    wait_sample();
    wait_cycles(5);
    // and one between sample points
    clear_next = 8'b0100_0000;
    wait_cycles(2);
  endtask

  // Abort with windows waiting, open and settling, then a clear of every lane
  task automatic run_abort();
    int   number;
    pos_t x;
    begin_step("abort");
    set_config(16'h8000, pos_t'(64'hffff_ffff) << REG_SHIFT, TRIM_SAT, UM / 64);
    x = random_long();
    set_position(0, x);
    set_mode(0, MODE_REST);
    open_window(0, 100, number);
    void'(send(make_record(0, number, 1'b1, x, UM)));
    while (windows[0].state != WIN_SETTLE) @(posedge clk);
    wait_cycles(6 * FRAME_CYCLES);
    set_mode(1, MODE_REST);
    open_window(1, 100, number);
    queue_window(2, 77, 50);
    wait_cycles(2);
    @(posedge clk);
    abort_next = 1'b1;
    wait_cycles(3 * FRAME_CYCLES);
    // a record, a window, a write and a split during the abort
    void'(send(make_record(1, number, 1'b1, x, 0)));
    queue_window(4, 9, 50);
    write_target(3, UM);
    wait_sample();
    @(posedge clk);
    while (sample_at(now + 1) != now + 1) @(posedge clk);
    split_next      = 1'b1;
    split_from_next = lane_t'(0);
    split_to_next   = lane_t'(5);
    wait_sample();
    wait_cycles(4 * FRAME_CYCLES);
    @(posedge clk);
    while (sample_at(now + 1) != now + 1) @(posedge clk);
    clear_next = '1;
    for (int l = 0; l < N_LANES; l++) lane_mode[l] = MODE_REST;
    wait_sample();
    @(posedge clk);
    abort_next = 1'b0;
    wait_cycles(4 * FRAME_CYCLES);
  endtask

  // A record decided at the sample point where an abort takes effect ends
  // ABORTED, with T* untouched and no fault
  task automatic run_abort_decide(input int lane);
    int     number;
    pos_t   x;
    begin_step("abort in a record's decision frame");
    x = random_long();
    set_position(lane, x);
    set_mode(lane, MODE_REST);
    open_window(lane, 40, number);
    abort_planned = 1'b1;
    void'(send(make_record(lane, number, 1'b1, x, UM / 2)));
    while (cam_queue.size() != 0) @(posedge clk);
    wait_cycles(2);

    // a record whose decision frame was not certain goes on as usual
    if (abort_planned) begin
      abort_planned = 1'b0;
      wait_lane_done(lane, WAIT_BUDGET);
      return;
    end
    while (!abort) @(posedge clk);
    wait_cycles(3 * FRAME_CYCLES);
    @(posedge clk);
    while (sample_at(now + 1) != now + 1) @(posedge clk);
    clear_next = '1;
    for (int l = 0; l < N_LANES; l++) lane_mode[l] = MODE_REST;
    wait_sample();
    @(posedge clk);
    abort_next = 1'b0;
    wait_cycles(2 * FRAME_CYCLES);
  endtask

  // TRIM_STEP 0 never reaches T*, so the window settles until the abort
  task automatic run_step_zero();
    int   number;
    pos_t x;
    pos_t trim_held;
    begin_step("TRIM_STEP 0");
    set_config(16'h8000, UM, TRIM_SAT, '0);
    trim_held = trim[2];
    x = random_long();
    set_position(2, x);
    set_mode(2, MODE_REST);
    open_window(2, 40, number);
    void'(send(make_record(2, number, 1'b1, x, UM / 2)));
    wait_cycles(10 * FRAME_CYCLES);
    if (trim[2] != trim_held || target[2] == trim_held || !lane_correcting[2]) begin
      fail("TRIM_STEP 0 moved T or left T* alone");
    end
    @(posedge clk);
    abort_next = 1'b1;
    wait_cycles(2 * FRAME_CYCLES);
    @(posedge clk);
    while (sample_at(now + 1) != now + 1) @(posedge clk);
    clear_next = 8'b0000_0100;
    lane_mode[2] = MODE_REST;
    wait_sample();
    @(posedge clk);
    abort_next = 1'b0;
    wait_cycles(2 * FRAME_CYCLES);
  endtask

  // Core cycle in progress at time t, as now counts it
  function automatic longint cycle_at(input realtime t);
    return longint'($floor((t - CORE_LOW) / (CORE_LOW + CORE_HIGH))) + 1;
  endfunction

  // Queues a record so that it crosses the port in core cycle target, with
  // the FIFO empty and no gaps. Queued on a falling camera edge, the record
  // is offered at the next rising edge and taken at the one after.
  task automatic send_in_cycle(input cam_rec_t rec, input longint target, output logic sent);
    realtime taken_at;
    sent = 1'b0;
    forever begin
      @(negedge cam_clk);
      taken_at = $realtime + cam_period / 2 + cam_period;
      if (cycle_at(taken_at) > target) begin
        return;
      end
      if (cycle_at(taken_at) == target &&
          (taken_at - CORE_LOW) % (CORE_LOW + CORE_HIGH) != 0) begin
        void'(send(rec));
        sent = 1'b1;
        return;
      end
    end
  endtask

  // Records popped in the last cycle of a window and the one after, in the
  // first cycle it is open and the one before. A try that misses its cycle
  // lets the window time out, and the next one starts after a random wait so
  // that the camera edges fall elsewhere in the frame.
  task automatic run_window_edges(input int hits, input int tries);
    int       number;
    int       lane;
    int       tried;
    logic     sent;
    pos_t     x;
    cam_rec_t rec;
    begin_step("records at the window edges");
    set_config(16'h8000, UM, TRIM_SAT, UM / 4);
    gap_max = 0;
    wait_cycles(100);
    for (int edge_kind = 0; edge_kind < 4; edge_kind++) begin
      tried = 0;
      sent  = 1'b0;
      while (edges_hit[edge_kind] < hits && tried < tries) begin
        lane = tried % N_LANES;
        tried++;
        x = random_long();
        set_position(lane, x);
        set_mode(lane, MODE_REST);
        wait_cycles($urandom_range(0, 2 * FRAME_CYCLES));
        window_number[lane] = (window_number[lane] + 1) % 256;
        number = window_number[lane];
        rec = make_record(lane, number, 1'b1, x, random_long() % UM);

        // a window issued just after a sample point opens a frame later
        @(posedge clk);
        while (sample_at(now) != now) @(posedge clk);
        queue_window(lane, number, (edge_kind < 2) ? 2 : 1);
        while (!(windows[lane].state != WIN_NONE && windows[lane].number == number)) begin
          @(posedge clk);
        end
        case (edge_kind)
          0: send_in_cycle(rec, windows[lane].ends - 3, sent);
          1: send_in_cycle(rec, windows[lane].ends - 1, sent);
          2: send_in_cycle(rec, windows[lane].opens - 1, sent);
          default: send_in_cycle(rec, windows[lane].opens - 3, sent);
        endcase
        edges_hit[edge_kind] += sent;
        wait_lane_done(lane, WAIT_BUDGET);
        wait_rest(lane, WAIT_BUDGET);
      end
    end
    gap_max = 3;
  endtask

  // The camera sees the ion at x + T + s with a hidden offset s and noise of
  // at most V, quantized to Q16.32. Each record after the play of the one
  // before must bring T to -s within the bound of the convergence rule.
  task automatic run_converge(input int lane, input int gain_code, input longint noise,
                              input int records);
    real      k;
    real      start_error;
    real      limit;
    real      ripple;
    real      error;
    pos_t     x;
    pos_t     offset;
    pos_t     seen;
    int       number;
    cam_rec_t rec;
    begin_step($sformatf("convergence at K = 0x%04h, noise %0d", gain_code, noise));
    clear_lanes();
    set_config(gain_code, 4 * UM, TRIM_SAT, UM / 8);
    k      = real'(gain_code) / 32768.0;
    x      = random_long() >>> 4;
    offset = (random_long() % (2 * UM)) | 1;
    set_position(lane, x);
    start_error = (offset < 0) ? -real'(offset) : real'(offset);

    // noise and the quantization of m, in ulps
    ripple = real'(noise) + 65536.0;
    for (int n = 1; n <= records; n++) begin
      seen = x + model_trim[lane] + offset + ((noise == 0) ? 0 : (random_long() % (noise + 1)));
      set_mode(lane, MODE_REST);
      open_window(lane, 40, number);
      rec        = '0;
      rec.lane   = lane_t'(lane);
      rec.window = win_num_t'(number);
      rec.found  = 1'b1;
      rec.m      = seen[63:16];
      void'(send(rec));
      wait_lane_done(lane, WAIT_BUDGET);
      wait_rest(lane, WAIT_BUDGET);
      error = real'(trim[lane] + offset);
      if (error < 0) error = -error;
      limit = ((1.0 - k) ** n) * start_error + (1.0 - (1.0 - k) ** n) * (ripple + 1.0 / k) + 2.0;
      if (error > limit) begin
        fail($sformatf("lane %0d after %0d records T + s is %0.0f ulps, bound %0.0f", lane, n,
                       error, limit));
      end else begin
        passed++;
      end
    end
  endtask

  // ==========================================================================
  // One pass of every step at the camera clock in use
  // ==========================================================================

  task automatic run_pass();
    pos_t random_max;
    $display("tb_bcy_cam: camera clock period %0d ps", cam_period);

    begin_step("one lane, K = 1");
    set_config(16'h8000, 12 * UM, 2 * UM, UM / 4);
    for (int k = 0; k < KIND_COUNT; k++) begin
      lane_scenario(k % N_LANES, kind_e'(k));
    end

    begin_step("eight lanes, K = 1, lane status random between sample points");
    status_glitch = 1'b1;
    all_lanes(6);
    set_config(16'h8000, UM, TRIM_SAT, UM / 16);
    all_lanes(3);
    status_glitch = 1'b0;

    begin_step("eight lanes, K = 0x7fff, small limits");
    clear_lanes();
    set_config(16'h7fff, pos_t'(64'h0300_0000) << REG_SHIFT, pos_t'(64'h0100_0000) << REG_SHIFT,
               pos_t'(64'h0010_0000) << REG_SHIFT);
    all_lanes(5);

    begin_step("eight lanes, K = 1 ulp, widest limits");
    set_config(16'h0001, pos_t'(64'hffff_ffff) << REG_SHIFT, TRIM_SAT,
               pos_t'(64'hffff_ffff) << REG_SHIFT);
    all_lanes(3);

    begin_step("eight lanes, K = 0, faults held for long stretches");
    set_config(16'h0000, UM, TRIM_SAT, UM);
    fork
      all_lanes(3);
      repeat (6) begin
        wait_cycles($urandom_range(50, 300));
        fault_hold = 1'b1;
        wait_cycles($urandom_range(100, 600));
        fault_hold = 1'b0;
      end
    join
    fault_hold = 1'b0;

    begin_step("eight lanes, random gain, no gaps");
    gap_max = 0;
    random_max = pos_t'($urandom_range(0, 32'h8000_0000)) << REG_SHIFT;
    set_config($urandom_range(0, 16'h8000), pos_t'($urandom()) << REG_SHIFT, random_max,
               (random_max >> $urandom_range(0, 5)) + (pos_t'(1) << REG_SHIFT));
    all_lanes(4);
    gap_max = 3;

    run_edges();
    run_window_edges(edges_hit[0] + 3, 60);
    run_converge(1, 16'h8000, 0, 2);
    run_converge(2, 16'h4000, 64'd1 << 32, 8);
    run_converge(3, 16'h1234, 64'd1 << 36, 10);
    set_config(16'h8000, UM, TRIM_SAT, UM / 16);
    run_writes();
    run_split_clear();
    run_step_zero();
    run_abort();
    for (int i = 0; i < 4; i++) begin
      run_abort_decide(i * 2 + 1);
    end

    begin_step("stray burst, no gaps");
    gap_max = 0;
    stray_burst(40);
    wait_cycles(400);
    gap_max = 3;

    cam_reset_mid(40, 4);
    cam_reset_mid(12, 6);
    core_reset_mid(24);
    wait_cycles(100);
    cam_reset_mid(40, 2);
    both_resets(1'b1);
    both_resets(1'b0);
    cam_reset_mid(30, 3);

    begin_step("eight lanes after the resets");
    set_config(16'h4000, UM, TRIM_SAT, UM / 8);
    all_lanes(2);
    wait_cycles(200);
  endtask

  // The camera side is held in reset while its clock changes
  task automatic change_camera_clock(input int mhz);
    begin_step($sformatf("camera clock to %0d MHz", mhz));
    while (cam_queue.size() != 0) @(posedge clk);
    wait_cycles(40);
    recovering = 1'b1;
    ready_fell = 1'b0;
    @(posedge cam_clk);
    cam_rst_n <= 1'b0;
    repeat (3) @(posedge cam_clk);
    cam_period = 1_000_000 / mhz;
    repeat (3) @(posedge cam_clk);
    cam_rst_n <= 1'b1;
    while (recovering) @(posedge cam_clk);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int   self_errors;
    passed          = 0;
    failed          = 0;
    prints          = 0;
    step_name       = "reset";
    record_next     = 0;
    gap_max         = 3;
    gap_left        = 0;
    hold_valid      = 1'b0;
    recovering      = 1'b1;
    ready_fell      = 1'b0;
    lose_crossing   = 1'b0;
    lost_records    = 0;
    shadow_write_at = -1;
    writes_replaced = 0;
    for (int l = 0; l < N_LANES; l++) begin
      write_planned[l] = 1'b0;
      interim_from[l]  = -1;
      interim_until[l] = -2;
      mode_change[l]   = 1'b0;
      leave_planned[l] = 1'b0;
      leave_at[l]      = -1;
    end
    core_reset_age  = 0;
    fault_random    = 1'b1;
    fault_hold      = 1'b0;
    status_glitch   = 1'b0;
    fault_stalls    = 0;
    leave_next      = '0;
    clear_next      = '0;
    split_next      = 1'b0;
    write_next      = 1'b0;
    abort_next      = 1'b0;
    abort_planned   = 1'b0;
    worst_target    = 0;
    abort_from      = -1;
    cam_valid       = 1'b0;
    cam_data        = '0;
    lane_pos        = '0;
    tick_base       = 0;
    fault_ready     = 1'b1;
    cam_rst_n       = 1'b0;
    gain            = '0;
    err_max         = '0;
    trim_max        = '0;
    trim_step       = '0;
    win             = '0;
    split_from      = '0;
    split_to        = '0;
    target_wr_lane  = '0;
    target_wr_value = '0;
    core_reset(8);
    cam_rst_n = 1'b1;
    wait_cycles(60);

    begin_step("reference self-check");
    self_errors = tb_cam_self_check();
    if (self_errors != 0) begin
      fail($sformatf("reference self-check, %0d cases differ", self_errors));
    end else begin
      passed++;
    end

    run_pass();
    if (both_clocks) begin
      change_camera_clock(700);
      run_pass();
    end

    begin_step("end");
    if (result_waits.size() != 0 || stray_waits.size() != 0) begin
      fail($sformatf("%0d results and %0d strays still owed", result_waits.size(),
                     stray_waits.size()));
    end
    foreach (fault_waits[i]) begin
      if (!fault_waits[i].optional) begin
        fail($sformatf("fault %0d of lane %0d still owed", fault_waits[i].code,
                       fault_waits[i].index));
      end
    end
    $display("tb_bcy_cam: %0d transfers, %0d camera cycles full", transfers, full_cycles);
    $display("tb_bcy_cam: results APPLIED %0d CLAMPED %0d REJECTED %0d TIMEOUT %0d",
             outcomes_seen[int'(CAM_APPLIED)], outcomes_seen[int'(CAM_CLAMPED)],
             outcomes_seen[int'(CAM_REJECTED)], outcomes_seen[int'(CAM_TIMEOUT)]);
    $display("tb_bcy_cam: results ABORTED %0d REFUSED %0d, %0d strays, %0d drops, %0d faults",
             outcomes_seen[int'(CAM_ABORTED)], outcomes_seen[int'(CAM_REFUSED)], strays_counted,
             drops_counted, faults_taken);
    $display("tb_bcy_cam: %0d trim steps, %0d first transfers after a reset", steps_made,
             first_transfers);
    $display("tb_bcy_cam: T* shown at most %0d cycles after the camera edge of its record",
             worst_target);
    $display("tb_bcy_cam: %0d records refused by a leave in their decision frame",
             leaves_decided);
    $display("tb_bcy_cam: %0d windows left while settling, %0d records aborted in their decision frame",
             leaves_settling, aborts_decided);
    $display("tb_bcy_cam: records at the window edges: %0d last, %0d after, %0d first, %0d before",
             edges_hit[0], edges_hit[1], edges_hit[2], edges_hit[3]);
    $display("tb_bcy_cam: %0d software writes applied in their record's decision frame",
             writes_replaced);
    if (outcomes_seen[int'(CAM_APPLIED)] == 0 || outcomes_seen[int'(CAM_CLAMPED)] == 0 ||
        outcomes_seen[int'(CAM_REJECTED)] == 0 || outcomes_seen[int'(CAM_TIMEOUT)] == 0 ||
        outcomes_seen[int'(CAM_ABORTED)] == 0 || outcomes_seen[int'(CAM_REFUSED)] == 0 ||
        strays_counted == 0 || first_transfers < 6 || leaves_decided == 0 ||
        leaves_settling == 0 || aborts_decided == 0 || edges_hit[0] == 0 || edges_hit[1] == 0 ||
        edges_hit[2] == 0 || edges_hit[3] == 0 || writes_replaced == 0 ||
        ((both_clocks || cam_period < CORE_HIGH + CORE_LOW) && drops_counted == 0)) begin
      fail("an outcome, a stray, a drop or a first transfer was never reached");
    end
    foreach (step_failed[name]) begin
      $display("tb_bcy_cam: %s: %0d failed", name, step_failed[name]);
    end
    $display("tb_bcy_cam: %0d cycles of a budget of %0d", now, CYCLE_BUDGET);
    $display("tb_bcy_cam: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bcy_cam: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
