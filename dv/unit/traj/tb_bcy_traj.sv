// ============================================================================
// tb_bcy_traj.sv : bcy_traj unit testbench
// ============================================================================

module tb_bcy_traj;
  import bcy_pkg::*;

  import "DPI-C" function void tb_traj_seg_write(
    input int bank,
    input int addr,
    input longint d1,
    input longint d2,
    input longint d3,
    input int steps
  );
  import "DPI-C" function int tb_traj_plan(
    input int slot,
    input int bank,
    input longint start,
    input int seg_first,
    input int seg_count,
    input int rate
  );
  import "DPI-C" function longint tb_traj_pos(
    input int slot,
    input int frame
  );
  import "DPI-C" function int tb_traj_taken(
    input int slot,
    input int frame
  );
  import "DPI-C" function int tb_traj_first_short(input int slot);
  import "DPI-C" function int tb_traj_change(
    input int slot,
    input int frame
  );
  import "DPI-C" function int tb_traj_jump(
    input int k,
    input longint x,
    input longint d1,
    input longint d2,
    input longint d3,
    output longint x_out,
    output longint d1_out,
    output longint d2_out
  );
  import "DPI-C" function int tb_traj_errors();

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned MAX_PRINTS = 30;
  localparam int SLOTS = 64;
  localparam int SCRATCH_SLOT = SLOTS - 1;

  // Stage latency bounds in cycles after the stage request, for tables whose
  // first two segments hold at least r steps
  localparam int STAGE_BOUND_R1 = 13;
  localparam int STAGE_BOUND = 72;
  localparam int STAGE_BOUND_ARM = 104;
  // Any other staging must still end
  localparam int STAGE_TIMEOUT = 1000;
  // Cycles between stage requests, one descriptor read of three words
  localparam int STAGE_SPACING = 3;

  localparam int PH_NEXT = 3;
  localparam int ENDPOINT_DELAY = 2;
  // A raised fault passes the source's fault register, which offers it from
  // the tick after it is loaded
  localparam int OFFER_LATENCY = 2;

  typedef enum int {
    DIFF_SMALL,
    DIFF_HUGE,
    DIFF_MIXED
  } diff_kind_e;

  // ==========================================================================
  // Clock, reset and frame time
  // ==========================================================================

  logic                               clk;
  logic                               rst_n;
  frame_time_t                        frame_time;
  tick_t                              tick;

  tbl_wr_t                            tbl_wr;
  logic        [         N_LANES-1:0] stage_valid;
  logic        [         N_LANES-1:0] stage_cand;
  traj_start_t [         N_LANES-1:0] stage;
  logic        [         N_LANES-1:0] stage_done;
  logic        [         N_LANES-1:0] go;
  logic        [         N_LANES-1:0] go_cand;
  logic        [         N_LANES-1:0] set_valid;
  pos_t        [         N_LANES-1:0] set_pos;
  logic                               abort;
  logic        [         N_LANES-1:0] pos_next_valid;
  pos_t        [         N_LANES-1:0] pos_next;
  pos_t        [         N_LANES-1:0] pos;
  pos_t        [         N_LANES-1:0] vel;
  logic        [         N_LANES-1:0] done;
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

  // Cycle watchdog, so that a unit that never finishes fails the run
  localparam longint CYCLE_BUDGET = 400_000;
  longint cycles_run = 0;

  always @(posedge clk) begin
    cycles_run <= cycles_run + 1;
    if (cycles_run == CYCLE_BUDGET) begin
      $fatal(1, "tb_bcy_traj: watchdog, cycle budget of %0d spent", CYCLE_BUDGET);
    end
  end

  assign frame_time.tick   = tick;
  assign frame_time.phase  = tick[PHASE_W-1:0];
  assign frame_time.sample = rst_n && (tick[PHASE_W-1:0] == PHASE_W'(PH_SAMPLE));
  assign frame_time.fanout = rst_n && (tick[PHASE_W-1:0] == PHASE_W'(PH_FANOUT));

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  bcy_traj u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_time          (frame_time),
      .i_tbl_wr        (tbl_wr),
      .i_stage_valid   (stage_valid),
      .i_stage_cand    (stage_cand),
      .i_stage         (stage),
      .o_stage_done    (stage_done),
      .i_go            (go),
      .i_go_cand       (go_cand),
      .i_set_valid     (set_valid),
      .i_set_pos       (set_pos),
      .i_abort         (abort),
      .o_pos_next_valid(pos_next_valid),
      .o_pos_next      (pos_next),
      .o_pos           (pos),
      .o_vel           (vel),
      .o_done          (done),
      .o_fault_valid   (fault_valid),
      .o_fault         (fault),
      .i_fault_ready   (fault_ready),
      .o_fault_drops   (fault_drops)
  );

  // ==========================================================================
  // Inputs, registered as bcy_junction and bcy_regs drive them
  // ==========================================================================

  tbl_wr_t                   tbl_wr_nxt;
  logic        [N_LANES-1:0] stage_valid_nxt;
  logic        [N_LANES-1:0] stage_cand_nxt;
  traj_start_t [N_LANES-1:0] stage_nxt;
  logic        [N_LANES-1:0] go_nxt;
  logic        [N_LANES-1:0] go_cand_nxt;
  logic        [N_LANES-1:0] set_valid_nxt;
  pos_t        [N_LANES-1:0] set_pos_nxt;
  logic                      abort_nxt;
  logic                      fault_ready_nxt;

  always_ff @(posedge clk) begin
    tbl_wr      <= tbl_wr_nxt;
    stage_valid <= stage_valid_nxt;
    stage_cand  <= stage_cand_nxt;
    stage       <= stage_nxt;
    go          <= go_nxt;
    go_cand     <= go_cand_nxt;
    set_valid   <= set_valid_nxt;
    set_pos     <= set_pos_nxt;
    abort       <= abort_nxt;
    fault_ready <= fault_ready_nxt;
  end

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  typedef struct {
    int          slot;
    int          frames;
    int          rate;
    int          first_short;
    logic        bounded;
    traj_start_t start;
  } plan_t;

  typedef struct {
    int     lane;
    int     cand;
    longint due;
    int     bound;
    logic   late;
  } stage_wait_t;

  typedef struct {
    int          lane;
    int          cand;
    logic        arm_second;
    traj_start_t start;
  } stage_req_t;

  typedef struct {
    fault_e code;
    int     lane;
    longint raise;
  } fault_wait_t;

  int unsigned passed;
  int unsigned failed;
  int unsigned prints;

  logic        slot_used        [       SLOTS];
  plan_t       cand_plan        [     N_LANES] [        2];
  logic        cand_valid       [     N_LANES] [        2];
  plan_t       act_plan         [     N_LANES];
  logic        act_valid        [     N_LANES];

  // Lane state as of the last fan-out cycle
  logic        moving           [     N_LANES];
  longint      start_frame      [     N_LANES];
  int          step_index       [     N_LANES];
  pos_t        cur_pos          [     N_LANES];
  pos_t        cur_vel          [     N_LANES];
  logic        pos_known        [     N_LANES];
  logic        want_done        [     N_LANES];
  logic        short_posted     [     N_LANES];
  longint      free_frame       [     N_LANES];

  // Scheduled inputs
  longint      go_frame         [     N_LANES];
  int          go_sel           [     N_LANES];
  longint      set_frame        [     N_LANES];
  pos_t        set_value        [     N_LANES];
  longint      abort_rise_frame;
  longint      abort_fall_tick;
  logic        ready_random;
  longint      ready_low_until;
  stage_req_t  stage_queue      [           $];
  longint      last_stage_tick;
  tbl_wr_t     write_queue      [           $];

  stage_wait_t stage_waits      [           $];
  fault_wait_t fault_waits      [           $];
  logic        fault_was_valid;
  logic        fault_was_ready;
  fault_t      fault_was;

  int          reset_cycles;
  logic        trace_stage;
  int          seg_next         [           2];
  int          seg_shadow       [           2] [SEG_DEPTH];

  // Coverage counts
  int unsigned pos_checks;
  int unsigned next_checks;
  int unsigned frames_played;
  int unsigned done_seen;
  int unsigned endpoint_faults;
  int unsigned short_faults;
  int unsigned stages_done;
  int unsigned jumps_at_rate    [RATE_MAX + 1];
  int unsigned crossings_at     [RATE_MAX + 1] [ RATE_MAX];
  int unsigned short_frames;
  int unsigned aborts_moving;
  int unsigned arms_other;
  int unsigned prims_started;
  int          stage_worst      [           4];
  int unsigned aborted_shorts;
  int unsigned unplayed_shorts;

  string       step_name;
  int unsigned step_failed      [string];
  string       step_first       [string];

  function automatic void begin_step(input string name);
    step_name = name;
    $display("tb_bcy_traj: %s from tick %0d", name, tick);
  endfunction

  function automatic void fail(input string what);
    failed++;
    if (!step_failed.exists(step_name)) begin
      step_failed[step_name] = 0;
      step_first[step_name]  = $sformatf("t=%0d: %s", tick, what);
    end
    step_failed[step_name]++;
    if (prints < MAX_PRINTS) begin
      prints++;
      $error("t=%0d: %s", tick, what);
    end
  endfunction

  // ==========================================================================
  // Segment tables
  // ==========================================================================

  function automatic longint random_long();
    return {$urandom(), $urandom()};
  endfunction

  function automatic longint random_signed(input int bits);
    longint value;
    value = random_long();
    return value >>> (64 - bits);
  endfunction

  function automatic void write_segment(input int bank, input int addr, input longint d1,
                                        input longint d2, input longint d3, input int steps);
    tbl_wr_t word;
    word.valid    = 1'b1;
    word.table_id = TBL_SEG;
    word.bank     = 1'(bank);
    word.addr     = TBL_ADDR_W'(addr);
    // segment word as the interface datasheet lays it out
    word.data     = {32'd0, 32'(steps), d3, d2, d1};
    write_queue.push_back(word);
    tb_traj_seg_write(bank, addr, d1, d2, d3, steps);
    seg_shadow[bank][addr] = steps;
  endfunction

  function automatic void random_diffs(input diff_kind_e kind, output longint d1, output longint d2,
                                       output longint d3);
    diff_kind_e pick;
    pick = kind;
    if (kind == DIFF_MIXED) begin
      pick = ($urandom_range(0, 1) == 0) ? DIFF_SMALL : DIFF_HUGE;
    end
    if (pick == DIFF_HUGE) begin
      d1 = random_long();
      d2 = random_long();
      d3 = random_long();
    end else begin
      d1 = random_signed(44);
      d2 = random_signed(34);
      d3 = random_signed(24);
    end
  endfunction

  // Writes a segment list to the bank and returns its first row
  function automatic int write_rows(input int bank, input int steps[$], input diff_kind_e kind);
    int     first;
    longint d1;
    longint d2;
    longint d3;
    if (seg_next[bank] + steps.size() > SEG_DEPTH) begin
      $fatal(1, "tb_bcy_traj: segment table full");
    end
    first = seg_next[bank];
    seg_next[bank] += steps.size();
    foreach (steps[i]) begin
      random_diffs(kind, d1, d2, d3);
      write_segment(bank, first + i, d1, d2, d3, steps[i]);
    end
    return first;
  endfunction

  // Trajectory start over rows already written. The endpoint is the
  // reference's final position, or that with one bit flipped.
  function automatic traj_start_t rows_traj(input int bank, input int first, input int count,
                                            input int rate, input logic right_end,
                                            input pos_t start);
    traj_start_t traj;
    int          frames;
    traj.bank      = 1'(bank);
    traj.start     = start;
    traj.seg_first = SEG_W'(first);
    traj.seg_count = SEG_W'(count);
    traj.rate      = RATE_W'(rate - 1);
    frames         = tb_traj_plan(SCRATCH_SLOT, bank, start, first, count, rate);
    if (frames < 0) begin
      $fatal(1, "tb_bcy_traj: trajectory too long for the reference");
    end
    traj.endpoint = tb_traj_pos(SCRATCH_SLOT, frames);
    if (!right_end) begin
      traj.endpoint ^= pos_t'(1) << $urandom_range(0, 63);
    end
    return traj;
  endfunction

  function automatic traj_start_t make_traj(input int bank, input int rate, input int steps[$],
                                            input diff_kind_e kind, input logic right_end,
                                            input pos_t start);
    int first;
    first = write_rows(bank, steps, kind);
    return rows_traj(bank, first, steps.size(), rate, right_end, start);
  endfunction

  // ==========================================================================
  // Plans
  // ==========================================================================

  function automatic int take_slot();
    for (int s = 0; s < SCRATCH_SLOT; s++) begin
      if (!slot_used[s]) begin
        slot_used[s] = 1'b1;
        return s;
      end
    end
    $fatal(1, "tb_bcy_traj: no free reference slot");
    return 0;
  endfunction

  function automatic plan_t make_plan(input traj_start_t traj);
    plan_t plan;
    int    first_steps;
    int    second_steps;
    plan.start = traj;
    plan.rate = int'(traj.rate) + 1;
    plan.slot = take_slot();
    plan.frames = tb_traj_plan(
        plan.slot,
        int'(traj.bank),
        traj.start,
        int'(traj.seg_first),
        int'(traj.seg_count),
        plan.rate
    );
    plan.first_short = tb_traj_first_short(plan.slot);
    // Bounded staging needs the first two segments to hold a whole frame
    plan.bounded = 1'b1;
    if (traj.seg_count != 0) begin
      first_steps  = seg_steps(int'(traj.bank), int'(traj.seg_first));
      plan.bounded = (first_steps >= plan.rate);
      if (traj.seg_count > 1) begin
        second_steps = seg_steps(int'(traj.bank), int'(traj.seg_first) + 1);
        plan.bounded = plan.bounded && (second_steps >= plan.rate);
      end
    end
    return plan;
  endfunction

  function automatic int seg_steps(input int bank, input int addr);
    return seg_shadow[bank][addr%SEG_DEPTH];
  endfunction

  function automatic void release_slot(input int slot);
    slot_used[slot] = 1'b0;
  endfunction

  // ==========================================================================
  // Expected faults
  // ==========================================================================

  function automatic void expect_fault(input fault_e code, input int lane, input longint raise);
    fault_wait_t entry;
    entry.code  = code;
    entry.lane  = lane;
    entry.raise = raise;
    fault_waits.push_back(entry);
  endfunction

  // Every raised fault must be offered, so none is dropped at the source
  function automatic void check_faults(input longint now);
    int   found;
    logic fresh;
    if (fault_drops != '0) begin
      fail($sformatf("%0d faults dropped at the source", fault_drops));
    end
    if (fault_valid) begin
      if (fault_was_valid && !fault_was_ready && fault != fault_was) begin
        fail($sformatf(
             "fault changed from %0d/%0d to %0d/%0d before it was accepted",
             fault_was.code,
             fault_was.index,
             fault.code,
             fault.index
             ));
      end
      fresh = !fault_was_valid || fault_was_ready;
      found = -1;
      foreach (fault_waits[i]) begin
        if (found < 0 && fault_waits[i].code == fault.code && fault_waits[i].lane == int'(fault.index)
            && fault_waits[i].raise <= now) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf("unexpected fault code %0d index %0d", fault.code, fault.index));
      end else begin
        if (fresh && fault.code == FLT_SHORT_SEGMENT) begin
          longint own_raise;
          own_raise = fault_waits[found].raise;
          foreach (fault_waits[i]) begin
            if (fault_waits[i].code == FLT_ENDPOINT && (fault_waits[i].raise < own_raise ||
                (fault_was_valid && fault_waits[i].raise + OFFER_LATENCY < now))) begin
              fail($sformatf(
                   "SHORT_SEGMENT of lane %0d offered before the waiting ENDPOINT of lane %0d",
                   fault.index,
                   fault_waits[i].lane
                   ));
            end
            if (fault_waits[i].code == FLT_SHORT_SEGMENT && fault_waits[i].lane < int'(fault.index)
                && fault_waits[i].raise <= own_raise) begin
              fail($sformatf(
                   "SHORT_SEGMENT of lane %0d offered before that of lane %0d",
                   fault.index,
                   fault_waits[i].lane
                   ));
            end
          end
        end
        if (fault_ready) begin
          passed++;
          if (fault.code == FLT_ENDPOINT) begin
            endpoint_faults++;
          end else begin
            short_faults++;
          end
          fault_waits.delete(found);
        end
      end
    end else if (!(fault_was_valid && fault_was_ready)) begin
      foreach (fault_waits[i]) begin
        if (fault_waits[i].raise + OFFER_LATENCY <= now) begin
          fail($sformatf(
               "fault %0d of lane %0d raised at %0d is not offered",
               fault_waits[i].code,
               fault_waits[i].lane,
               fault_waits[i].raise
               ));
          fault_waits[i].raise = now + 1000000;
        end
      end
    end
    fault_was_valid = fault_valid;
    fault_was_ready = fault_ready;
    fault_was       = fault;
  endfunction

  // ==========================================================================
  // Stage latency
  // ==========================================================================

  function automatic void check_stages(input longint now);
    for (int l = 0; l < N_LANES; l++) begin
      if (stage_done[l]) begin
        int pick;
        pick = -1;
        foreach (stage_waits[i]) begin
          if (stage_waits[i].lane == l && (pick < 0 || stage_waits[i].due < stage_waits[pick].due))
          begin
            pick = i;
          end
        end
        if (pick < 0) begin
          fail($sformatf("stage_done on lane %0d without a request", l));
        end else begin
          int took;
          int kind;
          took = int'(now - (stage_waits[pick].due - stage_waits[pick].bound));
          case (stage_waits[pick].bound)
            STAGE_BOUND_R1:  kind = 0;
            STAGE_BOUND:     kind = 1;
            STAGE_BOUND_ARM: kind = 2;
            default:         kind = 3;
          endcase
          if (took > stage_worst[kind]) begin
            stage_worst[kind] = took;
          end
          if (!stage_waits[pick].late) begin
            passed++;
          end
          stages_done++;
          if (trace_stage) begin
            $display("tb_bcy_traj: stage_done lane %0d at %0d after %0d", l, now, took);
          end
          stage_waits.delete(pick);
        end
      end
    end
    foreach (stage_waits[i]) begin
      if (!stage_waits[i].late && now > stage_waits[i].due) begin
        stage_waits[i].late = 1'b1;
        fail($sformatf(
             "lane %0d candidate %0d not staged within %0d cycles",
             stage_waits[i].lane,
             stage_waits[i].cand,
             stage_waits[i].bound
             ));
      end
    end
  endfunction

  function automatic logic cand_staging(input int lane, input int cand);
    foreach (stage_waits[i]) begin
      if (stage_waits[i].lane == lane && stage_waits[i].cand == cand) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic lane_staging(input int lane);
    foreach (stage_waits[i]) begin
      if (stage_waits[i].lane == lane) begin
        return 1'b1;
      end
    end
    foreach (stage_queue[i]) begin
      if (stage_queue[i].lane == lane) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Frame update at the fan-out cycle
  // ==========================================================================

  function automatic void count_jump(input plan_t plan, input int m);
    int taken;
    int change;
    taken  = tb_traj_taken(plan.slot, m);
    change = tb_traj_change(plan.slot, m);
    if (taken == plan.rate) begin
      jumps_at_rate[plan.rate]++;
    end
    if (change >= 0) begin
      crossings_at[plan.rate][change]++;
    end
    if (taken < plan.rate && m < plan.frames - 1) begin
      short_frames++;
    end
  endfunction

  function automatic void show_frame(input int l, input longint frame, input longint now);
    plan_t plan;
    int    m;
    plan = act_plan[l];
    m = int'(frame - start_frame[l]);
    step_index[l] = m;
    cur_pos[l] = tb_traj_pos(plan.slot, m);
    pos_known[l] = 1'b1;
    frames_played++;
    if (abort) begin
      moving[l]  = 1'b0;
      cur_vel[l] = '0;
      aborts_moving++;
      if (plan.first_short >= m && !short_posted[l]) begin
        aborted_shorts++;
      end
      return;
    end
    if (m == plan.frames) begin
      moving[l] = 1'b0;
      cur_vel[l] = '0;
      want_done[l] = 1'b1;
      free_frame[l] = frame + 3;
      if (cur_pos[l] != plan.start.endpoint) begin
        expect_fault(FLT_ENDPOINT, l, now + ENDPOINT_DELAY);
      end
      return;
    end
    cur_vel[l] = tb_traj_pos(plan.slot, m + 1) - cur_pos[l];
    count_jump(plan, m);
    if (m == plan.first_short && !short_posted[l]) begin
      short_posted[l] = 1'b1;
      expect_fault(FLT_SHORT_SEGMENT, l, now);
    end
  endfunction

  function automatic void fanout_update(input longint now);
    longint frame;
    frame = now >> PHASE_W;
    for (int l = 0; l < N_LANES; l++) begin
      want_done[l] = 1'b0;
      if (go_frame[l] == frame) begin
        int c;
        c = go_sel[l];
        go_frame[l] = -1;
        if (!cand_valid[l][c]) begin
          $fatal(1, "tb_bcy_traj: go on lane %0d without a staged candidate", l);
        end
        if (act_valid[l]) begin
          release_slot(act_plan[l].slot);
        end
        act_plan[l] = cand_plan[l][c];
        act_valid[l] = 1'b1;
        cand_valid[l][c] = 1'b0;
        if (cand_valid[l][1-c]) begin
          if (cand_plan[l][1-c].first_short >= 0) begin
            unplayed_shorts++;
          end
          release_slot(cand_plan[l][1-c].slot);
          cand_valid[l][1-c] = 1'b0;
        end
        start_frame[l] = frame;
        short_posted[l] = 1'b0;
        moving[l] = 1'b1;
        prims_started++;
        show_frame(l, frame, now);
      end else if (set_frame[l] == frame) begin
        set_frame[l] = -1;
        cur_pos[l]   = set_value[l];
        cur_vel[l]   = '0;
        pos_known[l] = 1'b1;
      end else if (moving[l]) begin
        show_frame(l, frame, now);
      end
    end
  endfunction

  // ==========================================================================
  // Checks of one cycle
  // ==========================================================================

  function automatic void check_cycle(input longint now);
    int phase;
    phase = int'(now % FRAME_CYCLES);
    if (phase == PH_FANOUT) begin
      fanout_update(now);
    end
    for (int l = 0; l < N_LANES; l++) begin
      if (pos_known[l]) begin
        if (pos[l] !== cur_pos[l]) begin
          fail($sformatf(
               "lane %0d pos %h, expected %h (step frame %0d of %0d, rate %0d)",
               l,
               pos[l],
               cur_pos[l],
               step_index[l],
               act_plan[l].frames,
               act_plan[l].rate
               ));
        end else begin
          passed++;
          pos_checks++;
        end
      end
      if (vel[l] !== cur_vel[l]) begin
        fail($sformatf(
             "lane %0d vel %h, expected %h (step frame %0d of %0d, rate %0d, abort %0d)",
             l,
             vel[l],
             cur_vel[l],
             step_index[l],
             act_plan[l].frames,
             act_plan[l].rate,
             abort
             ));
      end else begin
        passed++;
      end
      if (done[l] !== (phase == PH_FANOUT && want_done[l])) begin
        fail($sformatf("lane %0d done %b, expected %b", l, done[l], want_done[l]));
      end else if (done[l]) begin
        passed++;
        done_seen++;
      end
      if (abort) begin
        // The frame of an abort takes no steps, and a pulse then locates nothing that is used
      end else if (phase == PH_NEXT && moving[l]) begin
        pos_t want;
        want = tb_traj_pos(act_plan[l].slot, step_index[l] + 1);
        if (pos_next_valid[l] !== 1'b1) begin
          fail($sformatf("lane %0d no pos_next_valid in phase 3 of step frame %0d", l, step_index[l]
               ));
        end else if (pos_next[l] !== want) begin
          fail($sformatf(
               "lane %0d pos_next %h, expected %h (step frame %0d of %0d, rate %0d)",
               l,
               pos_next[l],
               want,
               step_index[l],
               act_plan[l].frames,
               act_plan[l].rate
               ));
        end else begin
          passed++;
          next_checks++;
        end
      end else if (pos_next_valid[l] !== 1'b0) begin
        fail($sformatf(
             "lane %0d pos_next_valid %b in phase %0d (moving %0d)",
             l,
             pos_next_valid[l],
             phase,
             moving[l]
             ));
      end
    end
    check_stages(now);
    check_faults(now);
  endfunction

  // Pulses and velocities are low from the first clock edge in reset
  function automatic void check_reset();
    reset_cycles++;
    if (reset_cycles > 1) begin
      if (stage_done !== '0 || done !== '0 || pos_next_valid !== '0 || fault_valid !== 1'b0) begin
        fail($sformatf(
             "pulse in reset: stage_done %b done %b pos_next_valid %b fault_valid %b",
             stage_done,
             done,
             pos_next_valid,
             fault_valid
             ));
      end else begin
        passed++;
      end
      for (int l = 0; l < N_LANES; l++) begin
        if (vel[l] !== '0) begin
          fail($sformatf("lane %0d vel %h in reset", l, vel[l]));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Input drive of the next cycle
  // ==========================================================================

  function automatic void drive_cycle(input longint now);
    longint next;
    next = now + 1;

    tbl_wr_nxt = '0;
    if (write_queue.size() != 0) begin
      tbl_wr_nxt = write_queue.pop_front();
    end

    stage_valid_nxt = '0;
    stage_cand_nxt  = '0;
    stage_nxt       = '0;
    if (stage_queue.size() != 0 && next >= last_stage_tick + STAGE_SPACING && !cand_staging(
            stage_queue[0].lane, stage_queue[0].cand
        )) begin
      stage_req_t  req;
      stage_wait_t entry;
      plan_t       plan;
      req = stage_queue.pop_front();
      stage_valid_nxt[req.lane] = 1'b1;
      stage_cand_nxt[req.lane] = 1'(req.cand);
      stage_nxt[req.lane] = req.start;
      last_stage_tick = next;
      if (cand_valid[req.lane][req.cand]) begin
        if (cand_plan[req.lane][req.cand].first_short >= 0) begin
          unplayed_shorts++;
        end
        release_slot(cand_plan[req.lane][req.cand].slot);
      end
      plan = make_plan(req.start);
      cand_plan[req.lane][req.cand] = plan;
      cand_valid[req.lane][req.cand] = 1'b1;
      entry.lane = req.lane;
      entry.cand = req.cand;
      entry.late = 1'b0;
      if (!plan.bounded) begin
        entry.bound = STAGE_TIMEOUT;
      end else if (plan.rate == 1) begin
        entry.bound = STAGE_BOUND_R1;
      end else begin
        entry.bound = req.arm_second ? STAGE_BOUND_ARM : STAGE_BOUND;
      end
      entry.due = next + entry.bound;
      stage_waits.push_back(entry);
      if (trace_stage) begin
        $display(
            "tb_bcy_traj: stage lane %0d cand %0d at %0d, r %0d, first %0d, %0d segments of %0d, %0d ...",
            req.lane, req.cand, next, plan.rate, req.start.seg_first, req.start.seg_count,
            seg_steps(int'(req.start.bank), int'(req.start.seg_first)), seg_steps(
            int'(req.start.bank), int'(req.start.seg_first) + 1));
      end
    end

    for (int l = 0; l < N_LANES; l++) begin
      go_nxt[l]        = (go_frame[l] >= 0) && (next == go_frame[l] * FRAME_CYCLES);
      go_cand_nxt[l]   = go_nxt[l] ? 1'(go_sel[l]) : 1'b0;
      set_valid_nxt[l] = (set_frame[l] >= 0) && (next == set_frame[l] * FRAME_CYCLES);
      set_pos_nxt[l]   = set_valid_nxt[l] ? set_value[l] : '0;
    end

    if (abort_rise_frame >= 0 && next == abort_rise_frame * FRAME_CYCLES + PH_FANOUT) begin
      abort_nxt = 1'b1;
    end
    if (abort_fall_tick >= 0 && next == abort_fall_tick) begin
      abort_nxt = 1'b0;
      abort_rise_frame = -1;
      abort_fall_tick = -1;
    end
    if (next < ready_low_until) begin
      fault_ready_nxt = 1'b0;
    end else begin
      fault_ready_nxt = ready_random ? ($urandom_range(0, 3) != 0) : 1'b1;
    end
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) begin
        check_cycle(longint'(tick));
        drive_cycle(longint'(tick));
      end else begin
        check_reset();
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  function automatic longint now_tick();
    return longint'(tick);
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Waits until every table write has reached the table
  task automatic flush_writes();
    while (write_queue.size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(TBL_WR_STAGES + 4);
  endtask

  task automatic stage_start(input int lane, input traj_start_t traj);
    stage_req_t req;
    req.lane       = lane;
    req.cand       = 0;
    req.arm_second = 1'b0;
    req.start      = traj;
    stage_queue.push_back(req);
  endtask

  task automatic stage_arm(input int lane, input traj_start_t bright, input traj_start_t dark);
    stage_req_t req;
    req.lane       = lane;
    req.cand       = 0;
    req.arm_second = 1'b0;
    req.start      = bright;
    stage_queue.push_back(req);
    req.cand       = 1;
    req.arm_second = 1'b1;
    req.start      = dark;
    stage_queue.push_back(req);
  endtask

  task automatic wait_staged(input logic [N_LANES-1:0] lanes);
    logic busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int l = 0; l < N_LANES; l++) begin
        if (lanes[l] && lane_staging(l)) begin
          busy = 1'b1;
        end
      end
    end while (busy);
  endtask

  // Starts the lanes at one sample point once they are staged and free.
  // Returns the start frame.
  task automatic go_lanes(input logic [N_LANES-1:0] lanes, input int cand[N_LANES],
                          output longint frame);
    longint first;
    wait_staged(lanes);
    while (!lanes_still(
        lanes
    )) begin
      @(posedge clk);
    end
    first = (now_tick() + 4) / FRAME_CYCLES + 1;
    for (int l = 0; l < N_LANES; l++) begin
      if (lanes[l] && free_frame[l] > first) begin
        first = free_frame[l];
      end
    end
    for (int l = 0; l < N_LANES; l++) begin
      if (lanes[l]) begin
        go_frame[l] = first;
        go_sel[l]   = cand[l];
      end
    end
    frame = first;
  endtask

  // Stages one start on every lane once the table writes have landed, and
  // starts them all together. Returns the start frame.
  task automatic start_lanes(input traj_start_t traj[N_LANES], output longint frame);
    int first_cand[N_LANES];
    foreach (first_cand[l]) first_cand[l] = 0;
    flush_writes();
    for (int l = 0; l < N_LANES; l++) begin
      stage_start(l, traj[l]);
    end
    go_lanes('1, first_cand, frame);
  endtask

  function automatic logic lanes_still(input logic [N_LANES-1:0] lanes);
    for (int l = 0; l < N_LANES; l++) begin
      if (lanes[l] && moving[l]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic lanes_quiet(input logic [N_LANES-1:0] lanes);
    longint frame;
    frame = now_tick() / FRAME_CYCLES;
    for (int l = 0; l < N_LANES; l++) begin
      if (lanes[l] && (moving[l] || go_frame[l] >= 0 || frame < free_frame[l])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_quiet(input logic [N_LANES-1:0] lanes);
    while (!lanes_quiet(
        lanes
    )) begin
      @(posedge clk);
    end
  endtask

  // Raises the abort at the sample point of frame, lets it fall after hold
  // frames and clears every lane as lane control does
  task automatic abort_at(input longint frame, input int hold);
    abort_rise_frame = frame;
    abort_fall_tick  = (frame + hold) * FRAME_CYCLES + $urandom_range(2, 15);
    while (abort_fall_tick >= 0) begin
      @(posedge clk);
    end
    for (int l = 0; l < N_LANES; l++) begin
      moving[l]     = 1'b0;
      free_frame[l] = 0;
    end
  endtask

  task automatic drain();
    int waited;
    wait_quiet('1);
    waited = 0;
    while (fault_waits.size() != 0 && waited < 40 * FRAME_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(2 * FRAME_CYCLES);
  endtask

  // Segment list whose total is steps, each at least low
  function automatic void split_steps(input int total, input int low, input int high,
                                      ref int steps[$]);
    int left;
    left = total;
    steps.delete();
    while (left > 0) begin
      int n;
      n = $urandom_range(low, high);
      if (n > left || left - n < low) begin
        n = left;
      end
      steps.push_back(n);
      left -= n;
    end
  endfunction

  // ==========================================================================
  // Sequences
  // ==========================================================================

  int bank_now;

  task automatic new_bank();
    drain();
    bank_now = 1 - bank_now;
    seg_next[bank_now] = 0;
  endtask

  // Random multi-segment trajectories on every lane, one start each
  task automatic run_random(input int rounds, input int rate_low, input int rate_high,
                            input diff_kind_e kind);
    traj_start_t traj  [N_LANES];
    int          steps [      $];
    longint      frame;
    for (int round = 0; round < rounds; round++) begin
      new_bank();
      for (int l = 0; l < N_LANES; l++) begin
        int rate;
        rate = $urandom_range(rate_low, rate_high);
        split_steps($urandom_range(1, 40 * rate), rate, 6 * rate + 3, steps);
        traj[l] = make_traj(bank_now, rate, steps, kind, $urandom_range(0, 3) != 0, random_long());
      end
      start_lanes(traj, frame);
      wait_quiet('1);
    end
  endtask

  // Every rate with each crossing offset: r segments of r + 1 steps end
  // after 1, 2, ... r - 1 and 0 steps of a frame, then segments of r, 2r and
  // 3r land on frame ends, and a last segment leaves a partial frame.
  task automatic run_every_rate(input diff_kind_e kind);
    traj_start_t traj  [N_LANES];
    int          steps [      $];
    longint      frame;
    for (int base = 1; base <= RATE_MAX; base += N_LANES) begin
      new_bank();
      for (int l = 0; l < N_LANES; l++) begin
        int rate;
        rate = base + l;
        steps.delete();
        for (int i = 0; i < rate; i++) begin
          steps.push_back(rate + 1);
        end
        steps.push_back(rate);
        steps.push_back(2 * rate);
        steps.push_back(3 * rate);
        steps.push_back($urandom_range(1, 2 * rate));
        traj[l] = make_traj(bank_now, rate, steps, kind, $urandom_range(0, 1) == 0, random_long());
      end
      start_lanes(traj, frame);
      wait_quiet('1);
    end
  endtask

  // Arms on every lane, taking either candidate
  task automatic run_arms(input int rate_low, input int rate_high, input int rounds);
    traj_start_t bright[N_LANES];
    traj_start_t dark  [N_LANES];
    int          steps [      $];
    int          sel   [N_LANES];
    longint      frame;
    for (int round = 0; round < rounds; round++) begin
      new_bank();
      for (int l = 0; l < N_LANES; l++) begin
        int rate;
        rate = $urandom_range(rate_low, rate_high);
        split_steps($urandom_range(rate, 20 * rate), rate, 4 * rate, steps);
        bright[l] = make_traj(bank_now, rate, steps, DIFF_MIXED, 1'b1, random_long());
        split_steps($urandom_range(rate, 20 * rate), rate, 4 * rate, steps);
        dark[l] = make_traj(bank_now, rate, steps, DIFF_MIXED, 1'b0, random_long());
        sel[l]  = $urandom_range(0, 1);
        arms_other += sel[l];
      end
      flush_writes();
      for (int l = 0; l < N_LANES; l++) begin
        stage_arm(l, bright[l], dark[l]);
      end
      go_lanes('1, sel, frame);
      wait_quiet('1);
    end
  endtask

  // Abort in the middle of every lane's trajectory, then starts after it
  task automatic run_abort(input int rate_low, input int rate_high);
    traj_start_t traj        [N_LANES];
    traj_start_t later       [N_LANES];
    int          steps       [      $];
    longint      frame;
    longint      abort_frame;
    new_bank();
    for (int l = 0; l < N_LANES; l++) begin
      int rate;
      rate = $urandom_range(rate_low, rate_high);
      split_steps(30 * rate + $urandom_range(0, rate - 1), rate, 5 * rate, steps);
      traj[l] = make_traj(bank_now, rate, steps, DIFF_MIXED, 1'b1, random_long());
      split_steps(10 * rate, rate, 5 * rate, steps);
      later[l] = make_traj(bank_now, rate, steps, DIFF_MIXED, 1'b1, random_long());
    end
    start_lanes(traj, frame);

    // odd lanes stage a candidate that is still staging when the abort
    // takes effect, and is never started
    abort_frame = frame + $urandom_range(3, 20);
    while (now_tick() < abort_frame * FRAME_CYCLES - 8) begin
      @(posedge clk);
    end
    for (int l = 1; l < N_LANES; l += 2) begin
      stage_start(l, later[l]);
    end
    abort_at(abort_frame, $urandom_range(1, 4));
    wait_cycles(3 * FRAME_CYCLES);

    // move some lanes, restart the others
    for (int l = 0; l < N_LANES; l++) begin
      if (l % 2 == 0) begin
        set_value[l] = random_long();
        set_frame[l] = now_tick() / FRAME_CYCLES + 2;
      end
    end
    wait_cycles(3 * FRAME_CYCLES);
    run_random(1, rate_low, rate_high, DIFF_MIXED);
  endtask

  // Next primitive staged while the lane plays, started at the earliest
  // frame after the settle frames, at another rate
  task automatic run_back_to_back(input int count, input int rate_low, input int rate_high);
    traj_start_t               traj    [N_LANES] [$];
    int                        steps   [      $];
    logic        [N_LANES-1:0] started;
    new_bank();
    for (int l = 0; l < N_LANES; l++) begin
      for (int i = 0; i < count; i++) begin
        int rate;
        rate = $urandom_range(rate_low, rate_high);
        split_steps($urandom_range(1, 8 * rate), rate, 3 * rate, steps);
        traj[l].push_back(
            make_traj(bank_now, rate, steps, DIFF_MIXED, $urandom_range(0, 1) == 0, random_long()));
      end
    end
    flush_writes();
    for (int i = 0; i < count; i++) begin
      for (int l = 0; l < N_LANES; l++) begin
        stage_start(l, traj[l][i]);
      end
      started = '0;
      while (started != '1) begin
        for (int l = 0; l < N_LANES; l++) begin
          if (!started[l] && !lane_staging(l) && !moving[l] && go_frame[l] < 0) begin
            go_frame[l] = (now_tick() + 4) / FRAME_CYCLES + 1;
            if (free_frame[l] > go_frame[l]) begin
              go_frame[l] = free_frame[l];
            end
            go_sel[l]  = 0;
            started[l] = 1'b1;
          end
        end
        @(posedge clk);
      end
      // the next primitive is staged once this one has started
      while (lanes_pending_go()) begin
        @(posedge clk);
      end
    end
    wait_quiet('1);
  endtask

  function automatic logic lanes_pending_go();
    for (int l = 0; l < N_LANES; l++) begin
      if (go_frame[l] >= 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Short frames: a short frame inside a trajectory, two of them in one
  // primitive, a partial last frame, a wrong endpoint with a short frame,
  // and arms whose short candidate is not taken
  task automatic run_short_cases();
    traj_start_t traj  [N_LANES];
    traj_start_t other [N_LANES];
    int          rate  [N_LANES];
    int          sel   [N_LANES];
    longint      frame;
    new_bank();
    foreach (sel[i]) sel[i] = 0;
    for (int l = 0; l < N_LANES; l++) begin
      rate[l] = $urandom_range(3, RATE_MAX);
    end
    rate[7] = 1;
    traj[0] = make_traj(
        bank_now,
        rate[0],
        '{3 * rate[0], 1, 1, 2 * rate[0], 2 * rate[0]},
        DIFF_MIXED,
        1'b1,
        random_long()
    );
    traj[1] = make_traj(bank_now, rate[1], '{1, 1, 2 * rate[1], rate[1] + 3}, DIFF_MIXED, 1'b1,
                        random_long());
    traj[2] = make_traj(bank_now, rate[2], '{2 * rate[2], rate[2] + 1, rate[2] - 2}, DIFF_MIXED,
                        1'b1, random_long());
    traj[3] = make_traj(
        bank_now,
        rate[3],
        '{2 * rate[3], 1, 1, 2 * rate[3], 1, 1, 2 * rate[3]},
        DIFF_HUGE,
        1'b1,
        random_long()
    );
    traj[4] = make_traj(bank_now, rate[4], '{2 * rate[4], 1, 1, 2 * rate[4]}, DIFF_MIXED, 1'b0,
                        random_long());
    traj[5] = make_traj(bank_now, rate[5], '{1, 1, 2 * rate[5]}, DIFF_MIXED, 1'b1, random_long());
    other[5] = make_traj(bank_now, rate[5], '{3 * rate[5], 2}, DIFF_MIXED, 1'b1, random_long());
    traj[6] = make_traj(bank_now, rate[6], '{2 * rate[6], 1, 1, rate[6]}, DIFF_MIXED, 1'b1,
                        random_long());
    other[6] =
        make_traj(bank_now, rate[6], '{rate[6], 1, 1, rate[6]}, DIFF_MIXED, 1'b1, random_long());
    traj[7] = make_traj(bank_now, 1, '{1, 1, 1, 1, 1}, DIFF_HUGE, 1'b1, random_long());
    other[7] = make_traj(bank_now, 5, '{1, 1, 10}, DIFF_MIXED, 1'b1, random_long());
    flush_writes();

    // lane 7 first stages a short candidate that is dropped unplayed
    stage_start(7, other[7]);
    for (int l = 0; l < N_LANES; l++) begin
      if (l == 5 || l == 6) begin
        stage_arm(l, traj[l], other[l]);
      end else begin
        stage_start(l, traj[l]);
      end
    end
    sel[5] = 1;
    sel[6] = 0;
    go_lanes('1, sel, frame);
    wait_quiet('1);
  endtask

  // Four wrong endpoints and four short frames in one frame while the fault
  // port is held, so that the waiting faults meet
  task automatic run_short_meet();
    traj_start_t traj  [N_LANES];
    int          sel   [N_LANES];
    int          rate;
    longint      frame;
    new_bank();
    foreach (sel[i]) sel[i] = 0;
    rate = $urandom_range(3, RATE_MAX);
    for (int l = 0; l < N_LANES; l++) begin
      if (l < N_LANES / 2) begin
        traj[l] = make_traj(bank_now, rate, '{6 * rate}, DIFF_MIXED, 1'b0, random_long());
      end else begin
        traj[l] =
            make_traj(bank_now, rate, '{6 * rate, 1, 1, 2 * rate}, DIFF_MIXED, 1'b1, random_long());
      end
    end
    flush_writes();
    for (int l = N_LANES - 1; l >= 0; l--) begin
      stage_start(l, traj[l]);
    end
    go_lanes('1, sel, frame);
    ready_low_until = (frame + 6) * FRAME_CYCLES + 12;
    wait_quiet('1);
  endtask

  // Abort at the sample point of the first short frame, and before it with
  // the short frame computed ahead
  task automatic run_short_abort(input int ahead);
    traj_start_t traj  [N_LANES];
    longint      frame;
    new_bank();
    for (int l = 0; l < N_LANES; l++) begin
      int rate;
      rate = $urandom_range(3, RATE_MAX);
      traj[l] =
          make_traj(bank_now, rate, '{8 * rate, 1, 1, 2 * rate}, DIFF_MIXED, 1'b1, random_long());
    end
    start_lanes(traj, frame);
    abort_at(frame + 8 - ahead, $urandom_range(1, 3));
    wait_cycles(2 * FRAME_CYCLES);
  endtask

  // Eight lanes that change segment in every frame for many frames. Lanes
  // 0 to 3 land on a segment end in every frame, and lanes 4 to 7 do as well
  // or, with extra steps per segment, cross inside most frames. The next
  // primitives are staged in one burst while they play, so every staging
  // meets a full load of segment reads.
  task automatic run_stall(input int rate_a, input int rate_b, input int extra_b, input int frames,
                           input int next_low, input int next_high);
    traj_start_t traj   [N_LANES];
    traj_start_t next_a [N_LANES];
    traj_start_t next_b [N_LANES];
    int          steps  [      $];
    int          sel    [N_LANES];
    int          rows_a;
    int          rows_b;
    longint      frame;
    new_bank();
    foreach (sel[i]) sel[i] = 0;
    steps.delete();
    for (int i = 0; i < frames + N_LANES; i++) steps.push_back(rate_a);
    rows_a = write_rows(bank_now, steps, DIFF_MIXED);
    steps.delete();
    for (int i = 0; i < frames + N_LANES; i++) steps.push_back(rate_b + extra_b);
    rows_b = write_rows(bank_now, steps, DIFF_MIXED);
    for (int l = 0; l < N_LANES; l++) begin
      if (l < N_LANES / 2) begin
        traj[l] = rows_traj(bank_now, rows_a + l, frames, rate_a, 1'b1, random_long());
      end else begin
        traj[l] = rows_traj(bank_now, rows_b + l, frames, rate_b, $urandom_range(0, 1) == 0,
                            random_long());
      end
    end
    // lanes 5 and 7 stage at r = 1 behind stagings at other rates
    for (int l = 0; l < N_LANES; l++) begin
      int rate;
      rate = (l == 5 || l == 7) ? 1 : $urandom_range(next_low, next_high);
      split_steps($urandom_range(2 * rate, 10 * rate), rate, 3 * rate, steps);
      next_a[l] = make_traj(bank_now, rate, steps, DIFF_MIXED, 1'b1, random_long());
      split_steps($urandom_range(2 * rate, 10 * rate), rate, 3 * rate, steps);
      next_b[l] = make_traj(bank_now, rate, steps, DIFF_MIXED, 1'b0, random_long());
      sel[l] = (l % 2 == 0) ? $urandom_range(0, 1) : 0;
    end
    start_lanes(traj, frame);
    while (now_tick() < (frame + 20) * FRAME_CYCLES + 5) begin
      @(posedge clk);
    end
    for (int l = 0; l < N_LANES; l++) begin
      if (l % 2 == 0) begin
        stage_arm(l, next_a[l], next_b[l]);
      end else begin
        stage_start(l, next_a[l]);
      end
    end
    go_lanes('1, sel, frame);
    wait_quiet('1);
  endtask

  // Eight lanes from one bank whose one-step segments follow each other from
  // the same frame on, so that every lane would take two segments a frame
  // and all of them refill in the same cycles
  task automatic run_refill(input int rate);
    traj_start_t traj  [N_LANES];
    int          steps [      $];
    longint      frame;
    new_bank();
    for (int l = 0; l < N_LANES; l++) begin
      steps.delete();
      steps.push_back(4 * rate);
      for (int i = 0; i < 30; i++) steps.push_back(1);
      steps.push_back(2 * rate);
      traj[l] = make_traj(bank_now, rate, steps, DIFF_MIXED, 1'b1, random_long());
    end
    start_lanes(traj, frame);
    wait_quiet('1);
  endtask

  // Resets in the middle of a trajectory on every lane, then plays again
  task automatic run_reset();
    traj_start_t traj  [N_LANES];
    int          steps [      $];
    longint      frame;
    new_bank();
    for (int l = 0; l < N_LANES; l++) begin
      split_steps(40, 1, 8, steps);
      traj[l] = make_traj(bank_now, 1, steps, DIFF_MIXED, 1'b0, random_long());
    end
    start_lanes(traj, frame);
    wait_cycles(10 * FRAME_CYCLES + $urandom_range(0, 15));
    reset_unit(4);
    run_random(1, 1, 1, DIFF_MIXED);
  endtask

  // Moves idle lanes with traj_set and checks that they hold
  task automatic run_set();
    wait_quiet('1);
    for (int l = 0; l < N_LANES; l++) begin
      set_value[l] = random_long();
      set_frame[l] = now_tick() / FRAME_CYCLES + 2 + l % 3;
    end
    wait_cycles(6 * FRAME_CYCLES);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  // Clears the scoreboard and holds reset for cycles. Tables keep their
  // contents, and every lane is idle at an unknown position afterwards.
  task automatic reset_unit(input int cycles);
    @(negedge clk);
    rst_n            = 1'b0;
    tbl_wr_nxt       = '0;
    stage_valid_nxt  = '0;
    stage_cand_nxt   = '0;
    stage_nxt        = '0;
    go_nxt           = '0;
    go_cand_nxt      = '0;
    set_valid_nxt    = '0;
    set_pos_nxt      = '0;
    abort_nxt        = 1'b0;
    fault_ready_nxt  = 1'b1;
    abort_rise_frame = -1;
    abort_fall_tick  = -1;
    ready_low_until  = 0;
    last_stage_tick  = -100;
    fault_was_valid  = 1'b0;
    fault_was_ready  = 1'b0;
    fault_was        = '0;
    reset_cycles     = 0;
    stage_queue.delete();
    stage_waits.delete();
    fault_waits.delete();
    write_queue.delete();
    foreach (slot_used[s]) slot_used[s] = 1'b0;
    for (int l = 0; l < N_LANES; l++) begin
      cand_valid[l] = '{1'b0, 1'b0};
      act_valid[l]  = 1'b0;
      moving[l]     = 1'b0;
      cur_pos[l]    = '0;
      cur_vel[l]    = '0;
      pos_known[l]  = 1'b0;
      want_done[l]  = 1'b0;
      free_frame[l] = 0;
      go_frame[l]   = -1;
      set_frame[l]  = -1;
      step_index[l] = 0;
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(4);
  endtask

  int rates_full;
  int offsets;

  initial begin
    rst_n        = 1'b0;
    passed       = 0;
    failed       = 0;
    prints       = 0;
    step_name    = "reset";
    trace_stage  = $test$plusargs("trace_stage");
    ready_random = 1'b1;
    bank_now     = 0;
    seg_next     = '{0, 0};
    stage_worst  = '{0, 0, 0, 0};
    reset_unit(8);

    // one step per frame, as in release 1.1
    begin_step("random at r = 1");
    run_random(3, 1, 1, DIFF_SMALL);
    run_random(2, 1, 1, DIFF_HUGE);
    begin_step("arms at r = 1");
    run_arms(1, 1, 2);
    begin_step("abort at r = 1");
    run_abort(1, 1);
    begin_step("back to back at r = 1");
    run_back_to_back(3, 1, 1);
    begin_step("eight lanes at r = 1");
    run_stall(1, 1, 1, 200, 1, 1);
    begin_step("set at r = 1");
    run_set();
    begin_step("reset while lanes move");
    run_reset();

    // every rate
    if (!$test$plusargs("r1_only")) begin
      begin_step("every rate");
      run_every_rate(DIFF_SMALL);
      run_every_rate(DIFF_HUGE);
      begin_step("random rates");
      run_random(4, 1, RATE_MAX, DIFF_MIXED);
      begin_step("arms at r > 1");
      run_arms(2, RATE_MAX, 3);
      begin_step("abort at r > 1");
      run_abort(2, RATE_MAX);
      begin_step("back to back at mixed rates");
      run_back_to_back(4, 1, RATE_MAX);
      begin_step("short segments");
      run_short_cases();
      begin_step("short and endpoint faults meeting");
      run_short_meet();
      begin_step("abort at a short frame");
      run_short_abort(0);
      begin_step("abort before a short frame");
      run_short_abort(2);
      begin_step("eight lanes at r = 64 and 13");
      run_stall(RATE_MAX, 13, 1, 300, 2, RATE_MAX);
      begin_step("eight lanes at r = 2 and 33");
      run_stall(2, 33, 1, 300, 1, RATE_MAX);
      begin_step("eight lanes at r = 5 and 40, n = r");
      run_stall(5, 40, 0, 300, 2, RATE_MAX);
      begin_step("eight lanes of one-step segments at r = 64 and 2");
      run_refill(RATE_MAX);
      run_refill(2);
      begin_step("set at the end");
      run_set();
    end
    drain();

    rates_full = 0;
    offsets = 0;
    for (int r = 1; r <= RATE_MAX; r++) begin
      if (jumps_at_rate[r] != 0) rates_full++;
      for (int j = 0; j < r; j++) begin
        if (crossings_at[r][j] != 0) offsets++;
      end
    end
    $display("tb_bcy_traj: %0d frames played, %0d positions and %0d next positions checked",
             frames_played, pos_checks, next_checks);
    $display("tb_bcy_traj: %0d rates with whole jumps, %0d of %0d segment change offsets",
             rates_full, offsets, RATE_MAX * (RATE_MAX + 1) / 2);
    $display("tb_bcy_traj: %0d starts, %0d done pulses, %0d ENDPOINT, %0d SHORT_SEGMENT",
             prims_started, done_seen, endpoint_faults, short_faults);
    $display(
        "tb_bcy_traj: %0d short frames played, %0d cut by an abort, %0d in candidates not taken",
        short_frames, aborted_shorts, unplayed_shorts);
    $display("tb_bcy_traj: %0d lanes frozen by an abort, %0d arms took the second candidate",
             aborts_moving, arms_other);
    $display("tb_bcy_traj: %0d stagings, slowest in cycles %0d at r = 1, %0d at r > 1, %0d for the",
             stages_done, stage_worst[0], stage_worst[1], stage_worst[2]);
    $display("tb_bcy_traj: second candidate of an arm at r > 1, %0d with short first segments",
             stage_worst[3]);
    if (tb_traj_errors() != 0) begin
      fail($sformatf("reference jump differs from single steps %0d times", tb_traj_errors()));
    end
    // every kind of case must have been reached
    if (done_seen == 0 || endpoint_faults == 0 || aborts_moving == 0 || arms_other == 0) begin
      fail("a basic case was never reached");
    end
    if (!$test$plusargs(
            "r1_only"
        ) && (rates_full != RATE_MAX || offsets != RATE_MAX * (RATE_MAX + 1) / 2 ||
              short_faults == 0 || aborted_shorts == 0 || unplayed_shorts == 0)) begin
      fail("a rate, crossing offset or short frame case was never reached");
    end
    if (fault_waits.size() != 0) begin
      fail($sformatf("%0d expected faults never offered", fault_waits.size()));
    end
    foreach (step_failed[name]) begin
      $display("tb_bcy_traj: %s: %0d failed, first at %s", name, step_failed[name],
               step_first[name]);
    end
    $display("tb_bcy_traj: %0d cycles of a budget of %0d", cycles_run, CYCLE_BUDGET);
    $display("tb_bcy_traj: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bcy_traj: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
