// ============================================================================
// tb_scoreboard.sv : frame, readout, TTL and fault checks against the model
// ============================================================================

`timescale 1ps / 1ps

module tb_scoreboard
  import bcy_pkg::*;
  import tb_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [63:0] i_tick,

    // Pins
    input logic                          i_update,
    input logic [N_ELEC-1:0][CODE_W-1:0] i_applied,
    input logic [ N_TTL-1:0]             i_ttl,

    // Probes inside bcy_top
    input logic    [  N_DET-1:0] i_dec_valid,
    input result_t [  N_DET-1:0] i_dec,
    input logic    [N_LANES-1:0] i_go,
    input pos_t    [N_LANES-1:0] i_pos,
    input logic                  i_abort,
    input logic                  i_bank,
    input tbl_wr_t               i_tbl_wr,

    // For the line filter: the board poles of every electrode's record in
    // both banks as $realtobits, whether the case lists the record, and the
    // playing bank
    output logic [1:0][N_ELEC-1:0][63:0] o_pole1,
    output logic [1:0][N_ELEC-1:0][63:0] o_pole2,
    output logic [1:0][N_ELEC-1:0]       o_poles_known,
    output logic                         o_bank
);

  // ==========================================================================
  // Records
  // ==========================================================================

  typedef struct {
    int     channel;
    int     window;
    int     result;
    longint tick;
  } decision_t;

  typedef struct {
    int     channel;
    int     level;
    longint tick;
  } edge_t;

  typedef struct {
    int     channel;
    int     level;
    longint tick_lo;
    longint tick_hi;
  } ttl_window_t;

  // Frames of a planned start, through its last settle frame, with its rate
  typedef struct {
    longint first;
    longint last;
    int     rate;
  } rate_span_t;

  // Position of a lane in its endpoint frame, from the generator's plan
  typedef struct {
    int     lane;
    longint frame;
    pos_t   position;
  } endpoint_t;

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Settings are set in their declarations, so the testbench can change
  // them at time zero without racing this module's initial block
  bit                                             armed = 1'b0;
  bit                                             use_model = 1'b0;
  int                                             frames = 0;

  // Underrun test: frame whose strobe must be withheld and the stream
  // expected in the fault
  bit                                             underrun_test = 1'b0;
  longint                                         underrun_frame = -1;
  int                                             underrun_stream = 0;

  // Feedback latency checks: TTL channel and lane that follow a decision
  int                                             latency_ttl = -1;
  int                                             latency_lane = -1;

  // Decision to the first strobe of an armed start
  localparam longint ARM_START_LIMIT = 64;

  // Lanes started by a LANE_START straight after a BRANCH, whose
  // decision-to-strobe latency is measured at every phase of the decision,
  // and its limit at r = 1 and at r > 1
  localparam int BRANCH_START_LIMIT = 89;
  localparam int BRANCH_START_LIMIT_RATE = 153;
  int                                             branch_limit = BRANCH_START_LIMIT;
  int                                             branch_lanes = 0;

  // Lane starts compared with the generator's plan as well as the model
  bit                                             start_check = 1'b0;

  // ==========================================================================
  // State
  // ==========================================================================

  bit                                             strobes_started;
  longint                                         first_strobe_frame;
  longint                                         last_strobe_tick;
  longint                                         strobe_count;
  bit                                             withheld_seen;
  event                                           withheld_event;
  longint                                         withheld_frame;
  longint                                         first_model_frame;

  logic      [N_ELEC-1:0][CODE_W-1:0]             prev_applied;

  // Bit-exact comparison
  longint                                         frames_compared;
  longint                                         frames_mismatched;
  longint                                         frames_full;
  longint                                         model_full;
  longint                                         codes_compared;
  longint                                         codes_mismatched;

  // Accuracy against the double path
  tally_t                                         accuracy;
  longint                                         accuracy_nearest;

  // Abort ramp after an underrun
  longint                                         ramp_frames;
  logic      [       1:0][N_ELEC-1:0][CODE_W-1:0] cal_safe;
  logic      [       1:0][N_ELEC-1:0][STEP_W-1:0] cal_step;
  logic      [       1:0][N_ELEC-1:0][      63:0] cal_pole1;
  logic      [       1:0][N_ELEC-1:0][      63:0] cal_pole2;
  logic      [       1:0][N_ELEC-1:0]             cal_poles_known;

  endpoint_t                                      endpoints            [      $];
  int                                             endpoints_checked;

  // Rate of every planned frame, RATE_MIXED where lanes of two rates play
  localparam int RATE_MIXED = 0;
  localparam real RATE_NEAREST_PCT = 99.5;
  localparam real ACCURACY_LIMIT_LSB = 1.0;
  localparam longint RATE_MIN_CODES = 2000;
  rate_span_t                                     rate_spans           [      $];
  int                                             frame_rate           [longint];
  bit                                             rates_planned;
  longint                                         planned_starts       [N_LANES] [$];

  // Accuracy by rate
  tally_t                                         rate_accuracy        [int];
  longint                                         rate_nearest         [int];

  decision_t                                      decisions            [      $];
  edge_t                                          edges                [      $];
  longint                                         go_frames            [N_LANES] [$];
  logic      [ N_TTL-1:0]                         ttl_prev;
  longint                                         latency_ttl_max;
  longint                                         latency_branch_max;
  longint                                         latency_branch_min;
  longint                                         arm_phase_low        [      16];
  longint                                         arm_phase_high       [      16];
  int                                             arm_phase_count      [      16];
  int                                             latency_ttl_count;
  int                                             latency_branch_count;

  initial begin
    cal_safe = '0;
    cal_step = '0;
    cal_pole1 = '0;
    cal_pole2 = '0;
    cal_poles_known = '0;
    clear();
  end

  function automatic void clear();
    strobes_started    = 1'b0;
    first_strobe_frame = -1;
    last_strobe_tick   = -1;
    strobe_count       = 0;
    withheld_seen      = 1'b0;
    withheld_frame     = -1;
    first_model_frame  = -1;
    prev_applied       = '0;
    frames_compared    = 0;
    frames_mismatched  = 0;
    frames_full        = 0;
    codes_compared     = 0;
    codes_mismatched   = 0;
    tally_clear(accuracy);
    accuracy_nearest   = 0;
    rate_accuracy.delete();
    rate_nearest.delete();
    ramp_frames        = 0;
    endpoints_checked  = 0;
    decisions.delete();
    edges.delete();
    foreach (go_frames[l]) begin
      go_frames[l].delete();
    end
    ttl_prev             = '0;
    latency_ttl_max      = 0;
    latency_branch_max   = 0;
    latency_branch_min   = 0;
    foreach (arm_phase_count[p]) begin
      arm_phase_count[p] = 0;
      arm_phase_low[p]   = 0;
      arm_phase_high[p]  = 0;
    end
    latency_ttl_count    = 0;
    latency_branch_count = 0;
  endfunction

  // Start checking at tick zero of a run
  function automatic void arm(input bit with_model);
    clear();
    use_model  = with_model;
    frames     = with_model ? bcy_model_frames() : 0;
    model_full = 0;
    // First frame in which the model evaluates an electrode, which must be
    // on the pins, and the frames in which it evaluates all of them
    for (int f = 0; f < frames; f++) begin
      int evaluated;
      evaluated = 0;
      for (int e = 0; e < N_ELEC; e++) begin
        evaluated += bcy_model_evaluated(f, e);
      end
      if (evaluated > 0 && first_model_frame < 0) begin
        first_model_frame = longint'(f);
      end
      if (evaluated == N_ELEC) begin
        model_full++;
      end
    end
    armed = 1'b1;
  endfunction

  function automatic void disarm();
    armed = 1'b0;
  endfunction

  // ==========================================================================
  // Calibration snoop
  // ==========================================================================

  // Safe codes and step limits for the ramp check, and the board poles of
  // each record for the line filter, taken from the table writes as they
  // land. Word e holds electrode e.
`ifndef TB_PORTS_ONLY
  always @(posedge i_clk) begin
    int   word;
    cal_t cal;
    real  pole1;
    real  pole2;
    if (i_rst_n && cal_write(i_tbl_wr, int'(CAL_WORDS), word, cal)) begin
      cal_safe[i_tbl_wr.bank][word] = cal.safe;
      cal_step[i_tbl_wr.bank][word] = cal.step;
      pole1 = 0.0;
      pole2 = 0.0;
      cal_poles_known[i_tbl_wr.bank][word] = bcy_model_cal_poles(
          int'(cal.fir0), int'(cal.fir1), int'(cal.fir2), int'(cal.gain),
          int'($signed(cal.offset)), pole1, pole2) == 0;
      cal_pole1[i_tbl_wr.bank][word] = $realtobits(pole1);
      cal_pole2[i_tbl_wr.bank][word] = $realtobits(pole2);
    end
  end
`endif

  assign o_pole1       = cal_pole1;
  assign o_pole2       = cal_pole2;
  assign o_poles_known = cal_poles_known;
  assign o_bank        = i_bank;

  // ==========================================================================
  // Strobes
  // ==========================================================================

  function automatic bit is_nan(input real value);
    return real_is_nan(value);
  endfunction

  function automatic int code_of(input logic [CODE_W-1:0] code);
    return int'($signed(code));
  endfunction

  function automatic void compare_frame(input longint frame);
    int mismatches;
    int evaluated;
    mismatches = 0;
    evaluated  = 0;
    for (int e = 0; e < N_ELEC; e++) begin
      int expected;
      int got;
      got      = code_of(i_applied[e]);
      expected = bcy_model_code(int'(frame), e);
      if (expected == BCY_MODEL_NO_CODE) begin
        continue;
      end
      codes_compared++;
      if (got != expected) begin
        codes_mismatched++;
        if (mismatches < 4) begin
          $display("%0t   frame %0d electrode %0d code %0d, model %0d", $time, frame, e, got,
                   expected);
        end
        mismatches++;
      end

      if (bcy_model_evaluated(int'(frame), e) != 0) begin
        evaluated++;
      end
      if (bcy_model_evaluated(int'(frame), e) != 0 && bcy_model_clamped(int'(frame), e) == 0) begin
        real value;
        real error;
        value = bcy_model_value(int'(frame), e);
        if (!is_nan(value)) begin
          error = distance(real'(got), value);
          if (tally_add(accuracy, error, ACCURACY_LIMIT_LSB)) begin
            fail($sformatf(
                 "frame %0d electrode %0d code %0d is %f from the double value %f",
                 frame,
                 e,
                 got,
                 error,
                 value
                 ));
          end
          if (longint'(got) == longint'($floor(value + 0.5))) begin
            accuracy_nearest++;
          end
          if (rates_planned) begin
            add_rate_accuracy(frame, error, longint'(got) == longint'($floor(value + 0.5)));
          end
        end
      end
    end
    frames_compared++;
    if (evaluated == N_ELEC) begin
      frames_full++;
    end
    if (mismatches > 0) begin
      frames_mismatched++;
    end
    check(mismatches == 0, $sformatf("frame %0d: %0d codes differ from the model", frame, mismatches
          ));
  endfunction

  // One ramp step from the previous strobe toward the safe code
  function automatic void check_ramp(input longint frame);
    int bad;
    bad = 0;
    check(i_abort, $sformatf("ramp frame %0d without an abort", frame));
    for (int e = 0; e < N_ELEC; e++) begin
      int last;
      int safe;
      int step;
      int expected;
      last = code_of(prev_applied[e]);
      safe = code_of(cal_safe[i_bank][e]);
      step = int'(cal_step[i_bank][e]);
      if (safe > last) begin
        expected = (safe - last > step) ? last + step : safe;
      end else begin
        expected = (last - safe > step) ? last - step : safe;
      end
      if (code_of(i_applied[e]) != expected) begin
        if (bad < 4) begin
          $display("%0t   ramp frame %0d electrode %0d code %0d, expected %0d", $time, frame, e,
                   code_of(i_applied[e]), expected);
        end
        bad++;
      end
    end
    ramp_frames++;
    check(bad == 0, $sformatf("ramp frame %0d: %0d codes off the ramp", frame, bad));
  endfunction

  // The applied codes change on the strobe edge, so they are read one
  // picosecond later
  task automatic take_strobe(input longint now);
    longint frame;
    frame = (now - STROBE_TICK) / 16;
    #1;
    strobe_count++;
    if (!strobes_started) begin
      strobes_started    = 1'b1;
      first_strobe_frame = frame;
      note($sformatf("first strobe, frame %0d", frame));
    end
    if (underrun_test && withheld_seen) begin
      check_ramp(frame);
    end else if (use_model && frame < longint'(frames)) begin
      compare_frame(frame);
    end
    prev_applied = i_applied;
  endtask

  always @(posedge i_clk) begin
    if (i_rst_n && armed) begin
      longint now;
      now = longint'(i_tick);
      if (i_update) begin
        if (now < STROBE_TICK || now % 16 != STROBE_PHASE) begin
          fail($sformatf("update strobe at tick %0d, off the 16F + 46 grid", now));
        end else begin
          if (strobes_started && !withheld_seen && now - last_strobe_tick != 16) begin
            fail($sformatf(
                 "update strobe at tick %0d, %0d after the previous", now, now - last_strobe_tick));
          end
          last_strobe_tick = now;
          fork
            take_strobe(now);
          join_none
        end
      end else if (now >= STROBE_TICK && now % 16 == STROBE_PHASE) begin
        longint frame;
        frame = (now - STROBE_TICK) / 16;
        if (strobes_started && !withheld_seen) begin
          if (underrun_test) begin
            withheld_seen  = 1'b1;
            withheld_frame = frame;
            check(frame == underrun_frame, $sformatf(
                  "strobe withheld in frame %0d, the stalled frame is %0d", frame, underrun_frame));
            ->withheld_event;
          end else begin
            fail($sformatf("no update strobe for frame %0d at tick %0d", frame, now));
          end
        end else if (!strobes_started && use_model && first_model_frame >= 0 &&
                     frame == first_model_frame) begin
          fail($sformatf("no strobe by frame %0d, the first the model evaluates", frame));
        end
      end
    end
  end

  function automatic void clear_plan();
    rate_spans.delete();
    frame_rate.delete();
    rates_planned = 1'b0;
    foreach (planned_starts[l]) begin
      planned_starts[l].delete();
    end
  endfunction

  function automatic void add_rate_span(input longint first, input longint last, input int rate);
    rate_span_t span;
    span.first = first;
    span.last  = last;
    span.rate  = rate;
    rate_spans.push_back(span);
    if (rate > 1) begin
      rates_planned = 1'b1;
    end
    for (longint f = first; f <= last; f++) begin
      if (!frame_rate.exists(f)) begin
        frame_rate[f] = rate;
      end else if (frame_rate[f] != rate) begin
        frame_rate[f] = RATE_MIXED;
      end
    end
  endfunction

  function automatic void add_planned_start(input int lane, input longint frame);
    planned_starts[lane].push_back(frame);
  endfunction

  function automatic void add_rate_accuracy(input longint frame, input real error,
                                            input bit nearest);
    int rate;
    rate = frame_rate.exists(frame) ? frame_rate[frame] : RATE_MIXED;
    if (!rate_accuracy.exists(rate)) begin
      tally_clear(rate_accuracy[rate]);
      rate_nearest[rate] = 0;
    end
    void'(tally_add(rate_accuracy[rate], error, ACCURACY_LIMIT_LSB));
    if (nearest) begin
      rate_nearest[rate]++;
    end
  endfunction

  // Per-rate figures. A rate with too few codes for the share to mean
  // anything is printed but not checked.
  function automatic void report_rates();
    foreach (rate_accuracy[rate]) begin
      real   nearest;
      string name;
      nearest = 100.0 * real'(rate_nearest[rate]) / real'(rate_accuracy[rate].compared);
      name = (rate == RATE_MIXED) ? "mixed" : $sformatf("%0d", rate);
      $display("accuracy: rate %s, %0d codes, %0d round to nearest (%0.3f%%), %0d beyond 1 LSB, worst %0.4f",
               name, rate_accuracy[rate].compared, rate_nearest[rate], nearest,
               rate_accuracy[rate].over, rate_accuracy[rate].worst);
      if (rate != RATE_MIXED && rate_accuracy[rate].compared >= RATE_MIN_CODES) begin
        check(nearest >= RATE_NEAREST_PCT, $sformatf(
              "rate %0d: %0.3f%% of codes round to nearest, below 99.5%%", rate, nearest));
      end
    end
  endfunction

  function automatic void add_endpoint(input int lane, input longint frame, input pos_t position);
    endpoint_t point;
    point.lane     = lane;
    point.frame    = frame;
    point.position = position;
    endpoints.push_back(point);
  endfunction

  // The position of frame F is on the probe from its fan-out cycle
`ifndef TB_PORTS_ONLY
  always @(posedge i_clk) begin
    if (i_rst_n && armed && i_tick[3:0] == PHASE_W'(PH_FANOUT)) begin
      longint frame;
      frame = longint'(i_tick >> 4);
      foreach (endpoints[i]) begin
        if (endpoints[i].frame == frame && !withheld_seen) begin
          endpoints_checked++;
          check(i_pos[endpoints[i].lane] == endpoints[i].position, $sformatf(
                "lane %0d in its endpoint frame %0d at 0x%016h, planned 0x%016h",
                endpoints[i].lane,
                frame,
                i_pos[endpoints[i].lane],
                endpoints[i].position
                ));
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Decisions, lane starts and TTL edges
  // ==========================================================================

  always @(posedge i_clk) begin
    if (i_rst_n && armed) begin
      longint now;
      now = longint'(i_tick);
`ifndef TB_PORTS_ONLY
      for (int ch = 0; ch < N_DET; ch++) begin
        if (i_dec_valid[ch]) begin
          decision_t decision;
          decision.channel = ch;
          decision.window  = int'(i_dec[ch].window);
          decision.result  = int'(i_dec[ch].result);
          decision.tick    = now;
          decisions.push_back(decision);
        end
      end
      for (int l = 0; l < N_LANES; l++) begin
        if (i_go[l]) begin
          if (now % 16 != 0) begin
            fail($sformatf("lane %0d go at tick %0d, not a sample point", l, now));
          end
          go_frames[l].push_back(now / 16);
        end
      end
`endif
      for (int ch = 0; ch < N_TTL; ch++) begin
        if (i_ttl[ch] != ttl_prev[ch]) begin
          edge_t ttl_edge;
          ttl_edge.channel = ch;
          ttl_edge.level   = int'(i_ttl[ch]);
          ttl_edge.tick    = now;
          edges.push_back(ttl_edge);
          note($sformatf("TTL %0d to %0d at tick %0d", ch, ttl_edge.level, now));
        end
      end
      ttl_prev = i_ttl;
    end
  end

  // ==========================================================================
  // End of run
  // ==========================================================================

  function automatic bit in_window(input longint value, input longint lo, input longint hi);
    return value >= lo && value <= hi;
  endfunction

  // Frame stamps are 16 bits
  function automatic bit in_frame_window(input int stamp, input int lo, input int hi);
    int unsigned offset;
    int unsigned span;
    offset = 32'(stamp - lo) & 32'hffff;
    span   = 32'(hi - lo);
    return offset <= span;
  endfunction

  // Model records that fall before the underrun, when there was one
  function automatic bit before_underrun_tick(input longint now);
    return !withheld_seen || now < 16 * withheld_frame + STROBE_TICK - 1;
  endfunction

  function automatic void check_results(input popped_result_t popped[$]);
    int count;
    int compared;
    int readout;
    count    = bcy_model_result_count();
    compared = 0;
    readout  = 0;
    for (int i = 0; i < count; i++) begin
      int     channel;
      int     window;
      int     result;
      longint tick_lo;
      longint tick_hi;
      void'(bcy_model_result(i, channel, window, result, tick_lo, tick_hi));
      if (!before_underrun_tick(tick_hi)) begin
        break;
      end
      compared++;
      if (i >= popped.size()) begin
        fail($sformatf(
             "result %0d (channel %0d window %0d result %0d) never popped",
             i,
             channel,
             window,
             result
             ));
        continue;
      end
      check(
          int'(popped[i].channel) == channel && int'(popped[i].window) == window &&
            int'(popped[i].result) == result,
          $sformatf(
          "result %0d popped channel %0d window %0d result %0d, model %0d %0d %0d",
          i,
          popped[i].channel,
          popped[i].window,
          popped[i].result,
          channel,
          window,
          result
          ));
`ifndef TB_PORTS_ONLY
      // Camera outcomes have no readout decision
      if (channel >= CAM_SOURCE) begin
        continue;
      end
      readout++;
      if (readout > decisions.size()) begin
        fail($sformatf("result %0d has no decision seen at the readout", i));
        continue;
      end
      check(
          decisions[readout-1].channel == channel && decisions[readout-1].window == window &&
            decisions[readout-1].result == result && in_window(
          decisions[readout-1].tick, tick_lo, tick_hi), $sformatf(
          {
            "decision %0d channel %0d window %0d result %0d at tick %0d, ",
            "model %0d %0d %0d in [%0d, %0d]"
          },
          i,
          decisions[readout-1].channel,
          decisions[readout-1].window,
          decisions[readout-1].result,
          decisions[readout-1].tick,
          channel,
          window,
          result,
          tick_lo,
          tick_hi
          ));
`endif
    end
    if (!withheld_seen) begin
      check(popped.size() == count, $sformatf(
            "%0d results popped, model has %0d", popped.size(), count));
`ifndef TB_PORTS_ONLY
      check(decisions.size() == readout, $sformatf(
            "%0d decisions seen, model has %0d", decisions.size(), readout));
`endif
    end
    $display("results: %0d compared, %0d popped, %0d decisions seen", compared, popped.size(),
             decisions.size());
  endfunction

  typedef struct {
    int code;
    int index;
    int frame_lo;
    int frame_hi;
  } model_fault_t;

  function automatic model_fault_t model_fault(input int i);
    model_fault_t fault;
    void'(bcy_model_fault(i, fault.code, fault.index, fault.frame_lo, fault.frame_hi));
    return fault;
  endfunction

  function automatic bit fault_matches(input fault_rec_t record, input model_fault_t fault);
    return int'(record.code) == fault.code && int'(record.index) == fault.index &&
        in_frame_window(int'(record.frame), fault.frame_lo, fault.frame_hi);
  endfunction

  function automatic bit is_clamp(input int code);
    return code == int'(FLT_WINDOW_CLAMP) || code == int'(FLT_STEP_CLAMP);
  endfunction

  // Clamp faults of one frame, the late starts of one sample point and the
  // OUTSIDE_GRID faults of one frame are matched as a set, because the model
  // does not order them
  function automatic bit same_group(input int first, input int other);
    model_fault_t a;
    model_fault_t b;
    int           late_start;
    int           outside;
    a = model_fault(first);
    b = model_fault(other);
    late_start = int'(header("BCY_FAULT_LATE_START"));
    outside = int'(header("BCY_FAULT_OUTSIDE_GRID"));
    return ((is_clamp(a.code) && is_clamp(b.code)) ||
        (a.code == late_start && b.code == late_start) ||
        (a.code == outside && b.code == outside)) && a.frame_lo == b.frame_lo;
  endfunction

  // Without an underrun the popped faults are the model's first ones, up
  // to the queue's depth. An underrun ends the comparison at its frame and
  // must add exactly one UNDERRUN fault.
  function automatic void check_faults(input fault_rec_t popped[$]);
    int total;
    int limit;
    int matched;
    int next;
    bit taken[];
    total = bcy_model_fault_count();
    limit = withheld_seen ? total : bcy_model_fault_kept();
    for (int i = 0; i < limit && withheld_seen; i++) begin
      if (longint'(model_fault(i).frame_hi) >= withheld_frame) begin
        limit = i;
      end
    end
    taken   = new[total];
    matched = 0;
    next    = 0;
    for (int i = 0; i < popped.size() && matched < limit; i++) begin
      model_fault_t expected;
      int           found;
      found = -1;
      for (int j = next; j < total && (j == next || same_group(next, j)); j++) begin
        if (!taken[j] && fault_matches(popped[i], model_fault(j))) begin
          found = j;
          break;
        end
      end
      expected = model_fault(next);
      check(found >= 0, $sformatf(
            "fault %0d popped code %0d index %0d frame %0d, model %0d %0d in [%0d, %0d]",
            i,
            popped[i].code,
            popped[i].index,
            popped[i].frame,
            expected.code,
            expected.index,
            expected.frame_lo,
            expected.frame_hi
            ));
      if (found >= 0) begin
        taken[found] = 1'b1;
      end else begin
        taken[next] = 1'b1;
      end
      while (next < total && taken[next]) begin
        next++;
      end
      matched++;
    end
    for (int i = matched; i < limit; i++) begin
      fail($sformatf("model fault %0d of %0d never popped", i, limit));
    end
    if (withheld_seen) begin
      check_underrun_faults(popped, matched, next);
    end else begin
      check(popped.size() == limit, $sformatf(
            "%0d faults popped, model has %0d queued", popped.size(), limit));
      for (int i = limit; i < popped.size(); i++) begin
        $display("  unexpected fault %0d: %s index %0d frame %0d", i, popped[i].code.name(),
                 popped[i].index, popped[i].frame);
      end
    end
    $display("faults: %0d popped, model has %0d, %0d of them compared", popped.size(), total,
             limit);
  endfunction

  // Faults after the last one compared: the model's next faults while the
  // abort has not yet started, and one UNDERRUN. The strobe of frame F is
  // withheld at tick 16F + 46, in frame F + 2, which the fault's stamp
  // gives unless the queue takes it a frame later.
  function automatic void check_underrun_faults(input fault_rec_t popped[$], input int matched,
                                                input int model_next);
    int underruns;
    int next;
    int stamp;
    underruns = 0;
    next      = model_next;
    stamp     = int'(withheld_frame) + 2;
    for (int i = matched; i < popped.size(); i++) begin
      model_fault_t expected;
      if (popped[i].code == FLT_UNDERRUN) begin
        underruns++;
        if (underruns == 1) begin
          check(int'(popped[i].index) == underrun_stream, $sformatf(
                "UNDERRUN names stream %0d, the lowest stalled stream is %0d",
                popped[i].index,
                underrun_stream
                ));
          check(in_frame_window(int'(popped[i].frame), stamp, stamp + 1), $sformatf(
                "UNDERRUN stamped frame %0d, the strobe of frame %0d was withheld",
                popped[i].frame,
                withheld_frame
                ));
        end
        continue;
      end
      if (next < bcy_model_fault_count()) begin
        expected = model_fault(next);
        if (expected.frame_lo <= stamp + 1 && fault_matches(popped[i], expected)) begin
          next++;
          continue;
        end
      end
      fail($sformatf(
           "fault %0d after the underrun: %s index %0d frame %0d",
           i,
           popped[i].code.name(),
           popped[i].index,
           popped[i].frame
           ));
    end
    check(underruns == 1, $sformatf("%0d UNDERRUN faults popped for one underrun", underruns));
  endfunction

  function automatic void check_ttl();
    ttl_window_t expected[N_TTL][$];
    edge_t       seen    [N_TTL][$];
    int          count;
    count = bcy_model_ttl_count();
    for (int i = 0; i < count; i++) begin
      ttl_window_t window;
      void'(bcy_model_ttl_edge(i, window.channel, window.level, window.tick_lo, window.tick_hi));
      if (before_underrun_tick(window.tick_hi)) begin
        expected[window.channel].push_back(window);
      end
    end
    foreach (edges[i]) begin
      if (before_underrun_tick(edges[i].tick)) begin
        seen[edges[i].channel].push_back(edges[i]);
      end
    end
    for (int ch = 0; ch < N_TTL; ch++) begin
      if (expected[ch].size() == 0 && seen[ch].size() == 0) begin
        continue;
      end
      check(seen[ch].size() == expected[ch].size(), $sformatf(
            "TTL %0d: %0d edges, model has %0d", ch, seen[ch].size(), expected[ch].size()));
      for (int i = 0; i < expected[ch].size() && i < seen[ch].size(); i++) begin
        check(seen[ch][i].level == expected[ch][i].level && in_window(
              seen[ch][i].tick, expected[ch][i].tick_lo, expected[ch][i].tick_hi), $sformatf(
              "TTL %0d edge %0d to %0d at tick %0d, model %0d in [%0d, %0d]",
              ch,
              i,
              seen[ch][i].level,
              seen[ch][i].tick,
              expected[ch][i].level,
              expected[ch][i].tick_lo,
              expected[ch][i].tick_hi
              ));
      end
    end
    if (!withheld_seen) begin
      for (int ch = 0; ch < N_TTL; ch++) begin
        check(int'(i_ttl[ch]) == bcy_model_ttl_final(ch), $sformatf(
              "TTL %0d ends at %0d, model %0d", ch, i_ttl[ch], bcy_model_ttl_final(ch)));
      end
    end
    $display("ttl: %0d edges seen, model has %0d", edges.size(), count);
  endfunction

  function automatic void check_lanes();
`ifdef TB_PORTS_ONLY
    $display("endpoints: lane starts and positions are not visible at the ports");
`else
    if (!withheld_seen) begin
      check(endpoints_checked == endpoints.size(), $sformatf(
            "%0d of %0d planned endpoints reached", endpoints_checked, endpoints.size()));
    end
    $display("endpoints: %0d planned, %0d checked", endpoints.size(), endpoints_checked);
    for (int l = 0; l < N_LANES; l++) begin
      int count;
      count = bcy_model_lane_start_count(l);
      for (int i = 0; i < count; i++) begin
        int frame;
        int late;
        frame = bcy_model_lane_start_frame(l, i);
        late  = bcy_model_lane_start_late(l, i);
        if (withheld_seen && longint'(frame) >= withheld_frame) begin
          break;
        end
        if (i >= go_frames[l].size()) begin
          fail($sformatf("lane %0d start %0d (frame %0d) never seen", l, i, frame));
          continue;
        end
        if (late == frame) begin
          check(go_frames[l][i] == longint'(frame), $sformatf(
                "lane %0d start %0d in frame %0d, model %0d", l, i, go_frames[l][i], frame));
        end else begin
          check(in_window(go_frames[l][i], longint'(frame), longint'(late)), $sformatf(
                "lane %0d start %0d in frame %0d, model %0d to %0d", l, i, go_frames[l][i],
                frame, late));
        end
      end
      if (start_check && !withheld_seen) begin
        planned_starts[l].sort();
        check(go_frames[l].size() == planned_starts[l].size(), $sformatf(
              "lane %0d started %0d times, planned %0d", l, go_frames[l].size(),
              planned_starts[l].size()));
        for (int i = 0; i < planned_starts[l].size(); i++) begin
          if (i < go_frames[l].size()) begin
            check(go_frames[l][i] == planned_starts[l][i], $sformatf(
                  "lane %0d start %0d in frame %0d, planned %0d from the staging rules", l, i,
                  go_frames[l][i], planned_starts[l][i]));
          end
        end
      end
      if (!withheld_seen) begin
        check(go_frames[l].size() == count, $sformatf(
              "lane %0d started %0d times, model %0d", l, go_frames[l].size(), count));
        check(i_pos[l] == pos_t'(bcy_model_end_pos(l)), $sformatf(
              "lane %0d ends at 0x%016h, model 0x%016h", l, i_pos[l], bcy_model_end_pos(l)));
      end
    end
`endif
  endfunction

  // Decision to the next edge on the named TTL channel, and to the strobe
  // of the next start of the named lane
  function automatic void check_latency();
`ifdef TB_PORTS_ONLY
    if (latency_ttl >= 0 || latency_lane >= 0 || branch_lanes != 0) begin
      fail("latency checks need the decision probes, which a ports-only run lacks");
    end
`else
    foreach (decisions[i]) begin
      longint limit;
      limit = (i + 1 < decisions.size()) ? decisions[i+1].tick : 64'h7fff_ffff_ffff_ffff;
      if (latency_ttl >= 0) begin
        foreach (edges[j]) begin
          if (edges[j].channel == latency_ttl && edges[j].tick >= decisions[i].tick) begin
            if (edges[j].tick < limit) begin
              longint latency;
              latency = edges[j].tick - decisions[i].tick;
              latency_ttl_count++;
              if (latency > latency_ttl_max) begin
                latency_ttl_max = latency;
              end
              check(latency <= 16, $sformatf(
                    "decision at tick %0d to TTL %0d edge: %0d cycles",
                    decisions[i].tick,
                    latency_ttl,
                    latency
                    ));
            end
            break;
          end
        end
      end
      if (latency_lane >= 0) begin
        for (int j = 0; j < go_frames[latency_lane].size(); j++) begin
          longint go_tick;
          go_tick = 16 * go_frames[latency_lane][j];
          if (go_tick >= decisions[i].tick) begin
            if (go_tick < limit) begin
              longint latency;
              int     phase;
              latency = go_tick + STROBE_TICK - decisions[i].tick;
              phase   = int'(decisions[i].tick % 16);
              if (latency_branch_count == 0 || latency > latency_branch_max) begin
                latency_branch_max = latency;
              end
              if (latency_branch_count == 0 || latency < latency_branch_min) begin
                latency_branch_min = latency;
              end
              if (arm_phase_count[phase] == 0 || latency < arm_phase_low[phase]) begin
                arm_phase_low[phase] = latency;
              end
              if (arm_phase_count[phase] == 0 || latency > arm_phase_high[phase]) begin
                arm_phase_high[phase] = latency;
              end
              arm_phase_count[phase]++;
              latency_branch_count++;
              check(latency <= ARM_START_LIMIT, $sformatf(
                    "decision at tick %0d to the first strobe of lane %0d: %0d cycles",
                    decisions[i].tick,
                    latency_lane,
                    latency
                    ));
            end
            break;
          end
        end
      end
    end
    if (latency_ttl >= 0) begin
      check(latency_ttl_count > 0, $sformatf(
            "no TTL %0d edge after a decision to measure", latency_ttl));
      $display("latency: decision to TTL edge, %0d measured, worst %0d cycles (limit 16)",
               latency_ttl_count, latency_ttl_max);
    end
    if (latency_lane >= 0) begin
      check(latency_branch_count > 0, $sformatf(
            "no start of lane %0d after a decision to measure", latency_lane));
      report_arm_phases();
    end
    if (branch_lanes != 0) begin
      measure_branch_starts();
    end
`endif
  endfunction

  // Range of the armed start's latency over the run, and by the phase of
  // the decision in its frame when the run has decisions in several phases
  function automatic void report_arm_phases();
    int phases;
    phases = 0;
    foreach (arm_phase_count[p]) begin
      if (arm_phase_count[p] > 0) begin
        phases++;
      end
    end
    if (phases > 1) begin
      foreach (arm_phase_count[p]) begin
        if (arm_phase_count[p] > 0) begin
          $display("latency: phase %2d, %0d decisions, %0d to %0d cycles to the armed strobe", p,
                   arm_phase_count[p], arm_phase_low[p], arm_phase_high[p]);
        end
      end
    end
    $display("latency: decision to the armed strobe, %0d measured in %0d of the 16 phases, %0d to %0d cycles, worst %0d (limit %0d)",
             latency_branch_count, phases, latency_branch_min, latency_branch_max,
             latency_branch_max, ARM_START_LIMIT);
  endfunction

  // Each decision to the first strobe of the next start of a lane in
  // branch_lanes, by the phase of the decision in its frame. The start
  // frames themselves are checked against the model with the other starts.

  function automatic void measure_branch_starts();
    longint lowest [16];
    longint highest[16];
    int     count  [16];
    longint lane_low [N_LANES];
    longint lane_high[N_LANES];
    int     lane_count[N_LANES];
    longint low;
    longint high;
    int     phases;
    int     total;
    int     ranged;
    foreach (count[p]) begin
      count[p]   = 0;
      lowest[p]  = 0;
      highest[p] = 0;
    end
    foreach (lane_count[l]) begin
      lane_count[l] = 0;
      lane_low[l]   = 0;
      lane_high[l]  = 0;
    end
    total = 0;
    foreach (decisions[i]) begin
      longint limit;
      longint first;
      int     lane;
      limit = (i + 1 < decisions.size()) ? decisions[i+1].tick : 64'h7fff_ffff_ffff_ffff;
      first = -1;
      lane  = -1;
      for (int l = 0; l < N_LANES; l++) begin
        if (branch_lanes[l]) begin
          for (int j = 0; j < go_frames[l].size(); j++) begin
            if (16 * go_frames[l][j] >= decisions[i].tick) begin
              if (16 * go_frames[l][j] < limit && (first < 0 || 16 * go_frames[l][j] < first)) begin
                first = 16 * go_frames[l][j];
                lane  = l;
              end
              break;
            end
          end
        end
      end
      if (first < 0) begin
        fail($sformatf("decision at tick %0d (channel %0d window %0d) starts no lane",
                       decisions[i].tick, decisions[i].channel, decisions[i].window));
        continue;
      end
      begin
        int     phase;
        longint latency;
        phase   = int'(decisions[i].tick % 16);
        latency = first + STROBE_TICK - decisions[i].tick;
        note($sformatf("decision at tick %0d, phase %0d, result %0d: lane %0d strobes %0d cycles later",
                       decisions[i].tick, phase, decisions[i].result, lane, latency));
        check(latency <= branch_limit, $sformatf(
              "decision at tick %0d to the first strobe of lane %0d after BRANCH: %0d cycles",
              decisions[i].tick, lane, latency));
        if (count[phase] == 0 || latency < lowest[phase]) begin
          lowest[phase] = latency;
        end
        if (count[phase] == 0 || latency > highest[phase]) begin
          highest[phase] = latency;
        end
        if (lane_count[lane] == 0 || latency < lane_low[lane]) begin
          lane_low[lane] = latency;
        end
        if (lane_count[lane] == 0 || latency > lane_high[lane]) begin
          lane_high[lane] = latency;
        end
        lane_count[lane]++;
        count[phase]++;
        total++;
      end
    end
    phases = 0;
    low    = 0;
    high   = 0;
    foreach (count[p]) begin
      if (count[p] > 0) begin
        $display("latency: phase %2d, %0d decisions, %0d to %0d cycles to the branch strobe", p,
                 count[p], lowest[p], highest[p]);
        if (phases == 0 || lowest[p] < low) begin
          low = lowest[p];
        end
        if (phases == 0 || highest[p] > high) begin
          high = highest[p];
        end
        phases++;
      end
    end
    foreach (lane_count[l]) begin
      if (lane_count[l] > 0) begin
        $display("latency: lane %0d, %0d starts, %0d to %0d cycles to the branch strobe", l,
                 lane_count[l], lane_low[l], lane_high[l]);
      end
    end
    check(phases == 16, $sformatf("decisions seen in %0d of the 16 phases of a frame", phases));

    // The model must name one frame for every start of a branch lane
    ranged = 0;
    for (int l = 0; l < N_LANES; l++) begin
      if (branch_lanes[l]) begin
        for (int i = 0; i < bcy_model_lane_start_count(l); i++) begin
          if (bcy_model_lane_start_late(l, i) != bcy_model_lane_start_frame(l, i)) begin
            ranged++;
          end
        end
      end
    end
    check(ranged == 0, $sformatf("%0d starts of the branch lanes predicted as a range of frames",
                                 ranged));
    $display("latency: decision to the strobe of a LANE_START after BRANCH, %0d measured, %0d to %0d cycles (limit %0d)",
             total, low, high, branch_limit);
  endfunction

  function automatic void report_frames();
    real nearest;
    check(strobe_count > 0, "no update strobe in the run");
    $display("frames: %0d strobes from frame %0d, %0d compared, %0d with differences",
             strobe_count, first_strobe_frame, frames_compared, frames_mismatched);
    $display("codes: %0d compared, %0d differ, %0d frames with every electrode evaluated",
             codes_compared, codes_mismatched, frames_full);
    if (!underrun_test) begin
      check(frames_full == model_full, $sformatf(
            "%0d frames with every electrode evaluated were strobed, the model has %0d",
            frames_full,
            model_full
            ));
    end
    if (accuracy.compared > 0) begin
      nearest = 100.0 * real'(accuracy_nearest) / real'(accuracy.compared);
      $display("accuracy: %0d codes, %0d round to nearest (%0.3f%%), %0d beyond 1 LSB, worst %0.4f",
               accuracy.compared, accuracy_nearest, nearest, accuracy.over, accuracy.worst);
      check(accuracy.over == 0, $sformatf(
            "%0d codes more than 1 LSB from the double value", accuracy.over));
      check(nearest >= 99.5, $sformatf("%0.3f%% of codes round to nearest, below 99.5%%", nearest));
    end
    if (rates_planned) begin
      report_rates();
    end
    if (underrun_test) begin
      check(withheld_seen, "the stalled frame's strobe was not withheld");
      check(ramp_frames > 0, "no ramp frame after the underrun");
      $display("underrun: strobe of frame %0d withheld, %0d ramp frames checked", withheld_frame,
               ramp_frames);
    end
  endfunction

endmodule
