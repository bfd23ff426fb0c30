// ============================================================================
// tb_bcy_locate.sv : bcy_locate unit testbench
// ============================================================================

module tb_bcy_locate;
  import bcy_pkg::*;

  `include "bcy_model_dpi.svh"

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned RANDOM_PRIMS = 40;
  localparam int unsigned STAGE_TIMEOUT = 96;
  localparam int unsigned MAX_PRINTS = 20;

  typedef enum int {
    POS_RANDOM,
    POS_ON_KNOT,
    POS_BELOW_KNOT,
    POS_ABOVE_KNOT,
    POS_FIRST_KNOT,
    POS_LAST_KNOT,
    POS_BELOW_ORIGIN,
    POS_ABOVE_END,
    POS_FAR_OUTSIDE,
    POS_NEAR_KNOT
  } pos_class_e;

  // ==========================================================================
  // Clock, reset and frame time
  // ==========================================================================

  logic                               clk;
  logic                               rst_n;
  frame_time_t                        frame_time;
  tick_t                              tick;

  logic        [         N_LANES-1:0] pos_next_valid;
  pos_t        [         N_LANES-1:0] pos_next;
  pos_t        [         N_LANES-1:0] pos;
  pos_t        [         N_LANES-1:0] trim;
  logic        [         N_LANES-1:0] correcting;
  logic        [         N_LANES-1:0] stage_valid;
  logic        [         N_LANES-1:0] stage_cand;
  grid_t       [         N_LANES-1:0] stage_grid;
  pos_t        [         N_LANES-1:0] stage_pos;
  logic        [         N_LANES-1:0] stage_done;
  logic        [         N_LANES-1:0] stage_outside;
  logic        [         N_LANES-1:0] go;
  logic        [         N_LANES-1:0] go_cand;
  loc_t        [         N_LANES-1:0] loc;
  logic                               fault_valid;
  fault_t                             fault;
  logic                               fault_ready;
  logic        [FAULT_SRC_DROP_W-1:0] fault_drops;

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

  bcy_locate u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_time          (frame_time),
      .i_pos_next_valid(pos_next_valid),
      .i_pos_next      (pos_next),
      .i_pos           (pos),
      .i_trim          (trim),
      .i_correcting    (correcting),
      .i_stage_valid   (stage_valid),
      .i_stage_cand    (stage_cand),
      .i_stage_grid    (stage_grid),
      .i_stage_pos     (stage_pos),
      .o_stage_done    (stage_done),
      .o_stage_outside (stage_outside),
      .i_go            (go),
      .i_go_cand       (go_cand),
      .o_loc           (loc),
      .o_fault_valid   (fault_valid),
      .o_fault         (fault),
      .i_fault_ready   (fault_ready),
      .o_fault_drops   (fault_drops)
  );

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  int unsigned passed;
  int unsigned failed;
  int unsigned prints;

  // expected location per lane and frame
  loc_t        expect_loc     [N_LANES] [longint];
  grid_t       staged_grid    [N_LANES] [2];
  loc_t        staged_loc     [N_LANES] [2];
  grid_t       active_grid    [N_LANES];
  logic        outside_in_prim[N_LANES];
  int unsigned fault_expect   [N_LANES];
  int unsigned fault_seen     [N_LANES];
  logic        frame_bad      [N_LANES];
  int          lane_cand      [N_LANES];
  longint      lane_free      [N_LANES];
  int          trim_seed      [N_LANES];

  function automatic void fail(input string what);
    failed++;
    if (prints < MAX_PRINTS) begin
      prints++;
      $error("%s", what);
    end
  endfunction

  function automatic loc_t model_loc(input grid_t grid, input pos_t x);
    int   k;
    int   u;
    int   outside;
    loc_t result;
    outside = bcy_model_locate(
        x,
        grid.origin,
        grid.pitch,
        grid.length,
        longint'(grid.recip),
        int'(grid.shift),
        int'(grid.segments),
        k,
        u
    );
    if (k < 0 || k >= COEF_ROWS || u < 0 || u >= (1 << U_W) || outside < 0 || outside > 1) begin
      fail($sformatf("model locate out of range: k=%0d u=%0d outside=%0d", k, u, outside));
    end
    result.k = knot_t'(k);
    result.u = frac_t'(u);
    result.outside = outside[0];
    return result;
  endfunction

  function automatic string loc_text(input loc_t value);
    return $sformatf("k=%0d u=%0d outside=%0d", value.k, value.u, value.outside);
  endfunction

  function automatic void check_cycle();
    longint frame;
    string  seen;
    string  want;
    frame = longint'((tick - 1) >> PHASE_W);
    for (int l = 0; l < N_LANES; l++) begin
      if (!expect_loc[l].exists(frame)) begin
        continue;
      end
      if (loc[l] !== expect_loc[l][frame] && !frame_bad[l]) begin
        frame_bad[l] = 1'b1;
        seen = loc_text(loc[l]);
        want = loc_text(expect_loc[l][frame]);
        fail($sformatf(
             "lane %0d frame %0d tick %0d: loc %s, expected %s", l, frame, tick, seen, want));
      end
      if (tick[PHASE_W-1:0] == '0) begin
        if (!frame_bad[l]) begin
          passed++;
        end
        frame_bad[l] = 1'b0;
        if (!expect_loc[l].exists(frame + 1)) begin
          expect_loc[l][frame+1] = expect_loc[l][frame];
        end
        expect_loc[l].delete(frame - 2);
      end
    end
  endfunction

  // Every cycle from c0 of frame F to the sample point of F + 1 shows F.
  // The testbench samples and drives at the falling edge, so that no read
  // races the rising edge.
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && tick >= 1) begin
        check_cycle();
      end
    end
  end

  // Faults, accepted on a random ready that holds over the rising edge
  initial begin
    forever begin
      @(negedge clk);
      fault_ready = rst_n && ($urandom_range(0, 3) != 0);
      if (rst_n && fault_drops != '0) begin
        fail($sformatf("%0d OUTSIDE_GRID faults dropped at the source", fault_drops));
      end
      if (fault_valid && fault_ready) begin
        if (fault.code != FLT_OUTSIDE_GRID || int'(fault.index) >= N_LANES) begin
          fail($sformatf("unexpected fault code %0d index %0d", fault.code, fault.index));
        end else begin
          fault_seen[fault.index[LANE_W-1:0]]++;
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic grid_t make_grid(input longint pitch, input int segments,
                                      input longint origin);
    grid_t         grid;
    logic  [127:0] num;
    logic  [127:0] recip;
    grid.origin   = origin;
    grid.pitch    = pitch;
    grid.length   = pitch * longint'(segments);
    grid.segments = knot_t'(segments);
    grid.shift    = '0;
    grid.recip    = '0;
    for (int sh = 0; sh < 128; sh++) begin
      num   = 128'(1) << sh;
      recip = num / 128'(pitch);
      if (recip >= 128'(64'h8000_0000) && recip < 128'(64'h1_0000_0000)) begin
        grid.shift = SHIFT_W'(sh);
        grid.recip = recip[RECIP_W-1:0];
        break;
      end
    end
    return grid;
  endfunction

  function automatic longint rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic grid_t random_grid();
    longint pitch;
    longint origin;
    int     segments;
    int     bits;
    bits  = $urandom_range(20, 50);
    pitch = (longint'(1) << bits) + (rand64() & ((longint'(1) << bits) - 1));
    case ($urandom_range(
        0, 3
    ))
      0:       segments = 1;
      1:       segments = 1023;
      default: segments = $urandom_range(2, 1022);
    endcase
    while (pitch * longint'(segments) > 64'sh1000_0000_0000_0000) begin
      pitch = pitch >>> 1;
    end
    if (pitch < 2) begin
      pitch = 2;
    end
    origin = (rand64() >>> 2) - 64'sh0800_0000_0000_0000;
    return make_grid(pitch, segments, origin);
  endfunction

  // The reciprocal fields are not needed to pick a position
  // verilator lint_off UNUSEDSIGNAL
  function automatic pos_t pick_pos(input grid_t grid, input pos_class_e kind);
    longint knot;
    int     k;
    k    = $urandom_range(0, int'(grid.segments));
    knot = grid.origin + grid.pitch * longint'(k);
    case (kind)
      POS_ON_KNOT: return knot;
      POS_BELOW_KNOT: return (k == 0) ? grid.origin + grid.pitch - 1 : knot - 1;
      POS_ABOVE_KNOT: return (k == int'(grid.segments)) ? grid.origin + 1 : knot + 1;
      POS_FIRST_KNOT: return grid.origin;
      POS_LAST_KNOT: return grid.origin + grid.length;
      POS_BELOW_ORIGIN: return grid.origin - 1;
      POS_ABOVE_END: return grid.origin + grid.length + 1;
      POS_FAR_OUTSIDE: begin
        if ($urandom_range(0, 1) != 0) begin
          return grid.origin - grid.pitch * 5 - longint'($urandom());
        end
        return grid.origin + grid.length + grid.pitch * 3 + longint'($urandom());
      end
      POS_NEAR_KNOT: return knot + longint'($urandom_range(0, 8)) - 4;
      default: begin
        longint frac;
        frac = (rand64() & 64'h7fff_ffff_ffff_ffff) % grid.pitch;
        return grid.origin + grid.pitch * longint'($urandom_range(
            0, int'(grid.segments) - 1
        )) + frac;
      end
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic pos_class_e random_class(input int outside_weight);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < outside_weight) begin
      case ($urandom_range(
          0, 2
      ))
        0:       return POS_BELOW_ORIGIN;
        1:       return POS_ABOVE_END;
        default: return POS_FAR_OUTSIDE;
      endcase
    end
    case ($urandom_range(
        0, 9
    ))
      0:       return POS_ON_KNOT;
      1:       return POS_BELOW_KNOT;
      2:       return POS_ABOVE_KNOT;
      3:       return POS_FIRST_KNOT;
      4:       return POS_LAST_KNOT;
      5:       return POS_NEAR_KNOT;
      default: return POS_RANDOM;
    endcase
  endfunction

  task automatic wait_tick(input tick_t target);
    while (tick != target) begin
      @(negedge clk);
    end
  endtask

  // Stages one candidate and waits for its done pulse
  task automatic stage(input int lane, input int cand, input grid_t grid, input pos_t x);
    int   waited;
    loc_t want;
    @(negedge clk);
    stage_valid[lane] = 1'b1;
    stage_cand[lane]  = cand[0];
    stage_grid[lane]  = grid;
    stage_pos[lane]   = x;
    @(negedge clk);
    stage_valid[lane] = 1'b0;
    stage_grid[lane] = random_grid();
    stage_pos[lane] = rand64();
    want = model_loc(grid, x + trim[lane]);
    waited = 0;
    while (!stage_done[lane] && waited < STAGE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!stage_done[lane]) begin
      fail($sformatf("lane %0d cand %0d: no stage done after %0d cycles", lane, cand, waited));
    end else if (stage_outside[lane] !== want.outside) begin
      fail($sformatf(
           "lane %0d cand %0d: stage outside %0d, expected %0d (x=%0d)",
           lane,
           cand,
           stage_outside[lane],
           want.outside,
           x
           ));
    end else begin
      passed++;
    end
    staged_grid[lane][cand] = grid;
    staged_loc[lane][cand]  = want;
  endtask

  // Pulses go in the sample-point cycle of the next frame after earliest
  task automatic go_at(input lane_t lane, input bit cand, input longint earliest,
                       output longint frame);
    frame = longint'((tick + 1) >> PHASE_W) + 1;
    if (frame < earliest) begin
      frame = earliest;
    end
    wait_tick(tick_t'(frame * FRAME_CYCLES));
    go[lane]      = 1'b1;
    go_cand[lane] = cand;
    if (outside_in_prim[lane]) begin
      fault_expect[lane]++;
    end
    outside_in_prim[lane]   = staged_loc[lane][cand].outside;
    active_grid[lane]       = staged_grid[lane][cand];
    expect_loc[lane][frame] = staged_loc[lane][cand];
    @(negedge clk);
    go[lane] = 1'b0;
  endtask

  // One step per frame at phase 1 to 5, for the position of the next frame
  task automatic step(input int lane, input longint frame, input pos_t x);
    int   phase;
    loc_t want;
    phase = $urandom_range(1, 5);
    wait_tick(tick_t'(frame * FRAME_CYCLES + longint'(phase)));
    pos_next_valid[lane] = 1'b1;
    pos_next[lane]       = x;
    @(negedge clk);
    pos_next_valid[lane]      = 1'b0;
    pos_next[lane]            = rand64();
    want                      = model_loc(active_grid[lane], x + trim[lane]);
    expect_loc[lane][frame+1] = want;
    if (want.outside) begin
      outside_in_prim[lane] = 1'b1;
    end
  endtask

  // Trim of one primitive, zero in a third of them. Its own seed keeps the
  // lanes' random streams, and so the check counts, as they were without it.
  function automatic pos_t pick_trim(input int lane, input pos_t start, input pos_t xs[$]);
    longint limit;
    longint value;
    limit = 64'sh0008_0000_0000_0000;
    value = longint'({$random(trim_seed[lane]), $random(trim_seed[lane])}) % (limit + 1);
    if ($random(trim_seed[lane]) % 3 == 0) begin
      return '0;
    end
    if (start > (64'sh3fff_ffff_ffff_ffff) || start < -(64'sh3fff_ffff_ffff_ffff)) begin
      return '0;
    end
    foreach (xs[i]) begin
      if (xs[i] > (64'sh3fff_ffff_ffff_ffff) || xs[i] < -(64'sh3fff_ffff_ffff_ffff)) begin
        return '0;
      end
    end
    return value;
  endfunction

  // A primitive: stage, go, then frames of steps, some skipped
  task automatic play(input int lane, input grid_t grid, input pos_t start, input pos_t xs[$],
                      input int both);
    int     cand;
    longint frame;
    int     other;
    cand = lane_cand[lane];
    trim[lane] = pick_trim(lane, start, xs);
    if (both != 0) begin
      grid_t spare;
      spare = random_grid();
      stage(lane, cand ^ 1, spare, pick_pos(spare, POS_RANDOM));
    end
    stage(lane, cand, grid, start);
    other = (both != 0 && $urandom_range(0, 1) != 0) ? 1 : 0;
    if (other != 0) begin
      cand = cand ^ 1;
    end
    go_at(lane_t'(lane), cand[0], lane_free[lane], frame);
    foreach (xs[i]) begin
      if ($urandom_range(0, 9) == 0) begin
        frame++;
        continue;
      end
      step(lane, frame, xs[i]);
      frame++;
    end
    lane_cand[lane] = cand ^ 1;
    lane_free[lane] = frame + 2;
  endtask

  // Directed cases on one lane
  task automatic directed(input int lane);
    grid_t grid;
    pos_t xs[$];
    longint p;
    grid = make_grid(64'h0000_1e00_0000_1235, 40, -64'sh0002_0000_0000_0077);
    p    = grid.pitch;

    // on every knot, first to last
    xs.delete();
    for (int k = 1; k <= 40; k++) begin
      xs.push_back(grid.origin + p * k);
    end
    play(lane, grid, grid.origin, xs, 0);

    // one ulp below every knot, last to first
    xs.delete();
    for (int k = 39; k >= 1; k--) begin
      xs.push_back(grid.origin + p * k - 1);
    end
    xs.push_back(grid.origin);
    play(lane, grid, grid.origin + grid.length - 1, xs, 0);

    // reversal inside one segment, through the knot and back
    xs.delete();
    for (int i = -6; i <= 6; i++) begin
      xs.push_back(grid.origin + p * 7 + p / 3 + (p / 50) * i);
    end
    for (int i = 6; i >= -3; i--) begin
      xs.push_back(grid.origin + p * 7 + longint'(i));
    end
    play(lane, grid, grid.origin + p * 7 + p / 3, xs, 0);

    // just outside both ends, then back inside
    xs.delete();
    xs.push_back(grid.origin - 1);
    xs.push_back(grid.origin);
    xs.push_back(grid.origin + grid.length + 1);
    xs.push_back(grid.origin + grid.length);
    xs.push_back(grid.origin + grid.length - 1);
    play(lane, grid, grid.origin - 1, xs, 0);

    // start on the last knot and move back, inside the grid
    xs.delete();
    for (int i = 1; i <= 8; i++) begin
      xs.push_back(grid.origin + grid.length - p / 4 * i);
    end
    play(lane, grid, grid.origin + grid.length, xs, 0);

    // one-segment grid and a pitch of a few ulps
    grid = make_grid(64'h0000_0000_0010_0001, 1, 64'sh0000_7000_0000_0000);
    xs.delete();
    xs.push_back(grid.origin + grid.pitch - 1);
    xs.push_back(grid.origin + grid.pitch);
    xs.push_back(grid.origin + 1);
    play(lane, grid, grid.origin, xs, 0);
    grid = make_grid(3, 1023, 64'sh0000_0000_0000_0100);
    xs.delete();
    for (int i = 0; i < 12; i++) begin
      xs.push_back(grid.origin + 3 * 1023 - longint'(i));
    end
    play(lane, grid, grid.origin + 2, xs, 0);
  endtask

  // A correction play at rest: the trim moves at sample points and the
  // resting position is located again with it in the frame after
  task automatic correct(input int lane);
    longint frame;
    int     frames;
    pos_t   x;
    pos_t   trim_limit;
    loc_t   want;
    frame  = longint'((tick + 1) >> PHASE_W) + 1;
    frame  = (frame < lane_free[lane]) ? lane_free[lane] : frame;
    frames = $urandom_range(1, 6);
    x      = pick_pos(active_grid[lane], random_class(10));
    if (x > (64'sh3fff_ffff_ffff_ffff) || x < -(64'sh3fff_ffff_ffff_ffff)) begin
      x = active_grid[lane].origin;
    end
    trim_limit = (active_grid[lane].pitch < 64'sh0002_0000_0000_0000) ?
        active_grid[lane].pitch * 4 : 64'sh0008_0000_0000_0000;
    wait_tick(tick_t'(frame * FRAME_CYCLES + 1));
    pos[lane]        = x;
    correcting[lane] = 1'b1;
    for (int i = 0; i < frames; i++) begin
      wait_tick(tick_t'((frame + longint'(i)) * FRAME_CYCLES + 1));
      if ($urandom_range(0, 3) != 0) begin
        trim[lane] = longint'({$urandom(), $urandom()}) % (trim_limit + 1);
      end
      want = model_loc(active_grid[lane], x + trim[lane]);
      expect_loc[lane][frame+longint'(i)+1] = want;
      if (want.outside) begin
        outside_in_prim[lane] = 1'b1;
      end
    end
    wait_tick(tick_t'((frame + longint'(frames)) * FRAME_CYCLES + 1));
    correcting[lane] = 1'b0;
    lane_free[lane]  = frame + longint'(frames) + 2;
  endtask

  task automatic random_lane(input int lane);
    lane_cand[lane] = $urandom_range(0, 1);
    lane_free[lane] = 0;
    if (lane == 0) begin
      directed(lane);
    end
    for (int n = 0; n < RANDOM_PRIMS; n++) begin
      grid_t grid;
      pos_t  xs             [$];
      int    frames;
      int    outside_weight;
      grid           = random_grid();
      outside_weight = ($urandom_range(0, 3) == 0) ? 20 : 0;
      frames         = $urandom_range(0, 24);
      for (int i = 0; i < frames; i++) begin
        xs.push_back(pick_pos(grid, random_class(outside_weight)));
      end
      play(lane, grid, pick_pos(grid, random_class(outside_weight)), xs, int'($urandom_range(0, 3
           ) == 0));
      repeat ($urandom_range(0, 40)) @(negedge clk);
    end
    correct(lane);
    if (outside_in_prim[lane]) begin
      fault_expect[lane]++;
      outside_in_prim[lane] = 1'b0;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    rst_n          = 1'b0;
    pos_next_valid = '0;
    pos_next       = '0;
    pos            = '0;
    trim           = '0;
    correcting     = '0;
    stage_valid    = '0;
    stage_cand     = '0;
    stage_grid     = '0;
    stage_pos      = '0;
    go             = '0;
    go_cand        = '0;
    passed         = 0;
    failed         = 0;
    prints         = 0;
    for (int l = 0; l < N_LANES; l++) begin
      outside_in_prim[l] = 1'b0;
      fault_expect[l]    = 0;
      fault_seen[l]      = 0;
      frame_bad[l]       = 1'b0;
      trim_seed[l]       = 1000 + l;
    end
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);

    for (int l = 0; l < N_LANES; l++) begin
      fork
        automatic int lane = l;
        random_lane(lane);
      join_none
    end
    wait fork;
    repeat (200) @(negedge clk);

    for (int l = 0; l < N_LANES; l++) begin
      if (fault_seen[l] != fault_expect[l]) begin
        fail($sformatf(
             "lane %0d: %0d OUTSIDE_GRID faults, expected %0d", l, fault_seen[l], fault_expect[l]));
      end else begin
        passed++;
      end
    end

    $display("tb_bcy_locate: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bcy_locate: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
