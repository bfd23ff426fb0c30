// ============================================================================
// tb_bcy_post.sv : bcy_post unit testbench
// ============================================================================

module tb_bcy_post;
  import bcy_pkg::*;

  import "DPI-C" function int tb_post_ref(
    input longint h,
    input longint hp1,
    input longint hp2,
    input int depth,
    input int f0,
    input int f1,
    input int f2,
    input int gain,
    input int offset,
    input int code_min,
    input int code_max,
    input int last,
    input int step,
    output longint r,
    output int clamp
  );

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned RANDOM_FRAMES = 1200;
  localparam int unsigned MAX_PRINTS = 20;
  localparam int unsigned R_W = GAIN_W + FIR_W + HVAL_W + 3 - FIR_FRAC - GAIN_FRAC - GUARD_BITS;
  localparam int FIR_ONE = 1 << FIR_FRAC;
  localparam int FIR_MAX = (1 << (FIR_W - 1)) - 1;
  localparam int FIR_MIN = -(1 << (FIR_W - 1));
  localparam longint H_MAX = (longint'(1) << (HVAL_W - 1)) - 1;
  localparam longint H_MIN = -(longint'(1) << (HVAL_W - 1));
  localparam longint H_CODE = longint'(1) << (CODE_W - 1 + GUARD_BITS);

  // Ticks after the sample point of a frame at which slot 0 shows each event
  localparam int TAG_TICK = PH_FANOUT + HTAG_LAT;
  localparam int H_TICK = PH_FANOUT + HORNER_LAT;
  localparam int R_TICK = H_TICK + 7;
  localparam int OUT_TICK = PH_FANOUT + HORNER_LAT + POST_LAT;

  // ==========================================================================
  // Clock, reset and frame time
  // ==========================================================================

  logic                            clk;
  logic                            rst_n;
  frame_time_t                     frame_time;
  tick_t                           tick;
  tbl_wr_t                         tbl_wr;
  logic                            bank;
  logic                            cal_valid;
  htag_t       [      N_PIPES-1:0] htag;
  hslot_t      [      N_PIPES-1:0] hslot;
  pslot_t      [      N_PIPES-1:0] pslot;
  logic                            abort;
  logic                            ramp_done;
  code_t       [       N_ELEC-1:0] applied;
  logic        [       N_ELEC-1:0] clamp_sticky;
  logic        [EVENT_COUNT_W-1:0] clamp_count;
  logic                            fault_valid;
  fault_t                          fault;
  logic                            fault_ready;
  logic signed [          R_W-1:0] dut_r        [N_PIPES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always_ff @(posedge clk) begin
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

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  bcy_post u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_time        (frame_time),
      .i_tbl_wr      (tbl_wr),
      .i_bank        (bank),
      .i_cal_valid   (cal_valid),
      .i_htag        (htag),
      .i_hslot       (hslot),
      .o_pslot       (pslot),
      .i_abort       (abort),
      .o_ramp_done   (ramp_done),
      .i_restart     (1'b0),
      .i_applied     (applied),
      .i_clamp_clear (1'b0),
      .o_clamp_sticky(clamp_sticky),
      .o_clamp_count (clamp_count),
      .o_fault_valid (fault_valid),
      .o_fault       (fault),
      .i_fault_ready (fault_ready)
  );

  // The rounded value before the clamps, so that codes far outside the
  // window are still checked bit for bit
  for (genvar p = 0; p < N_PIPES; p++) begin : g_probe
    assign dut_r[p] = u_dut.g_pipe[p].u_pipe.r_r;
  end

  logic unused_done;
  assign unused_done = ramp_done;

  // ==========================================================================
  // Reference state
  // ==========================================================================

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
  } cal_ref_t;

  typedef struct {
    logic              ramp;
    logic              ramp_bank;
    logic [N_ELEC-1:0] eval;
    logic [N_ELEC-1:0] elec_bank;
    longint            h[N_ELEC];
    longint            want_r[N_ELEC];
    int                want_code[N_ELEC];
  } frame_rec_t;

  cal_ref_t    cal              [     2]  [N_ELEC];
  frame_rec_t  frames           [longint];

  int          last             [N_ELEC];
  longint      hp1              [N_ELEC];
  longint      hp2              [N_ELEC];
  int          depth            [N_ELEC];
  longint      walk             [N_ELEC];
  int          run_left         [N_ELEC];
  logic        run_eval         [N_ELEC];
  logic        clamped          [N_ELEC];
  int          first_kind       [N_ELEC];
  int          faulted          [N_ELEC];

  int unsigned passed;
  int unsigned failed;
  int unsigned prints;
  int unsigned live_codes;
  int unsigned depth_seen       [     3];
  int unsigned clamps;
  int unsigned window_clamps;
  int unsigned r_checked;
  int unsigned extreme_taps;

  // Frames are drawn one ahead under these settings. A bank rule of 0 or 1
  // puts every record on that bank, and 2 lets them mix.
  longint      next_frame;
  bit          gen_live;
  int          gen_abort_chance;
  int          bank_rule;
  logic        ramp_bank;
  int          abort_left;

  function automatic void fail(input string what);
    failed++;
    if (prints < MAX_PRINTS) begin
      prints++;
      $error("%s", what);
    end
  endfunction

  // ==========================================================================
  // Calibration records
  // ==========================================================================

  function automatic int round_fir(input real value);
    return int'($floor(value + 0.5));
  endfunction

  function automatic cal_ref_t random_cal();
    cal_ref_t c;
    real      p1;
    real      p2;
    real      f0;
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2, 3: begin
        // one pole
        p1   = $urandom_range(0, 750) / 1000.0;
        c.f0 = round_fir(FIR_ONE / (1.0 - p1));
        c.f2 = 0;
        c.f1 = FIR_ONE - c.f0;
      end
      4, 5, 6, 7, 8, 9, 10, 11: begin
        // two poles up to 0.5, taps summing to one
        p1   = $urandom_range(0, 500) / 1000.0;
        p2   = $urandom_range(0, 500) / 1000.0;
        f0   = FIR_ONE / ((1.0 - p1) * (1.0 - p2));
        c.f0 = round_fir(f0);
        c.f2 = round_fir(p1 * p2 * f0);
        c.f1 = FIR_ONE - c.f0 - c.f2;
      end
      12, 13: begin
        // both poles at 0.75, the largest taps of the format
        c.f0 = 16 * FIR_ONE;
        c.f1 = -24 * FIR_ONE;
        c.f2 = 9 * FIR_ONE;
      end
      14: begin
        // format corners, whose sum is not one
        c.f0 = ($urandom_range(0, 1) != 0) ? FIR_MIN : FIR_MAX;
        c.f1 = ($urandom_range(0, 1) != 0) ? FIR_MIN : FIR_MAX;
        c.f2 = ($urandom_range(0, 1) != 0) ? FIR_MIN : FIR_MAX;
      end
      15: begin
        c.f0 = int'($urandom_range(0, (1 << FIR_W) - 1)) + FIR_MIN;
        c.f1 = int'($urandom_range(0, (1 << FIR_W) - 1)) + FIR_MIN;
        c.f2 = int'($urandom_range(0, (1 << FIR_W) - 1)) + FIR_MIN;
      end
      default: begin
        c.f0 = FIR_ONE;
        c.f1 = 0;
        c.f2 = 0;
      end
    endcase
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2, 3, 4, 5, 6, 7, 8, 9: c.gain = 1 << GAIN_FRAC;
      18, 19:                       c.gain = $urandom_range(0, (1 << GAIN_W) - 1);
      default:                      c.gain = $urandom_range(16384, 36000);
    endcase
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: c.offset = 0;
      3:       c.offset = int'($urandom_range(0, 65535)) - 32768;
      default: c.offset = int'($urandom_range(0, 4000)) - 2000;
    endcase
    case ($urandom_range(
        0, 19
    ))
      0, 1: begin
        c.code_min = int'($urandom_range(0, 40000)) - 32768;
        c.code_max = c.code_min + int'($urandom_range(0, 32767 - c.code_min));
      end
      2: begin
        c.code_max = int'($urandom_range(0, 60000)) - 32768;
        c.code_min = c.code_max + int'($urandom_range(1, 32767 - c.code_max));
      end
      default: begin
        c.code_min = -32768;
        c.code_max = 32767;
      end
    endcase
    c.safe = int'($urandom_range(0, 65535)) - 32768;
    case ($urandom_range(
        0, 19
    ))
      0:       c.step = $urandom_range(0, 10);
      1, 2, 3: c.step = $urandom_range(0, (1 << STEP_W) - 1);
      default: c.step = (1 << STEP_W) - 1;
    endcase
    return c;
  endfunction

  function automatic logic [WORD_W-1:0] cal_word(input cal_ref_t c);
    cal_t rec;
    rec          = '0;
    rec.fir0     = FIR_W'(c.f0);
    rec.fir1     = FIR_W'(c.f1);
    rec.fir2     = FIR_W'(c.f2);
    rec.gain     = GAIN_W'(c.gain);
    rec.offset   = code_t'(c.offset);
    rec.code_min = code_t'(c.code_min);
    rec.code_max = code_t'(c.code_max);
    rec.safe     = code_t'(c.safe);
    rec.step     = STEP_W'(c.step);
    return WORD_W'(rec);
  endfunction

  // Writes every record of one bank, one word per cycle, with a stray word
  // of another table or past the last electrode now and then
  task automatic load_bank(input bit which);
    for (int e = 0; e < N_ELEC; e++) begin
      cal[which][e] = random_cal();
      @(negedge clk);
      tbl_wr.valid    = 1'b1;
      tbl_wr.table_id = TBL_CAL;
      tbl_wr.bank     = which;
      tbl_wr.addr     = TBL_ADDR_W'(e);
      tbl_wr.data     = cal_word(cal[which][e]);
      if ($urandom_range(0, 15) == 0) begin
        @(negedge clk);
        tbl_wr.valid = 1'b1;
        if ($urandom_range(0, 1) != 0) begin
          tbl_wr.table_id = TBL_COEF;
          tbl_wr.addr     = TBL_ADDR_W'($urandom_range(0, N_ELEC - 1));
        end else begin
          tbl_wr.table_id = TBL_CAL;
          tbl_wr.addr     = TBL_ADDR_W'($urandom_range(N_ELEC, (1 << TBL_ADDR_W) - 1));
        end
        for (int i = 0; i < WORD_W / 32; i++) begin
          tbl_wr.data[32*i+:32] = $urandom();
        end
      end
    end
    @(negedge clk);
    tbl_wr = '0;
  endtask

  // ==========================================================================
  // Frame stimulus and expected codes
  // ==========================================================================

  function automatic longint random_h(input int e);
    case ($urandom_range(
        0, 199
    ))
      0:    return H_MAX;
      1:    return H_MIN;
      2, 3: return longint'(hval_t'({$urandom(), $urandom()}));
      4, 5: return longint'($urandom_range(0, (1 << 30) - 1)) - (longint'(1) << 29);
      default: begin
        // a smooth trajectory near the code range
        walk[e] = walk[e] + (longint'($urandom_range(0, 1 << 18)) - (longint'(1) << 17));
        if (walk[e] > H_CODE / 2) begin
          walk[e] = H_CODE - walk[e];
        end else if (walk[e] < -H_CODE / 2) begin
          walk[e] = -H_CODE - walk[e];
        end
        return walk[e];
      end
    endcase
  endfunction

  // Draws frame F and works out its codes from the state after frame F - 1
  function automatic frame_rec_t make_frame(input bit live, input bit ramp);
    frame_rec_t rec;
    rec.ramp      = ramp;
    rec.ramp_bank = ramp_bank;
    for (int e = 0; e < N_ELEC; e++) begin
      cal_ref_t c;
      int       code;
      int       kind;
      longint   r;

      if (run_left[e] == 0) begin
        run_eval[e] = ($urandom_range(0, 3) != 0);
        run_left[e] = $urandom_range(1, 6);
      end
      run_left[e]--;
      rec.eval[e]      = live && run_eval[e];
      rec.elec_bank[e] = (bank_rule == 2) ? 1'($urandom_range(0, 1)) : 1'(bank_rule);
      rec.h[e]         = random_h(e);
      rec.want_r[e]    = 0;

      if (ramp) begin
        // toward the safe code of the playing bank, never a clamp
        c = cal[rec.ramp_bank][e];
        code = last[e];
        if (code < c.safe) begin
          code = (c.safe - code > c.step) ? code + c.step : c.safe;
        end else if (code > c.safe) begin
          code = (code - c.safe > c.step) ? code - c.step : c.safe;
        end
        last[e]  = code;
        depth[e] = 0;
      end else if (rec.eval[e]) begin
        c = cal[rec.elec_bank[e]][e];
        code = tb_post_ref(
            rec.h[e],
            hp1[e],
            hp2[e],
            depth[e],
            c.f0,
            c.f1,
            c.f2,
            c.gain,
            c.offset,
            c.code_min,
            c.code_max,
            last[e],
            c.step,
            r,
            kind
        );
        rec.want_r[e] = r;
        live_codes++;
        depth_seen[depth[e]]++;
        if (c.f0 == 16 * FIR_ONE && c.f2 == 9 * FIR_ONE) begin
          extreme_taps++;
        end
        if (kind != 0) begin
          clamps++;
          window_clamps += (kind == 1);
          if (!clamped[e]) begin
            clamped[e]    = 1'b1;
            first_kind[e] = kind;
          end
        end
        last[e]  = code;
        hp2[e]   = hp1[e];
        hp1[e]   = rec.h[e];
        depth[e] = (depth[e] == 2) ? 2 : depth[e] + 1;
      end
      rec.want_code[e] = last[e];
    end
    return rec;
  endfunction

  // ==========================================================================
  // Drivers and checker, on the falling edge for the cycle that follows it
  // ==========================================================================

  function automatic void drive_cycle(input tick_t now);
    longint frame;
    int     phase;
    int     slot;
    htag  = '0;
    hslot = '0;
    frame = longint'(now) >>> PHASE_W;
    phase = int'(now[PHASE_W-1:0]);
    if (frames.exists(frame - 1) && phase < PH_FANOUT) begin
      abort = frames[frame-1].ramp;
      bank  = frames[frame-1].ramp_bank;
    end else if (frames.exists(frame) && phase >= PH_FANOUT) begin
      abort = frames[frame].ramp;
      bank  = frames[frame].ramp_bank;
    end

    for (int back = 0; back < 2; back++) begin
      longint f;
      f    = frame - back;
      slot = phase + back * FRAME_CYCLES - TAG_TICK;
      if (frames.exists(f) && slot >= 0 && slot < N_SLOTS) begin
        for (int p = 0; p < N_PIPES; p++) begin
          int e;
          e             = N_PIPES * slot + p;
          htag[p].valid = 1'b1;
          htag[p].eval  = frames[f].eval[e];
          htag[p].bank  = frames[f].elec_bank[e];
          htag[p].slot  = SLOT_W'(slot);
        end
      end
      slot = phase + back * FRAME_CYCLES - H_TICK;
      if (frames.exists(f) && slot >= 0 && slot < N_SLOTS) begin
        for (int p = 0; p < N_PIPES; p++) begin
          int e;
          e              = N_PIPES * slot + p;
          hslot[p].valid = 1'b1;
          hslot[p].eval  = frames[f].eval[e];
          hslot[p].bank  = frames[f].elec_bank[e];
          hslot[p].slot  = SLOT_W'(slot);
          hslot[p].value = hval_t'(frames[f].h[e]);
        end
      end
    end
  endfunction

  function automatic void check_cycle(input tick_t now);
    longint frame;
    int     phase;
    frame = longint'(now) >>> PHASE_W;
    phase = int'(now[PHASE_W-1:0]);
    for (int back = 0; back < 3; back++) begin
      longint f;
      int     slot;
      f = frame - back;
      if (!frames.exists(f)) begin
        continue;
      end
      slot = phase + back * FRAME_CYCLES - R_TICK;
      if (slot >= 0 && slot < N_SLOTS && !frames[f].ramp) begin
        for (int p = 0; p < N_PIPES; p++) begin
          int e;
          e = N_PIPES * slot + p;
          if (frames[f].eval[e]) begin
            r_checked++;
            if (longint'(dut_r[p]) != frames[f].want_r[e]) begin
              fail($sformatf(
                   "frame %0d electrode %0d: r %0d, expected %0d",
                   f,
                   e,
                   dut_r[p],
                   frames[f].want_r[e]
                   ));
            end
          end
        end
      end
      slot = phase + back * FRAME_CYCLES - OUT_TICK;
      if (slot >= 0 && slot < N_SLOTS) begin
        for (int p = 0; p < N_PIPES; p++) begin
          int e;
          e = N_PIPES * slot + p;
          if (pslot[p].valid !== 1'b1 || pslot[p].slot !== SLOT_W'(slot)
              || pslot[p].code !== code_t'(frames[f].want_code[e])) begin
            fail($sformatf(
                 "frame %0d electrode %0d: valid %0d slot %0d code %0d, expected code %0d",
                 f,
                 e,
                 pslot[p].valid,
                 pslot[p].slot,
                 $signed(
                     pslot[p].code
                 ),
                 frames[f].want_code[e]
                 ));
          end else begin
            passed++;
          end
        end
        if (slot == N_SLOTS - 1) begin
          frames.delete(f);
        end
      end
    end
  endfunction

  // Faults taken while fault_ready is high
  always @(posedge clk) begin
    if (rst_n && fault_valid && fault_ready) begin
      int e;
      e = int'(fault.index);
      if (e >= N_ELEC || !clamped[e] || faulted[e] != 0) begin
        fail($sformatf("fault %0d for electrode %0d not expected", fault.code, e));
      end else if (fault.code != ((first_kind[e] == 1) ? FLT_WINDOW_CLAMP : FLT_STEP_CLAMP)) begin
        fail($sformatf(
             "fault %0d for electrode %0d, expected the first clamp's kind %0d",
             fault.code,
             e,
             first_kind[e]
             ));
      end
      faulted[e]++;
    end
  end

  // The next frame is drawn before its sample point, so that its abort flag
  // is in place at its fan-out cycle
  function automatic void draw_frames(input tick_t now);
    while (next_frame <= (longint'(now) >>> PHASE_W) + 1) begin
      bit ramp;
      if (abort_left > 0) begin
        abort_left--;
        ramp = 1'b1;
      end else begin
        ramp = gen_live && gen_abort_chance != 0 && ($urandom_range(1, gen_abort_chance) == 1);
        if (ramp) begin
          abort_left = $urandom_range(0, 4);
        end
      end
      frames[next_frame] = make_frame(gen_live, ramp);
      next_frame++;
    end
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      fault_ready = ($urandom_range(0, 3) != 0);
      if (rst_n) begin
        draw_frames(tick);
        check_cycle(tick);
        drive_cycle(tick);
      end else begin
        htag  = '0;
        hslot = '0;
      end
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  // Sets how frames are drawn and waits for count sample points
  task automatic play_frames(input int count, input bit live, input int abort_chance);
    gen_live         = live;
    gen_abort_chance = abort_chance;
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      while (tick[PHASE_W-1:0] != PHASE_W'(PH_SAMPLE)) begin
        @(negedge clk);
      end
    end
  endtask

  task automatic reset_state();
    for (int e = 0; e < N_ELEC; e++) begin
      last[e]       = 0;
      depth[e]      = 0;
      hp1[e]        = 0;
      hp2[e]        = 0;
      clamped[e]    = 1'b0;
      first_kind[e] = 0;
      faulted[e]    = 0;
      run_left[e]   = 0;
    end
    frames.delete();
    next_frame    = 0;
    abort_left    = 0;
    clamps        = 0;
    window_clamps = 0;
  endtask

  // Codes and clamp records of one run, once the frames have drained
  task automatic finish_run(input string name);
    int unsigned want_count;
    repeat (4 * FRAME_CYCLES) @(negedge clk);
    want_count = (clamps > 65535) ? 65535 : clamps;
    if (clamp_count != EVENT_COUNT_W'(want_count)) begin
      fail($sformatf("%s: clamp count %0d, expected %0d", name, clamp_count, want_count));
    end
    for (int e = 0; e < N_ELEC; e++) begin
      if (clamp_sticky[e] !== clamped[e]) begin
        fail($sformatf(
             "%s: sticky bit %0d is %0d, expected %0d", name, e, clamp_sticky[e], clamped[e]));
      end
      if (clamped[e] && faulted[e] != 1) begin
        fail($sformatf("%s: electrode %0d posted %0d clamp faults, expected 1", name, e, faulted[e]
             ));
      end
    end
    $display("tb_bcy_post: %s: %0d clamps, %0d of them by the window", name, clamps, window_clamps);
  endtask

  initial begin
    rst_n        = 1'b0;
    tbl_wr       = '0;
    bank         = 1'b0;
    cal_valid    = 1'b0;
    abort        = 1'b0;
    applied      = '0;
    fault_ready  = 1'b1;
    passed       = 0;
    failed       = 0;
    prints       = 0;
    live_codes   = 0;
    depth_seen   = '{0, 0, 0};
    r_checked    = 0;
    extreme_taps = 0;
    bank_rule    = 2;
    ramp_bank    = 1'b0;
    gen_live     = 1'b0;
    for (int e = 0; e < N_ELEC; e++) begin
      walk[e] = longint'($urandom_range(0, 1 << 26)) - (longint'(1) << 25);
    end
    reset_state();
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    // both banks while nothing is evaluated, so every code stays at zero
    fork
      begin
        load_bank(1'b0);
        load_bank(1'b1);
      end
      play_frames(28, 1'b0, 0);
    join
    cal_valid = 1'b1;

    play_frames(RANDOM_FRAMES, 1'b1, 40);

    // rewrite each bank while every record and the ramp read the other one.
    // Frames are drawn one ahead, and the last reads of a frame come 30
    // cycles after its sample point, so the load waits four frames.
    for (int b = 0; b < 2; b++) begin
      bank_rule = 1 - b;
      ramp_bank = 1'(1 - b);
      play_frames(4, 1'b1, 20);
      fork
        load_bank(1'(b));
        play_frames(14, 1'b1, 20);
      join
      bank_rule = 2;
      play_frames(RANDOM_FRAMES / 2, 1'b1, 40);
    end
    play_frames(2, 1'b0, 0);
    finish_run("first run");

    // reset clears the last codes and every depth, and keeps the tables
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    reset_state();
    rst_n = 1'b1;
    play_frames(RANDOM_FRAMES / 2, 1'b1, 40);
    play_frames(2, 1'b0, 0);
    finish_run("after reset");

    $display("tb_bcy_post: %0d evaluated codes at depth 0, 1, 2: %0d, %0d, %0d", live_codes,
             depth_seen[0], depth_seen[1], depth_seen[2]);
    $display("tb_bcy_post: %0d rounded values checked, %0d codes with the largest taps", r_checked,
             extreme_taps);
    $display("tb_bcy_post: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || depth_seen[0] == 0 || depth_seen[1] == 0 || depth_seen[2] == 0
        || extreme_taps == 0) begin
      $fatal(1, "tb_bcy_post: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
