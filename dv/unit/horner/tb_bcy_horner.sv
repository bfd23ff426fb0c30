// ============================================================================
// tb_bcy_horner.sv : bcy_horner unit testbench
// ============================================================================

module tb_bcy_horner;
  import bcy_pkg::*;

  `include "bcy_model_dpi.svh"

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned RANDOM_FRAMES = 600;
  localparam int unsigned MAX_PRINTS = 20;
  localparam int unsigned ROW_PAIRS = COEF_ROWS / 2;
  localparam int COEF_MAX = (1 << (COEF_W - 1)) - 1;
  localparam int COEF_MIN = -(1 << (COEF_W - 1));
  localparam int U_MAX = (1 << U_W) - 1;

  // ==========================================================================
  // Clock, reset and frame time
  // ==========================================================================

  logic                      clk;
  logic                      rst_n;
  frame_time_t               frame_time;
  tick_t                     tick;
  tbl_wr_t                   tbl_wr;
  owner_t      [ N_ELEC-1:0] owner;
  lane_ctx_t   [N_LANES-1:0] lane_ctx;
  loc_t        [N_LANES-1:0] loc;
  htag_t       [N_PIPES-1:0] htag;
  hslot_t      [N_PIPES-1:0] hslot;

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

  bcy_horner u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_time    (frame_time),
      .i_tbl_wr  (tbl_wr),
      .i_owner   (owner),
      .i_lane_ctx(lane_ctx),
      .i_loc     (loc),
      .o_htag    (htag),
      .o_hslot   (hslot)
  );

  // ==========================================================================
  // Reference tables and frame records
  // ==========================================================================

  typedef struct {
    int a;
    int b;
    int c;
    int d;
  } coef_ref_t;

  typedef struct {
    owner_t [N_ELEC-1:0]     owner;
    lane_ctx_t [N_LANES-1:0] ctx;
    loc_t [N_LANES-1:0]      loc;
  } frame_rec_t;

  coef_ref_t   coef        [2]       [N_PIPES][COEF_ROWS];
  frame_rec_t  frames      [longint];

  int unsigned passed;
  int unsigned tags_passed;
  int unsigned failed;
  int unsigned prints;
  int unsigned evaluated;
  int unsigned u_zero;
  int unsigned u_max_seen;

  function automatic void fail(input string what);
    failed++;
    if (prints < MAX_PRINTS) begin
      prints++;
      $error("%s", what);
    end
  endfunction

  // ==========================================================================
  // Checker
  // ==========================================================================

  // Slot s of frame F leaves at tick 16F + 13 + s on every pipeline
  function automatic void check_cycle(input tick_t now);
    longint frame;
    int     slot;
    frame = (longint'(now) - 13) >>> PHASE_W;
    slot  = int'((longint'(now) - 13) % longint'(FRAME_CYCLES));
    if (longint'(now) < 13 || !frames.exists(frame)) begin
      return;
    end
    for (int p = 0; p < N_PIPES; p++) begin
      int        e;
      logic      want_eval;
      logic      want_rest;
      owner_t    own;
      lane_ctx_t ctx;
      knot_t     k;
      frac_t     u;
      hslot_t    got;
      string     place;
      got = hslot[p];
      if (slot >= N_SLOTS) begin
        if (got.valid !== 1'b0) begin
          fail($sformatf("frame %0d pipe %0d idle slot %0d: valid set", frame, p, slot));
        end
        continue;
      end
      e         = N_PIPES * slot + p;
      own       = frames[frame].owner[e];
      ctx       = frames[frame].ctx[own.lane];
      k         = frames[frame].loc[own.lane].k;
      u         = frames[frame].loc[own.lane].u;
      want_eval = own.valid && ctx.eval;
      want_rest = own.valid && !ctx.eval;
      if (got.valid !== 1'b1 || got.slot !== SLOT_W'(slot) || got.eval !== want_eval
          || got.rest !== want_rest) begin
        place = $sformatf("frame %0d electrode %0d", frame, e);
        fail($sformatf(
             "%s: valid %0d slot %0d eval %0d rest %0d, expected 1 %0d %0d %0d",
             place,
             got.valid,
             got.slot,
             got.eval,
             got.rest,
             slot,
             want_eval,
             want_rest
             ));
        continue;
      end
      if (want_eval) begin
        int        rank;
        int        row;
        coef_ref_t cf;
        longint    want;
        rank = slot - ((int'(ctx.win_lo) + 15 - p) >>> 4);
        row  = int'(ctx.row_base[p]) + rank * int'(ctx.stride) + int'(k);
        cf   = coef[ctx.bank][p][row];
        want = bcy_model_horner(cf.a, cf.b, cf.c, cf.d, int'(u));
        evaluated++;
        if (u == '0) begin
          u_zero++;
        end
        if (u == frac_t'(U_MAX)) begin
          u_max_seen++;
        end
        if (got.bank !== ctx.bank || got.value !== hval_t'(want)) begin
          place = $sformatf("frame %0d electrode %0d lane %0d row %0d k %0d u %0d", frame, e,
                            own.lane, row, k, u);
          fail($sformatf(
               "%s: value %0d bank %0d, expected %0d bank %0d",
               place,
               got.value,
               got.bank,
               want,
               ctx.bank
               ));
          continue;
        end
      end
      passed++;
    end
    if (slot == N_SLOTS + 3) begin
      frames.delete(frame);
    end
  endfunction

  // The tag of slot s of frame F leaves at tick 16F + 3 + s
  function automatic void check_tag(input tick_t now);
    longint frame;
    int     slot;
    frame = (longint'(now) - 3) >>> PHASE_W;
    slot  = int'((longint'(now) - 3) % longint'(FRAME_CYCLES));
    if (longint'(now) < 3 || !frames.exists(frame)) begin
      return;
    end
    for (int p = 0; p < N_PIPES; p++) begin
      owner_t own;
      htag_t  want;
      want = '0;
      if (slot >= N_SLOTS) begin
        if (htag[p].valid !== 1'b0) begin
          fail($sformatf("frame %0d pipe %0d idle slot %0d: tag valid set", frame, p, slot));
        end
        continue;
      end
      own        = frames[frame].owner[N_PIPES*slot+p];
      want.valid = 1'b1;
      want.slot  = SLOT_W'(slot);
      if (own.valid) begin
        want.eval = frames[frame].ctx[own.lane].eval;
        want.rest = !frames[frame].ctx[own.lane].eval;
        want.bank = frames[frame].ctx[own.lane].bank;
      end
      if (htag[p] !== want) begin
        fail($sformatf(
             "frame %0d pipe %0d slot %0d: tag %b, expected %b", frame, p, slot, htag[p], want));
      end else begin
        tags_passed++;
      end
    end
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        check_tag(tick);
        check_cycle(tick);
      end
    end
  end

  // ==========================================================================
  // Table loads
  // ==========================================================================

  function automatic int random_coef();
    case ($urandom_range(
        0, 9
    ))
      0:       return COEF_MAX;
      1:       return COEF_MIN;
      2:       return 0;
      3:       return $urandom_range(0, 255) - 128;
      default: return int'($urandom_range(0, (1 << COEF_W) - 1)) + COEF_MIN;
    endcase
  endfunction

  function automatic logic [95:0] row_bits(input coef_ref_t cf);
    return {coef_t'(cf.d), coef_t'(cf.c), coef_t'(cf.b), coef_t'(cf.a)};
  endfunction

  // Writes every row of one bank, one word per cycle
  task automatic load_bank(input bit bank);
    for (int p = 0; p < N_PIPES; p++) begin
      for (int w = 0; w < ROW_PAIRS; w++) begin
        for (int half = 0; half < 2; half++) begin
          coef[bank][p][2*w+half].a = random_coef();
          coef[bank][p][2*w+half].b = random_coef();
          coef[bank][p][2*w+half].c = random_coef();
          coef[bank][p][2*w+half].d = random_coef();
        end
        @(negedge clk);
        tbl_wr.valid    = 1'b1;
        tbl_wr.table_id = TBL_COEF;
        tbl_wr.bank     = bank;
        tbl_wr.addr     = TBL_ADDR_W'(p * ROW_PAIRS + w);
        tbl_wr.data     = {64'h0, row_bits(coef[bank][p][2*w+1]), row_bits(coef[bank][p][2*w])};
        if ($urandom_range(0, 7) == 0) begin
          @(negedge clk);
          tbl_wr.valid = 1'b1;
          tbl_wr.table_id = table_e'($urandom_range(2, 4));
          for (int i = 0; i < WORD_W / 32; i++) begin
            tbl_wr.data[32*i+:32] = $urandom();
          end
        end
      end
    end
    @(negedge clk);
    tbl_wr = '0;
  endtask

  // ==========================================================================
  // Frame stimulus
  // ==========================================================================

  function automatic frac_t random_u();
    case ($urandom_range(
        0, 7
    ))
      0:       return '0;
      1:       return frac_t'(U_MAX);
      2:       return frac_t'($urandom_range(1, 15));
      default: return frac_t'($urandom_range(0, U_MAX));
    endcase
  endfunction

  // Random disjoint windows, owners, contexts and locations of one frame
  function automatic frame_rec_t random_frame(input int allowed_banks);
    frame_rec_t rec;
    int         cut  [      $];
    int         order[N_LANES];
    rec.owner = '0;
    for (int l = 0; l < N_LANES; l++) begin
      order[l] = l;
    end
    for (int l = N_LANES - 1; l > 0; l--) begin
      lane_t j;
      int    swap;
      j        = lane_t'($urandom_range(0, l));
      swap     = order[l];
      order[l] = order[j];
      order[j] = swap;
    end

    // window boundaries along the electrode axis
    cut.push_back(0);
    for (int i = 0; i < N_LANES; i++) begin
      cut.push_back($urandom_range(0, N_ELEC));
    end
    cut.push_back(N_ELEC);
    cut.sort();

    for (int i = 0; i < N_LANES; i++) begin
      int        l;
      int        lo;
      int        hi;
      int        ranks;
      int        stride;
      lane_ctx_t ctx;
      loc_t      where;
      l  = order[i];
      lo = cut[i];
      hi = cut[i+1] - 1;
      if ($urandom_range(0, 5) != 0 && hi > lo) begin
        lo = lo + $urandom_range(0, 2);
      end

      ranks = 1;
      for (int p = 0; p < N_PIPES; p++) begin
        int count;
        count = 0;
        for (int e = lo; e <= hi; e++) begin
          if (e % N_PIPES == p) count++;
        end
        if (count > ranks) ranks = count;
      end
      stride = $urandom_range(1, COEF_ROWS / ranks);
      if ($urandom_range(0, 9) == 0) begin
        stride = COEF_ROWS / ranks;
      end

      ctx.eval   = ($urandom_range(0, 5) != 0);
      ctx.bank   = (allowed_banks == 3) ? 1'($urandom_range(0, 1)) : allowed_banks[1];
      ctx.win_lo = elec_t'(lo);
      ctx.stride = (ROW_W + 1)'(stride);
      for (int p = 0; p < N_PIPES; p++) begin
        int count;
        count = 0;
        for (int e = lo; e <= hi; e++) begin
          if (e % N_PIPES == p) count++;
        end
        if (count == 0) begin
          ctx.row_base[p] = knot_t'($urandom_range(0, COEF_ROWS - 1));
        end else begin
          ctx.row_base[p] = knot_t'($urandom_range(0, COEF_ROWS - count * stride));
        end
      end
      case ($urandom_range(
          0, 3
      ))
        0:       where.k = '0;
        1:       where.k = knot_t'(stride - 1);
        default: where.k = knot_t'($urandom_range(0, stride - 1));
      endcase
      where.u       = random_u();
      where.outside = ($urandom_range(0, 7) == 0);
      rec.ctx[l]    = ctx;
      rec.loc[l]    = where;

      if (hi >= lo && $urandom_range(0, 7) != 0) begin
        for (int e = lo; e <= hi; e++) begin
          rec.owner[e].valid = 1'b1;
          rec.owner[e].lane  = lane_t'(l);
        end
      end
    end
    return rec;
  endfunction

  // Presents one frame from its fan-out cycle to the next one
  task automatic play_frame(input frame_rec_t rec);
    longint frame;
    while (tick[PHASE_W-1:0] != PHASE_W'(PH_FANOUT)) begin
      @(negedge clk);
    end
    frame         = longint'(tick >> PHASE_W);
    owner         = rec.owner;
    lane_ctx      = rec.ctx;
    loc           = rec.loc;
    frames[frame] = rec;
    @(negedge clk);
  endtask

  task automatic play_frames(input int count, input int allowed_banks);
    for (int i = 0; i < count; i++) begin
      play_frame(random_frame(allowed_banks));
    end
  endtask

  // Idle frames owned by nobody, while a bank is written
  task automatic idle_frames(input int count);
    frame_rec_t rec;
    rec = random_frame(3);
    rec.owner = '0;
    for (int i = 0; i < count; i++) begin
      play_frame(rec);
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    rst_n       = 1'b0;
    tbl_wr      = '0;
    owner       = '0;
    lane_ctx    = '0;
    loc         = '0;
    passed      = 0;
    tags_passed = 0;
    failed      = 0;
    prints      = 0;
    evaluated   = 0;
    u_zero      = 0;
    u_max_seen  = 0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // both banks, with no electrode owned
    fork
      begin
        load_bank(1'b0);
        load_bank(1'b1);
      end
      idle_frames(2);
    join_any
    wait fork;

    play_frames(RANDOM_FRAMES, 3);

    // rewrite bank 0 while every lane reads bank 1, once the frames in
    // flight have drained, then both again
    play_frames(3, 2);
    fork
      load_bank(1'b0);
      play_frames(520, 2);
    join
    idle_frames(2);
    play_frames(RANDOM_FRAMES, 3);
    idle_frames(3);

    $display("tb_bcy_horner: %0d evaluated codes, %0d with u = 0, %0d with u at its largest",
             evaluated, u_zero, u_max_seen);
    $display("tb_bcy_horner: %0d slot tags checked", tags_passed);
    $display("tb_bcy_horner: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || evaluated == 0 || tags_passed == 0) begin
      $fatal(1, "tb_bcy_horner: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
