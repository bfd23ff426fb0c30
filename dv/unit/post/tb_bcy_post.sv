// ============================================================================
// tb_bcy_post.sv : bcy_post unit testbench
// ============================================================================

module tb_bcy_post;
  import bcy_pkg::*;

  import "DPI-C" function void tb_mix_neighbor(
    input int j,
    input int eval,
    input longint h,
    input int depth,
    input longint hl,
    input int rest,
    output int kind
  );

  import "DPI-C" function longint tb_mix_ref(
    input int e,
    input longint h,
    input int n_elec,
    input int k0,
    input int c0,
    input int k1,
    input int c1,
    input int k2,
    input int c2,
    input int k3,
    input int c3,
    output int outside
  );

  import "DPI-C" function int tb_post_ref(
    input longint w,
    input longint wp1,
    input longint wp2,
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
  localparam int unsigned SWEEP_ROUNDS = 1 << OFFSET_CODE_W;
  localparam int unsigned SWEEP_COEF_MIN = 2048;
  localparam int unsigned R_W = GAIN_W + FIR_W + WVAL_W + 3 - FIR_FRAC - GAIN_FRAC - GUARD_BITS;
  localparam int FIR_ONE = 1 << FIR_FRAC;
  localparam int FIR_MAX = (1 << (FIR_W - 1)) - 1;
  localparam int FIR_MIN = -(1 << (FIR_W - 1));
  localparam longint H_MAX = (longint'(1) << (HVAL_W - 1)) - 1;
  localparam longint H_MIN = -(longint'(1) << (HVAL_W - 1));
  localparam longint H_CODE = longint'(1) << (CODE_W - 1 + GUARD_BITS);
  localparam longint W_MAX = (longint'(1) << (WVAL_W - 1)) - 1;
  localparam int COUPLE_MAX = (1 << (COUPLE_W - 1)) - 1;
  localparam int COUPLE_MIN = -(1 << (COUPLE_W - 1));
  localparam int CODE_MIN = -(1 << (CODE_W - 1));

  // Ticks after the sample point of a frame at which slot 0 shows each event
  localparam int TAG_TICK = PH_FANOUT + HTAG_LAT;
  localparam int H_TICK = PH_FANOUT + HORNER_LAT;
  localparam int R_TICK = H_TICK + MIX_LAT + 7;
  localparam int OUT_TICK = PH_FANOUT + HORNER_LAT + POST_LAT;

  // Neighbor kinds of the reference
  localparam int KIND_HORNER = 0;
  localparam int KIND_LAST = 1;
  localparam int KIND_REST = 2;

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

  // Cycle watchdog, so that a run that never finishes fails
  localparam longint CYCLE_BUDGET = 400_000;
  longint cycles_run = 0;

  always @(posedge clk) begin
    cycles_run <= cycles_run + 1;
    if (cycles_run == CYCLE_BUDGET) begin
      $fatal(1, "tb_bcy_post: watchdog, cycle budget of %0d spent", CYCLE_BUDGET);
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
    int rest;
    int term_code[N_TERMS];
    int term_coef[N_TERMS];
  } cal_ref_t;

  typedef struct {
    logic              ramp;
    logic              ramp_bank;
    logic              swapped;
    logic [N_ELEC-1:0] eval;
    logic [N_ELEC-1:0] rest;
    logic [N_ELEC-1:0] post;
    logic [N_ELEC-1:0] elec_bank;
    longint            h[N_ELEC];
    longint            want_r[N_ELEC];
    int                want_code[N_ELEC];
  } frame_rec_t;

  cal_ref_t    cal              [      2] [      N_ELEC];
  frame_rec_t  frames           [longint];

  int          last             [ N_ELEC];
  longint      hp1              [ N_ELEC];
  longint      hp2              [ N_ELEC];
  longint      hl               [ N_ELEC];
  int          depth            [ N_ELEC];
  logic        ramped           [ N_ELEC];
  int          neighbor_kind    [ N_ELEC];
  longint      walk             [ N_ELEC];
  int          run_left         [ N_ELEC];
  logic        run_eval         [ N_ELEC];
  logic        run_owned        [ N_ELEC];
  logic        clamped          [ N_ELEC];
  int          first_kind       [ N_ELEC];
  int          faulted          [ N_ELEC];

  int unsigned passed;
  int unsigned failed;
  int unsigned prints;
  int unsigned live_codes;
  int unsigned depth_seen       [      3];
  int unsigned clamps;
  int unsigned window_clamps;
  int unsigned r_checked;
  int unsigned extreme_taps;

  // Mixing cover counts
  bit          term_seen        [N_TERMS] [SWEEP_ROUNDS] [N_ELEC];
  int unsigned from_horner;
  int unsigned from_last;
  int unsigned from_rest_reset;
  int unsigned from_rest_abort;
  int unsigned outside_edge;
  int unsigned slot_edge;
  int unsigned same_neighbor;
  int unsigned coef_max_seen;
  int unsigned coef_min_seen;
  int unsigned coef_zero_seen;
  int unsigned wide_w;
  int unsigned top_w;
  int unsigned bottom_w;
  int unsigned rest_posted;
  int unsigned rest_other_bank;
  int unsigned rest_after_swap;
  int unsigned rest_zero_held;
  int unsigned rest_empty_held;

  // Frames are drawn one ahead under these settings. A bank rule of 0 or 1
  // puts every record on that bank, and 2 lets them mix.
  longint      next_frame;
  bit          gen_live;
  int          gen_abort_chance;
  int          bank_rule;
  // Bank pointer P at the fan-out cycle, which the ramp and every resting
  // record read
  logic        ramp_bank;
  logic        last_bank;
  int          abort_left;
  int          swap_chance;

  // Calibration drawn by load_bank (random, offset sweep or extremes),
  // and Horner values drawn by make_frame (random or alternating extremes)
  int          cal_mode;
  int          sweep_round;
  bit          h_extreme;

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

  function automatic int random_coef();
    case ($urandom_range(
        0, 19
    ))
      0, 1:       return 0;
      2:          return COUPLE_MIN;
      3:          return COUPLE_MAX;
      4, 5, 6, 7: return int'($urandom_range(0, (1 << COUPLE_W) - 1)) + COUPLE_MIN;
      default:    return int'($urandom_range(0, 4000)) - 2000;
    endcase
  endfunction

  // Terms of electrode e. The sweep gives each term a coefficient large
  // enough that a wrong neighbor moves the rounded value, and steps every
  // offset code of every electrode through all codes over the rounds.
  function automatic void draw_terms(inout cal_ref_t c, input int e);
    case (cal_mode)
      1: begin
        for (int t = 0; t < N_TERMS; t++) begin
          c.term_code[t] = (sweep_round + 8 * t + e) % SWEEP_ROUNDS;
          c.term_coef[t] = int'($urandom_range(SWEEP_COEF_MIN, COUPLE_MAX));
          if ($urandom_range(0, 1) != 0) begin
            c.term_coef[t] = -c.term_coef[t];
          end
        end
      end
      2: begin
        // neighbors at +1, -1, +3 and -3 all carry the opposite extreme
        // of the alternating Horner values
        c.term_code[0] = 0;
        c.term_code[1] = 31;
        c.term_code[2] = 2;
        c.term_code[3] = 29;
        for (int t = 0; t < N_TERMS; t++) begin
          c.term_coef[t] = (e % 4 < 2) ? COUPLE_MIN : COUPLE_MAX;
        end
      end
      default: begin
        for (int t = 0; t < N_TERMS; t++) begin
          c.term_code[t] = $urandom_range(0, SWEEP_ROUNDS - 1);
          c.term_coef[t] = ($urandom_range(0, 3) == 0) ? 0 : random_coef();
        end
        if ($urandom_range(0, 7) == 0) begin
          c.term_code[3] = c.term_code[0];
        end
      end
    endcase
    c.rest = ($urandom_range(0, 3) == 0) ? c.safe : int'($urandom_range(0, 65535)) + CODE_MIN;
  endfunction

  function automatic cal_ref_t random_cal(input int e);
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
    draw_terms(c, e);
    if (cal_mode == 0 && $urandom_range(0, 3) == 0) begin
      // no coupling, as a release 1.2 record
      for (int t = 0; t < N_TERMS; t++) begin
        c.term_coef[t] = 0;
      end
    end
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
    rec.rest     = code_t'(c.rest);
    for (int t = 0; t < N_TERMS; t++) begin
      rec.couple[t].offset = OFFSET_CODE_W'(c.term_code[t]);
      rec.couple[t].coef   = COUPLE_W'(c.term_coef[t]);
    end
    return WORD_W'(rec);
  endfunction

  // Writes every record of one bank, one word per cycle, with a stray word
  // of another table or past the last electrode now and then
  task automatic load_bank(input bit which);
    for (int e = 0; e < N_ELEC; e++) begin
      cal[which][e] = random_cal(e);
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

  function automatic bit any_coupling(input cal_ref_t c);
    for (int t = 0; t < N_TERMS; t++) begin
      if (c.term_coef[t] != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Mixes h of electrode e with its terms, runs the reference over w and
  // moves the history on. Neighbor values of the frame are already set.
  function automatic int post_code(input int e, input longint h, input cal_ref_t c,
                                   output longint r);
    longint w;
    int     code;
    int     kind;
    int     outside;
    w = tb_mix_ref(
        e,
        h,
        N_ELEC,
        c.term_code[0],
        c.term_coef[0],
        c.term_code[1],
        c.term_coef[1],
        c.term_code[2],
        c.term_coef[2],
        c.term_code[3],
        c.term_coef[3],
        outside
    );

    // cover counts
    for (int t = 0; t < N_TERMS; t++) begin
      int j;
      j = e + ((c.term_code[t] < OFFSET_MAX) ? c.term_code[t] + 1 : c.term_code[t] - SWEEP_ROUNDS);
      coef_zero_seen += (c.term_coef[t] == 0);
      coef_max_seen += (c.term_coef[t] == COUPLE_MAX);
      coef_min_seen += (c.term_coef[t] == COUPLE_MIN);
      if (c.term_coef[t] == 0) begin
        continue;
      end
      term_seen[t][c.term_code[t]][e] = 1'b1;
      for (int u = 0; u < t; u++) begin
        same_neighbor += (c.term_code[u] == c.term_code[t] && c.term_coef[u] != 0);
      end
      if (outside[t]) begin
        outside_edge += (e < 2 || e >= N_ELEC - 2);
      end else begin
        slot_edge += (j / N_PIPES != e / N_PIPES);
        case (neighbor_kind[j])
          KIND_HORNER: from_horner++;
          KIND_LAST:   from_last++;
          KIND_REST: begin
            from_rest_abort += ramped[j];
            from_rest_reset += !ramped[j];
          end
          default:     fail($sformatf("neighbor %0d of unknown kind %0d", j, neighbor_kind[j]));
        endcase
      end
    end
    wide_w += (w > H_MAX || w < H_MIN);
    top_w += (w == W_MAX);
    bottom_w += (w == -W_MAX);

    code = tb_post_ref(
        w,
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
    hp1[e]   = w;
    depth[e] = (depth[e] == 2) ? 2 : depth[e] + 1;
    return code;
  endfunction

  // Draws frame F and works out its codes from the state after frame F - 1
  function automatic frame_rec_t make_frame(input bit live, input bit ramp);
    frame_rec_t rec;
    logic       pointer;
    pointer       = ramp_bank;
    rec.ramp      = ramp;
    rec.ramp_bank = pointer;
    rec.swapped   = (pointer != last_bank);
    last_bank     = pointer;

    // records of the frame
    for (int e = 0; e < N_ELEC; e++) begin
      if (run_left[e] == 0) begin
        run_eval[e]  = ($urandom_range(0, 3) != 0);
        run_owned[e] = ($urandom_range(0, 4) != 0);
        run_left[e]  = $urandom_range(1, 6);
      end
      run_left[e]--;
      rec.eval[e]      = live && (run_eval[e] || h_extreme);
      rec.rest[e]      = live && !rec.eval[e] && run_owned[e];
      rec.post[e]      = 1'b0;
      rec.elec_bank[e] = (bank_rule == 2) ? 1'($urandom_range(0, 1)) : 1'(bank_rule);
      if (h_extreme) begin
        rec.h[e] = (e % 2 == 0) ? H_MAX : H_MIN;
      end else begin
        rec.h[e] = random_h(e);
      end
      rec.want_r[e] = 0;
    end

    // neighbor values, from the history before this frame
    if (!ramp) begin
      for (int j = 0; j < N_ELEC; j++) begin
        tb_mix_neighbor(j, int'(rec.eval[j]), rec.h[j], depth[j], hl[j], cal[pointer][j].rest,
                        neighbor_kind[j]);
      end
    end

    for (int e = 0; e < N_ELEC; e++) begin
      cal_ref_t c;
      int       code;
      longint   r;

      if (ramp) begin
        // toward the safe code of the playing bank, never a clamp
        c = cal[rec.ramp_bank][e];
        code = last[e];
        if (code < c.safe) begin
          code = (c.safe - code > c.step) ? code + c.step : c.safe;
        end else if (code > c.safe) begin
          code = (code - c.safe > c.step) ? code - c.step : c.safe;
        end
        last[e]   = code;
        depth[e]  = 0;
        ramped[e] = 1'b1;
      end else if (rec.eval[e]) begin
        c = cal[rec.elec_bank[e]][e];
        live_codes++;
        depth_seen[depth[e]]++;
        if (c.f0 == 16 * FIR_ONE && c.f2 == 9 * FIR_ONE) begin
          extreme_taps++;
        end
        void'(post_code(e, rec.h[e], c, r));
        rec.want_r[e] = r;
        rec.post[e]   = 1'b1;
        hl[e]         = rec.h[e];
      end else if (rec.rest[e] && depth[e] != 0 && any_coupling(cal[pointer][e])) begin
        // resting, from the last Horner value with bank P's record
        c = cal[pointer][e];
        void'(post_code(e, hl[e], c, r));
        rec.want_r[e] = r;
        rec.post[e]   = 1'b1;
        rest_posted++;
        rest_other_bank += (rec.elec_bank[e] != pointer);
        rest_after_swap += rec.swapped;
      end else if (rec.rest[e]) begin
        rest_zero_held += (depth[e] != 0);
        rest_empty_held += (depth[e] == 0);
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
          htag[p].rest  = frames[f].rest[e];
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
          hslot[p].rest  = frames[f].rest[e];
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
    bit     due;
    due   = 1'b0;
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
          if (frames[f].post[e]) begin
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
        due = 1'b1;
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

    // no code off the schedule
    if (!due) begin
      for (int p = 0; p < N_PIPES; p++) begin
        if (pslot[p].valid !== 1'b0) begin
          fail($sformatf("tick %0d pipeline %0d: valid %0d with no slot due", now, p, pslot[p].valid
               ));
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
      if (swap_chance != 0 && $urandom_range(1, swap_chance) == 1) begin
        ramp_bank = !ramp_bank;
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
      ramped[e]     = 1'b0;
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

  // Rewrites one bank while every record and bank P read the other one.
  // Frames are drawn one ahead, and the last reads of a frame come 35
  // cycles after its sample point, so the load waits four frames.
  task automatic reload_bank(input int which, input int abort_chance);
    int keep_swaps;
    keep_swaps  = swap_chance;
    swap_chance = 0;
    bank_rule   = 1 - which;
    ramp_bank   = 1'(1 - which);
    play_frames(4, 1'b1, abort_chance);
    fork
      load_bank(1'(which));
      play_frames(14, 1'b1, abort_chance);
    join
    swap_chance = keep_swaps;
  endtask

  // Each round loads the sweep's offset codes into one bank, which then
  // plays while the next round loads the other. Aborts are left out, so
  // that every electrode is post-processed in a few frames of each round.
  task automatic sweep_offsets();
    cal_mode = 1;
    for (int round = 0; round < SWEEP_ROUNDS; round++) begin
      sweep_round = round;
      reload_bank(round % 2, 0);
    end
    bank_rule = (SWEEP_ROUNDS - 1) % 2;
    ramp_bank = 1'((SWEEP_ROUNDS - 1) % 2);
    play_frames(14, 1'b1, 0);
    cal_mode = 0;
  endtask

  // Alternating Horner extremes against the largest coefficients, which
  // take w to both ends of its format
  task automatic extreme_values();
    cal_mode = 2;
    reload_bank(0, 0);
    bank_rule = 0;
    ramp_bank = 1'b0;
    h_extreme = 1'b1;
    play_frames(6, 1'b1, 0);
    h_extreme = 1'b0;
    cal_mode  = 0;
  endtask

  // Cover failures are printed past the limit of the other checks
  function automatic void require(input int unsigned count, input string what);
    if (count == 0) begin
      failed++;
      $error("never seen: %s", what);
    end
  endfunction

  // Every electrode with every offset code on every term
  function automatic void check_sweep();
    int unsigned missing;
    missing = 0;
    for (int t = 0; t < N_TERMS; t++) begin
      for (int k = 0; k < SWEEP_ROUNDS; k++) begin
        for (int e = 0; e < N_ELEC; e++) begin
          if (!term_seen[t][k][e]) begin
            if (missing == 0) begin
              $display("tb_bcy_post: term %0d with offset code %0d never mixed at electrode %0d",
                       t, k, e);
            end
            missing++;
          end
        end
      end
    end
    $display("tb_bcy_post: %0d of %0d term, offset code and electrode triples mixed",
             N_TERMS * SWEEP_ROUNDS * N_ELEC - missing, N_TERMS * SWEEP_ROUNDS * N_ELEC);
    require(int'(missing == 0), "every offset code of every term at every electrode");
  endfunction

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
    rst_n           = 1'b0;
    tbl_wr          = '0;
    bank            = 1'b0;
    cal_valid       = 1'b0;
    abort           = 1'b0;
    applied         = '0;
    fault_ready     = 1'b1;
    passed          = 0;
    failed          = 0;
    prints          = 0;
    live_codes      = 0;
    depth_seen      = '{0, 0, 0};
    r_checked       = 0;
    extreme_taps    = 0;
    from_horner     = 0;
    from_last       = 0;
    from_rest_reset = 0;
    from_rest_abort = 0;
    outside_edge    = 0;
    slot_edge       = 0;
    same_neighbor   = 0;
    coef_max_seen   = 0;
    coef_min_seen   = 0;
    coef_zero_seen  = 0;
    wide_w          = 0;
    top_w           = 0;
    bottom_w        = 0;
    rest_posted     = 0;
    rest_other_bank = 0;
    rest_after_swap = 0;
    rest_zero_held  = 0;
    rest_empty_held = 0;
    for (int e = 0; e < N_ELEC; e++) begin
      hl[e] = 0;
      for (int t = 0; t < N_TERMS; t++) begin
        for (int k = 0; k < SWEEP_ROUNDS; k++) begin
          term_seen[t][k][e] = 1'b0;
        end
      end
    end
    bank_rule   = 2;
    ramp_bank   = 1'b0;
    last_bank   = 1'b0;
    swap_chance = 0;
    cal_mode    = 0;
    sweep_round = 0;
    h_extreme   = 1'b0;
    gen_live    = 1'b0;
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
    cal_valid   = 1'b1;

    swap_chance = 16;
    play_frames(RANDOM_FRAMES, 1'b1, 40);

    for (int b = 0; b < 2; b++) begin
      reload_bank(b, 20);
      bank_rule = 2;
      play_frames(RANDOM_FRAMES / 2, 1'b1, 40);
    end

    // crosstalk sweep and extremes, then random records in both banks
    sweep_offsets();
    extreme_values();
    reload_bank(0, 40);
    reload_bank(1, 40);
    bank_rule = 2;
    play_frames(RANDOM_FRAMES / 4, 1'b1, 40);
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

    check_sweep();
    require(from_horner, "a neighbor from its Horner value");
    require(from_last, "a neighbor from its last Horner value");
    require(from_rest_reset, "a neighbor at its rest value after reset");
    require(from_rest_abort, "a neighbor at its rest value after an abort");
    require(outside_edge, "a term past the ends at electrodes 0, 1, 190 or 191");
    require(slot_edge, "a neighbor in the next or previous slot");
    require(same_neighbor, "two terms on one neighbor");
    require(coef_max_seen, "a coefficient of 32767");
    require(coef_min_seen, "a coefficient of -32768");
    require(coef_zero_seen, "a zero coefficient");
    require(wide_w, "w outside the Horner format");
    require(top_w, "w at the top of its format");
    require(bottom_w, "w one above the bottom of its format");
    require(rest_posted, "a resting record");
    require(rest_other_bank, "a resting record tagged with the other bank");
    require(rest_after_swap, "a resting record just after a bank swap");
    require(rest_zero_held, "a record held for zero coefficients");
    require(rest_empty_held, "a record held for an empty history");
    $display(
        "tb_bcy_post: neighbors from h %0d, from hl %0d, at rest after reset %0d, after abort %0d",
        from_horner, from_last, from_rest_reset, from_rest_abort);
    $display("tb_bcy_post: %0d terms past the ends, %0d across slots, %0d on a shared neighbor",
             outside_edge, slot_edge, same_neighbor);
    $display("tb_bcy_post: coefficients 32767 %0d, -32768 %0d, 0 %0d; w wider than h %0d",
             coef_max_seen, coef_min_seen, coef_zero_seen, wide_w);
    $display("tb_bcy_post: w at the top of its format %0d, one above the bottom %0d", top_w,
             bottom_w);
    $display(
        "tb_bcy_post: %0d resting records, %0d after a swap; held for zero terms %0d, empty history %0d",
        rest_posted, rest_after_swap, rest_zero_held, rest_empty_held);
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
