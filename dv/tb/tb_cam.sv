// ============================================================================
// tb_cam.sv : camera clock, reset and record driver
// ============================================================================

// The model places camera edges to the femtosecond, so that no camera edge
// coincides with a core edge
`timescale 1fs / 1fs

module tb_cam
  import bcy_pkg::*;
  import tb_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    output logic     o_cam_clk,
    output logic     o_cam_rst_n,
    output logic     o_cam_valid,
    input  logic     i_cam_ready,
    output cam_rec_t o_cam_data
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam longint IDLE_PERIOD_FS = 64'd4_000_000;
  localparam longint IDLE_PHASE_FS  = 64'd1_000_001;
  localparam longint CORE_PERIOD_FS = 1000 * longint'(CLK_PERIOD_PS);
  localparam longint STROBE_TICKS   = 46;
  localparam longint LATENCY_LIMIT  = 128;

  // Fates of a record in the model
  localparam int     FATE_PROCESSED = 0;
  localparam int     FATE_TAKEN     = 2;

  // Core reset reaches the camera side through a two-stage synchronizer, so
  // o_cam_ready may stay high for this many camera edges after the core
  // enters reset
  localparam int     SYNC_EDGES     = 3;

  typedef struct {
    cam_rec_t data;
    longint   offer_fs;
    longint   accept_fs;
    longint   tick;
    int       lane;
    int       shot;
    int       fate;
  } record_t;

  typedef struct {
    longint assert_fs;
    longint release_fs;
  } reset_t;

  // Initialized here, because the testbench configures the driver at time
  // zero, possibly before the initial blocks below run
  bit      active    = 1'b0;
  bit      running   = 1'b0;
  longint  period_fs = IDLE_PERIOD_FS;
  longint  phase_fs  = IDLE_PHASE_FS;
  longint  origin_fs = 0;
  record_t records       [$];
  reset_t  resets        [$];
  int      next_record;
  bit      released  = 1'b0;

  // Tallies
  int      accepted;
  int      accepted_on_time;
  int      withdrawn;
  int      ready_in_reset = 0;
  int      taken_in_reset = 0;
  longint  worst_latency;
  longint  best_latency;
  int      latency_count;
  int      core_reset_edges = 0;
  int      core_reset_seen  = 0;

  // ==========================================================================
  // Case set-up
  // ==========================================================================

  function automatic void configure();
    active    = bcy_model_cam_active() != 0;
    period_fs = IDLE_PERIOD_FS;
    phase_fs  = IDLE_PHASE_FS;
    records.delete();
    resets.delete();
    if (!active) begin
      return;
    end

    void'(bcy_model_cam_clock(period_fs, phase_fs));
    if (period_fs < 2 || phase_fs < 0) begin
      fail($sformatf("camera clock of period %0d fs and phase %0d fs", period_fs, phase_fs));
      active    = 1'b0;
      period_fs = IDLE_PERIOD_FS;
      phase_fs  = IDLE_PHASE_FS;
      return;
    end

    for (int i = 0; i < bcy_model_cam_record_count(); i++) begin
      record_t record;
      longint  data;
      void'(bcy_model_cam_record(i, data, record.offer_fs, record.accept_fs, record.tick));
      void'(bcy_model_cam_record_info(i, record.lane, record.shot, record.fate));
      record.data = cam_rec_t'(data);
      if (!on_grid(record.offer_fs) || (record.accept_fs >= 0 && !on_grid(record.accept_fs))) begin
        fail($sformatf("camera record %0d offered at %0d fs, accepted at %0d fs, off the edges",
                       i, record.offer_fs, record.accept_fs));
      end
      records.push_back(record);
    end

    for (int i = 0; i < bcy_model_cam_reset_count(); i++) begin
      reset_t reset;
      void'(bcy_model_cam_reset(i, reset.assert_fs, reset.release_fs));
      resets.push_back(reset);
    end
    $display("camera: period %0d fs, phase %0d fs, %0d records, %0d camera-side resets",
             period_fs, phase_fs, records.size(), resets.size());
  endfunction

  function automatic bit on_grid(input longint at_fs);
    return at_fs >= phase_fs && (at_fs - phase_fs) % period_fs == 0;
  endfunction

  // Records go out from tick zero of a run
  function automatic void start();
    next_record      = 0;
    accepted         = 0;
    accepted_on_time = 0;
    withdrawn        = 0;
    worst_latency    = -1;
    best_latency     = -1;
    latency_count    = 0;
    running          = active;
  endfunction

  function automatic void stop();
    running = 1'b0;
  endfunction

  // ==========================================================================
  // Clock
  // ==========================================================================

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      origin_fs = longint'($time);
      core_reset_edges++;
    end else begin
      core_reset_edges = 0;
    end
  end

  // Rising edges at origin + phase + k * period. While the core is in reset
  // the origin moves with every core edge, and the next edge is kept at
  // least a quarter period away so that no pulse is cut short.
  function automatic longint next_rise_fs(input longint now_fs);
    longint base;
    longint k;
    longint rise;
    base = origin_fs + phase_fs;
    if (now_fs + period_fs / 4 < base) begin
      k = -((base - now_fs - period_fs / 4) / period_fs);
    end else begin
      k = (now_fs + period_fs / 4 - base) / period_fs + 1;
    end
    rise = base + k * period_fs;
    while (rise <= now_fs + period_fs / 4) begin
      rise += period_fs;
    end
    return rise;
  endfunction

  initial begin
    o_cam_clk = 1'b0;
    forever begin
      longint rise;
      rise = next_rise_fs(longint'($time));
      #(rise - longint'($time)) o_cam_clk = 1'b1;
      #(period_fs / 2) o_cam_clk = 1'b0;
    end
  end

  // ==========================================================================
  // Camera-side reset
  // ==========================================================================

  function automatic bit reset_at(input longint at_fs);
    foreach (resets[i]) begin
      if (at_fs >= resets[i].assert_fs && at_fs < resets[i].release_fs) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic longint release_of(input longint at_fs);
    foreach (resets[i]) begin
      if (at_fs >= resets[i].assert_fs && at_fs < resets[i].release_fs) begin
        return resets[i].release_fs;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Driver and port checks
  // ==========================================================================

  initial begin
    o_cam_rst_n = 1'b0;
    o_cam_valid = 1'b0;
    o_cam_data  = '0;
  end

  always @(posedge o_cam_clk) begin
    longint now_fs;
    longint next_fs;
    bit     next_reset;

    now_fs  = longint'($time) - origin_fs;
    next_fs = now_fs + period_fs;

    // Ready while a side is in reset
    core_reset_seen = core_reset_edges > 0 ? core_reset_seen + 1 : 0;
    if (i_cam_ready && (!o_cam_rst_n || core_reset_seen > SYNC_EDGES)) begin
      ready_in_reset++;
      if (ready_in_reset == 1) begin
        fail($sformatf("o_cam_ready high at %0d fs with %s in reset", now_fs,
                       !o_cam_rst_n ? "the camera side" : "the core"));
      end
    end
    if (i_cam_ready && o_cam_valid && !o_cam_rst_n) begin
      taken_in_reset++;
      if (taken_in_reset == 1) begin
        fail($sformatf("record accepted at %0d fs with i_cam_rst_n low", now_fs));
      end
    end

    // Accepting edge against the model
    if (running && o_cam_valid && o_cam_rst_n && next_record < records.size()) begin
      record_t record;
      record = records[next_record];
      if (i_cam_ready) begin
        accepted++;
        if (record.accept_fs == now_fs) begin
          accepted_on_time++;
        end else begin
          fail($sformatf("camera record %0d (lane %0d shot %0d) accepted at %0d fs, model %0d fs",
                         next_record, record.lane, record.shot, now_fs, record.accept_fs));
        end
        latency(record);
        next_record++;
      end else if (record.accept_fs == now_fs) begin
        fail($sformatf("camera record %0d (lane %0d shot %0d) not accepted at %0d fs",
                       next_record, record.lane, record.shot, now_fs));
      end
    end

    // Reset for the next edge
    if (!active) begin
      o_cam_rst_n <= i_rst_n;
    end else if (!released) begin
      o_cam_rst_n <= i_rst_n;
      released = i_rst_n;
    end else begin
      next_reset = running && reset_at(next_fs);
      o_cam_rst_n <= !next_reset;
    end

    // Valid and data for the next edge
    if (!running) begin
      o_cam_valid <= 1'b0;
    end else if (active && released && reset_at(next_fs)) begin
      longint release_fs;
      release_fs = release_of(next_fs);
      while (next_record < records.size() && records[next_record].accept_fs < 0 &&
             records[next_record].offer_fs < release_fs) begin
        withdrawn++;
        next_record++;
      end
      o_cam_valid <= 1'b0;
    end else if (next_record < records.size() && records[next_record].offer_fs <= next_fs) begin
      o_cam_valid <= 1'b1;
      o_cam_data  <= records[next_record].data;
    end else begin
      o_cam_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Record latency
  // ==========================================================================

  // Cycles from the accepting camera edge to the update strobe of the first
  // frame evaluated with the moved trim. The play starts at the sample point
  // after the decision, and the trim it moves is located for the frame after.
  function automatic void latency(input record_t record);
    longint accept_cycle;
    longint decided;
    longint cycles;
    if ((record.fate != FATE_PROCESSED && record.fate != FATE_TAKEN) || record.tick < 0) begin
      return;
    end
    accept_cycle = record.accept_fs / CORE_PERIOD_FS;
    decided      = (record.tick + 15) / 16 * 16;
    cycles       = decided + 32 + STROBE_TICKS - accept_cycle;
    latency_count++;
    if (worst_latency < 0 || cycles > worst_latency) begin
      worst_latency = cycles;
    end
    if (best_latency < 0 || cycles < best_latency) begin
      best_latency = cycles;
    end
  endfunction

  // ==========================================================================
  // Report
  // ==========================================================================

  function automatic void report();
    int expected;
    int expected_withdrawn;
    if (!active) begin
      check(ready_in_reset == 0 && taken_in_reset == 0, $sformatf(
            "camera port with no records: ready in reset %0d times, taken in reset %0d times",
            ready_in_reset, taken_in_reset));
      return;
    end
    expected = 0;
    expected_withdrawn = 0;
    foreach (records[i]) begin
      if (records[i].accept_fs >= 0) begin
        expected++;
      end else begin
        expected_withdrawn++;
      end
    end
    $display("camera records: %0d offered, %0d accepted at the model's edge, %0d withdrawn",
             records.size(), accepted_on_time, withdrawn);
    check(next_record == records.size(), $sformatf(
          "camera driver reached record %0d of %0d", next_record, records.size()));
    check(accepted_on_time == expected && withdrawn == expected_withdrawn, $sformatf(
          "camera records: %0d of %0d accepted at the model's edge, %0d of %0d withdrawn",
          accepted_on_time, expected, withdrawn, expected_withdrawn));
    check(ready_in_reset == 0, $sformatf(
          "o_cam_ready high in reset at %0d camera edges", ready_in_reset));
    check(taken_in_reset == 0, $sformatf(
          "records accepted in camera reset at %0d edges", taken_in_reset));
    if (latency_count > 0) begin
      $display("camera latency: %0d records, %0d to %0d cycles to the strobe, limit %0d",
               latency_count, best_latency, worst_latency, LATENCY_LIMIT);
      check(worst_latency <= LATENCY_LIMIT, $sformatf(
            "camera record latency %0d cycles, limit %0d", worst_latency, LATENCY_LIMIT));
    end
  endfunction

endmodule
