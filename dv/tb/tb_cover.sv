// ============================================================================
// tb_cover.sv : cover points of the test plan's corner cases
// ============================================================================

`timescale 1ps / 1ps

module tb_cover
  import bcy_pkg::*;
  import tb_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [63:0] i_tick,

    // Probes inside bcy_top
    input lane_state_e [N_LANES-1:0] i_lane_state,
    input lane_ctx_t   [N_LANES-1:0] i_lane_ctx,
    input loc_t        [N_LANES-1:0] i_loc,
    input pos_t        [N_LANES-1:0] i_pos,
    input pos_t        [N_LANES-1:0] i_vel,
    input logic        [N_LANES-1:0] i_go,
    input logic                      i_lane_cmd_valid,
    input logic                      i_lane_cmd_ready,
    input lane_cmd_t                 i_lane_cmd,
    input logic                      i_win_cmd_valid,
    input logic                      i_win_cmd_ready,
    input win_cmd_t                  i_win_cmd,
    input zone_cfg_t   [  N_DET-1:0] i_zone_cfg,
    input logic        [  N_DET-1:0] i_dec_valid,
    input result_t     [  N_DET-1:0] i_dec,
    input logic                      i_bank,
    input logic                      i_abort,
    input tbl_wr_t                   i_tbl_wr
);

  // ==========================================================================
  // Hit counts, printed at the end of every test
  // ==========================================================================

  typedef enum int {
    HIT_KNOT_EXACT,
    HIT_KNOT_ULP_BELOW,
    HIT_FIRST_KNOT,
    HIT_LAST_KNOT,
    HIT_REVERSAL,
    HIT_JUNCTION_SAME_FRAME,
    HIT_JUNCTION_CROSSING,
    HIT_DEADLOCK,
    HIT_GATE_CLOSE_MID_WINDOW,
    HIT_GATE_CLOSE_AT_THRESHOLD,
    HIT_SWAP_MID_TRANSPORT,
    HIT_ABORT_IN_PASS,
    HIT_STALL_WITHIN_SLACK,
    HIT_STALL_BEYOND_SLACK,
    HIT_RESET_MID_TRAFFIC,
    HIT_SAME_CYCLE_READ_WRITE,
    HIT_DMA_ERROR,
    HIT_DEPTH0_TWO_POLE,
    HIT_DEPTH1_TWO_POLE,
    HIT_DEPTH2_TWO_POLE,
    HIT_SECOND_SETTLE,
    HIT_SWAP_BETWEEN_SETTLES,
    HIT_RATE_MID,
    HIT_RATE_TOP,
    HIT_CROSSING,
    HIT_LANDING,
    HIT_SHORT_FRAME,
    HIT_SHORT_SEGMENT,
    HIT_ARM_RATE,
    HIT_SPLIT_MERGE_RATE,
    HIT_RATE_CHANGE,
    HIT_NEIGHBOR_EVALUATED,
    HIT_NEIGHBOR_LAST,
    HIT_NEIGHBOR_REST,
    HIT_NEIGHBOR_OUTSIDE,
    HIT_SLOT_FORWARD,
    HIT_SLOT_BACKWARD,
    HIT_RESTING,
    HIT_REST_BESIDE_RESTART,
    HIT_SWAP_WHILE_RESTING,
    HIT_COUNT
  } hit_e;

  longint unsigned hits[HIT_COUNT];

  initial begin
    foreach (hits[i]) begin
      hits[i] = 0;
    end
  end

  function automatic void hit(input hit_e which);
    hits[which]++;
  endfunction

  function automatic void report();
    string line;
    line = "cover:";
    for (int i = 0; i < HIT_COUNT; i++) begin
      hit_e  which;
      string name;
      which = hit_e'(i);
      name  = which.name();
      line  = {line, $sformatf(" %s=%0d", name.substr(4, name.len() - 1).tolower(), hits[i])};
    end
    $display("%s", line);
  endfunction

  function automatic bit moving(input lane_state_e state);
    return state inside {LANE_MOVE, LANE_APPROACH, LANE_PASS, LANE_EXIT, LANE_SPLIT, LANE_MERGE};
  endfunction

  function automatic bit fanout();
    return i_tick[3:0] == PHASE_W'(PH_FANOUT);
  endfunction

  // Every cover point below reads probes inside the top level, which a
  // netlist run checked at the ports only does not have
`ifndef TB_PORTS_ONLY

  // ==========================================================================
  // Locate corners
  // ==========================================================================

  covergroup cg_locate with function sample (int unsigned locate_corner);
    option.per_instance = 1;
    cp_corner: coverpoint locate_corner {
      bins inside_segment = {0};
      bins knot_exact = {1};
      bins ulp_below = {2};
      bins first_knot = {3};
      bins last_knot = {4};
      bins outside = {5};
    }
  endgroup

  cg_locate    cov_locate = new();

  pos_t        vel_prev           [N_LANES];
  lane_state_e state_prev         [N_LANES];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (vel_prev[l]) begin
        vel_prev[l]   = '0;
        state_prev[l] = LANE_IDLE;
      end
    end else if (fanout()) begin
      for (int l = 0; l < N_LANES; l++) begin
        if (i_lane_ctx[l].eval) begin
          int unsigned corner;
          int unsigned last_knot;
          last_knot = int'(i_lane_ctx[l].stride) - 1;
          if (i_loc[l].outside) begin
            corner = 5;
          end else if (i_loc[l].u == '1) begin
            corner = 2;
            hit(HIT_KNOT_ULP_BELOW);
          end else if (i_loc[l].u == '0 && i_loc[l].k == '0) begin
            corner = 3;
            hit(HIT_FIRST_KNOT);
          end else if (i_loc[l].u == '0 && int'(i_loc[l].k) == last_knot) begin
            corner = 4;
            hit(HIT_LAST_KNOT);
          end else if (i_loc[l].u == '0) begin
            corner = 1;
            hit(HIT_KNOT_EXACT);
          end else begin
            corner = 0;
          end
          cov_locate.sample(corner);
        end

        // Reversal: the step changes sign while the lane keeps moving
        if (moving(
                i_lane_state[l]
            ) && moving(
                state_prev[l]
            ) && vel_prev[l] != '0 && i_vel[l] != '0 && vel_prev[l][63] != i_vel[l][63]) begin
          hit(HIT_REVERSAL);
        end
        vel_prev[l]   = i_vel[l];
        state_prev[l] = i_lane_state[l];
      end
    end
  end

  // ==========================================================================
  // Junction requests
  // ==========================================================================

  // Junction sets of the descriptors, from the table writes
  logic   [        1:0][DESC_DEPTH-1:0][N_JUNC-1:0] desc_junctions;
  logic   [        1:0][DESC_DEPTH-1:0][       3:0] desc_kind;

  // Last approach of each lane
  logic   [N_LANES-1:0][    N_JUNC-1:0]             lane_junctions;
  longint                                           lane_request_frame[N_LANES];

  covergroup cg_junction with function sample (int unsigned junction_contention);
    option.per_instance = 1;
    cp_contention: coverpoint junction_contention {
      bins alone = {0}; bins same_frame = {1}; bins crossing = {2};
    }
  endgroup

  cg_junction cov_junction = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_tbl_wr.valid && i_tbl_wr.table_id == TBL_DESC &&
        i_tbl_wr.addr[1:0] == 2'd0) begin
      int index;
      index = int'(i_tbl_wr.addr[TBL_ADDR_W-1:2]);
      if (index < int'(DESC_DEPTH)) begin
        desc_kind[i_tbl_wr.bank][index]      = i_tbl_wr.data[3:0];
        desc_junctions[i_tbl_wr.bank][index] = i_tbl_wr.data[31:24];
      end
    end
  end

  // A lane claims the junctions of its approach from the command until its
  // exit has played; a second approach on one of them meets the claim
  lane_state_e junction_state_prev[N_LANES];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_junctions = '0;
      foreach (lane_request_frame[l]) begin
        lane_request_frame[l]  = -1;
        junction_state_prev[l] = LANE_IDLE;
      end
    end else begin
      for (int l = 0; l < N_LANES; l++) begin
        if ((junction_state_prev[l] == LANE_EXIT && i_lane_state[l] != LANE_EXIT) ||
            i_lane_state[l] == LANE_ABORT) begin
          lane_junctions[l] = '0;
        end
        junction_state_prev[l] = i_lane_state[l];
      end

      if (i_lane_cmd_valid && i_lane_cmd_ready && i_lane_cmd.op inside {LCMD_START, LCMD_ARM}) begin
        int unsigned              desc;
        int unsigned              lane;
        longint                   frame;
        logic        [N_JUNC-1:0] junctions;
        int unsigned              contention;
        desc       = int'(i_lane_cmd.desc_a);
        lane       = int'(i_lane_cmd.lane);
        frame      = longint'(i_lane_cmd.time_stamp >> 4);
        junctions  = desc_junctions[i_bank][desc];
        contention = 0;
        if (desc_kind[i_bank][desc] == KIND_APPROACH && junctions != '0) begin
          for (int other = 0; other < N_LANES; other++) begin
            if (other != lane && (lane_junctions[other] & junctions) != '0) begin
              if (lane_request_frame[other] == frame) begin
                contention = 1;
                hit(HIT_JUNCTION_SAME_FRAME);
              end else begin
                contention = 2;
                hit(HIT_JUNCTION_CROSSING);
              end
            end
          end
          lane_junctions[lane]     = junctions;
          lane_request_frame[lane] = frame;
          cov_junction.sample(contention);
        end
      end
    end
  end

  // ==========================================================================
  // Gates and decisions
  // ==========================================================================

  localparam longint GATE_HISTORY = 64;

  // Gate of the last frames per channel, indexed by frame modulo the history
  bit     gate        [N_DET] [GATE_HISTORY];
  longint window_first[N_DET];
  longint window_last [N_DET];

  covergroup cg_gate with function sample (int unsigned gate_event);
    option.per_instance = 1;
    cp_event: coverpoint gate_event {
      bins close_mid_window = {0}; bins decide_while_open = {1}; bins decide_at_close = {2};
    }
  endgroup

  cg_gate cov_gate = new();

  function automatic bit gate_open(input int ch);
    zone_cfg_t zone;
    pos_t      speed;
    zone  = i_zone_cfg[ch];
    speed = i_vel[zone.lane][63] ? -i_vel[zone.lane] : i_vel[zone.lane];
    return $signed(
        i_pos[zone.lane]
    ) >= $signed(
        zone.x_lo
    ) && $signed(
        i_pos[zone.lane]
    ) <= $signed(
        zone.x_hi
    ) && $signed(
        speed
    ) < $signed(
        zone.v_max
    );
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (window_first[ch]) begin
        window_first[ch] = -1;
        window_last[ch]  = -1;
      end
    end else begin
      longint frame;
      frame = longint'(i_tick >> 4);

      if (i_win_cmd_valid && i_win_cmd_ready) begin
        int ch;
        ch               = int'(i_win_cmd.channel);
        window_first[ch] = longint'((i_win_cmd.time_stamp + 15) >> 4);
        window_last[ch]  = window_first[ch] + longint'(i_win_cmd.length) - 1;
      end

      if (fanout()) begin
        for (int ch = 0; ch < N_DET; ch++) begin
          gate[ch][int'(frame%GATE_HISTORY)] = gate_open(ch);
          if (frame > window_first[ch] && frame <= window_last[ch] &&
              gate[ch][int'((frame-1)%GATE_HISTORY)] && !gate[ch][int'(frame%GATE_HISTORY)]) begin
            hit(HIT_GATE_CLOSE_MID_WINDOW);
            cov_gate.sample(0);
          end
        end
      end

      // A decision names the interval that ended up to 4 cycles before it
      for (int ch = 0; ch < N_DET; ch++) begin
        if (i_dec_valid[ch] && i_dec[ch].result inside {RES_BRIGHT, RES_DARK}) begin
          longint ended;
          longint interval;
          ended    = longint'(i_tick) - STROBE_TICK - 16 - longint'(i_zone_cfg[ch].gate_delay);
          interval = ended >= 0 ? ended / 16 : -1;
          if (interval >= 0 && ended - 16 * interval <= 4 &&
              frame - interval < GATE_HISTORY - 2) begin
            if (gate[ch][int'(interval%GATE_HISTORY)] && interval + 1 <= window_last[ch] &&
                !gate[ch][int'((interval+1)%GATE_HISTORY)] && interval + 1 < frame) begin
              hit(HIT_GATE_CLOSE_AT_THRESHOLD);
              cov_gate.sample(2);
            end else begin
              cov_gate.sample(1);
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Bank swap and abort
  // ==========================================================================

  logic bank_prev;
  logic abort_prev;
  logic pass_prev;
  logic any_pass;
  logic any_moving;

  always_comb begin
    any_pass   = 1'b0;
    any_moving = 1'b0;
    for (int l = 0; l < N_LANES; l++) begin
      any_pass |= i_lane_state[l] == LANE_PASS;
      any_moving |= moving(i_lane_state[l]);
    end
  end

  // Lane states may change on the edge that raises abort, so the state of
  // the cycle before counts too
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_prev  = 1'b0;
      abort_prev = 1'b0;
      pass_prev  = 1'b0;
    end else begin
      if (i_bank != bank_prev && any_moving) begin
        hit(HIT_SWAP_MID_TRANSPORT);
      end
      if (i_abort && !abort_prev && (any_pass || pass_prev)) begin
        hit(HIT_ABORT_IN_PASS);
      end
      bank_prev  = i_bank;
      abort_prev = i_abort;
      pass_prev  = any_pass;
    end
  end

  // ==========================================================================
  // Two-pole history and settle frames
  // ==========================================================================

  localparam int unsigned MID_PHASE = 8;
  localparam int BANK_HISTORY = 4;

  // Electrodes with a nonzero f2 in each bank, from the calibration writes
  logic [1:0][N_ELEC-1:0] f2_nonzero;

  always @(posedge i_clk) begin
    int   elec;
    cal_t record;
    if (!i_rst_n) begin
      f2_nonzero = '0;
    end else if (cal_write(i_tbl_wr, int'(N_ELEC), elec, record)) begin
      f2_nonzero[i_tbl_wr.bank][elec] = record.fir2 != '0;
    end
  end

  covergroup cg_depth with function sample (int unsigned depth_seen);
    option.per_instance = 1;
    cp_depth: coverpoint depth_seen {bins none = {0}; bins one = {1}; bins two = {2};}
  endgroup

  cg_depth cov_depth = new();

  // Depth of every code the model evaluates, with f2 taken from the bank
  // whose record shaped the code. The playing bank of the last frames is
  // kept for the settle frame points below, because a swap reaches the
  // bank probe only a few cycles after its sample point.
  logic    bank_of_frame     [BANK_HISTORY];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (bank_of_frame[i]) begin
        bank_of_frame[i] = 1'b0;
      end
    end else if (i_tick[3:0] == PHASE_W'(MID_PHASE)) begin
      int frame;
      frame = int'(i_tick >> 4);
      bank_of_frame[frame%BANK_HISTORY] = i_bank;
      for (int e = 0; e < int'(N_ELEC); e++) begin
        int depth;
        int bank;
        depth = bcy_model_depth(frame, e);
        bank  = bcy_model_cal_bank(frame, e);
        if (depth >= 0 && bank >= 0 && f2_nonzero[bank][e]) begin
          cov_depth.sample(32'(depth));
          hit(hit_e'(int'(HIT_DEPTH0_TWO_POLE) + depth));
        end
      end
    end
  end

  // A lane's last evaluated frame, seen at the next fan-out, is its second
  // settle frame when it followed at least two more frames at rest on the
  // same position. A swap between the two settle frames leaves the lane's
  // own bank as the fill bank in the second.
  int unsigned still     [N_LANES];
  logic        eval_prev [N_LANES];
  logic        lane_bank [N_LANES];
  pos_t        settle_pos[N_LANES];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (still[l]) begin
        still[l]      = 0;
        eval_prev[l]  = 1'b0;
        lane_bank[l]  = 1'b0;
        settle_pos[l] = '0;
      end
    end else if (fanout()) begin
      int frame;
      frame = int'(i_tick >> 4);
      for (int l = 0; l < N_LANES; l++) begin
        if (eval_prev[l] && !i_lane_ctx[l].eval && !i_abort && still[l] >= 3 && frame >= 2) begin
          hit(HIT_SECOND_SETTLE);
          if (lane_bank[l] != bank_of_frame[(frame-1)%BANK_HISTORY] &&
              lane_bank[l] == bank_of_frame[(frame-2)%BANK_HISTORY]) begin
            hit(HIT_SWAP_BETWEEN_SETTLES);
          end
        end
        if (i_lane_ctx[l].eval && i_vel[l] == '0) begin
          still[l] = eval_prev[l] && still[l] > 0 && i_pos[l] == settle_pos[l] ? still[l] + 1 : 1;
        end else begin
          still[l] = 0;
        end
        eval_prev[l]  = i_lane_ctx[l].eval;
        lane_bank[l]  = i_lane_ctx[l].bank;
        settle_pos[l] = i_pos[l];
      end
    end
  end

`endif

  // ==========================================================================
  // Results and faults, sampled as they are popped
  // ==========================================================================

  covergroup cg_record with function sample (int unsigned record_kind, int unsigned record_code);
    option.per_instance = 1;
    cp_result: coverpoint record_code iff (record_kind == 0) {
      bins bright = {RES_BRIGHT};
      bins dark = {RES_DARK};
      bins undecided = {RES_UNDECIDED};
      bins timeout = {RES_TIMEOUT};
      bins aborted = {RES_ABORTED};
    }
    cp_fault: coverpoint record_code iff (record_kind == 1) {bins codes[] = {[1 : 19]};}
  endgroup

  cg_record cov_record = new();

  function automatic void sample_result(input int unsigned result);
    cov_record.sample(0, result);
  endfunction

  function automatic void sample_fault(input int unsigned code);
    cov_record.sample(1, code);
    if (code == 32'(FLT_DEADLOCK)) begin
      hit(HIT_DEADLOCK);
    end
    if (code == 32'(FLT_DMA_ERROR)) begin
      hit(HIT_DMA_ERROR);
    end
    if (code == 32'(FLT_SHORT_SEGMENT)) begin
      hit(HIT_SHORT_SEGMENT);
    end
  endfunction

  // ==========================================================================
  // Frame kinds of the planned starts above one step a frame
  // ==========================================================================

  // The frames themselves are compared with the model, so a plan that
  // holds a kind of frame covers it once the run passes
  function automatic void plan_frames(input int crossings, input int landings,
                                      input int short_frames);
    hits[HIT_CROSSING]    += 64'(crossings);
    hits[HIT_LANDING]     += 64'(landings);
    hits[HIT_SHORT_FRAME] += 64'(short_frames);
  endfunction

`ifndef TB_PORTS_ONLY

  // ==========================================================================
  // Playback rates of lane commands
  // ==========================================================================

  covergroup cg_rate with function sample (int unsigned rate, int unsigned kind);
    option.per_instance = 1;
    cp_rate: coverpoint rate {bins one = {1}; bins mid = {[2 : 63]}; bins top = {64};}
    cp_kind: coverpoint kind {bins start = {0}; bins arm = {1}; bins split_merge = {2};}
    x_rate_kind: cross cp_rate, cp_kind;
  endgroup

  cg_rate cov_rate = new();

  int unsigned last_rate[N_LANES];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (last_rate[l]) begin
        last_rate[l] = 0;
      end
    end else if (i_lane_cmd_valid && i_lane_cmd_ready && i_lane_cmd.op != LCMD_RELEASE) begin
      int unsigned rate;
      int unsigned kind;
      int unsigned lane;
      rate = int'(i_lane_cmd.rate) + 1;
      lane = int'(i_lane_cmd.lane);
      kind = (i_lane_cmd.op == LCMD_ARM) ? 1 : (i_lane_cmd.op == LCMD_START) ? 0 : 2;
      cov_rate.sample(rate, kind);
      if (rate > 1 && rate < RATE_MAX) begin
        hit(HIT_RATE_MID);
      end
      if (rate == RATE_MAX) begin
        hit(HIT_RATE_TOP);
      end
      if (rate > 1 && kind == 1) begin
        hit(HIT_ARM_RATE);
      end
      if (rate > 1 && kind == 2) begin
        hit(HIT_SPLIT_MERGE_RATE);
      end
      if (last_rate[lane] != 0 && last_rate[lane] != rate) begin
        hit(HIT_RATE_CHANGE);
      end
      last_rate[lane] = rate;
    end
  end

  // ==========================================================================
  // Lanes in motion
  // ==========================================================================

  covergroup cg_lanes with function sample (int unsigned moving_lanes);
    option.per_instance = 1;
    cp_moving: coverpoint moving_lanes {
      bins none = {0}; bins one = {1}; bins some = {[2 : 7]}; bins all = {8};
    }
  endgroup

  cg_lanes cov_lanes = new();

  always @(posedge i_clk) begin
    if (i_rst_n && fanout()) begin
      int unsigned count;
      count = 0;
      for (int l = 0; l < N_LANES; l++) begin
        if (moving(i_lane_state[l])) begin
          count++;
        end
      end
      cov_lanes.sample(count);
    end
  end

  // ==========================================================================
  // Crosstalk terms
  // ==========================================================================

  // Terms of every electrode that the model post-processes, classed by the
  // neighbor value they read and by their offset. A neighbor's history is
  // taken as empty from reset and from an abort until it is next evaluated
  // or rests. A rest value read by an evaluated electrode after an abort or
  // a second reset is one read beside a restarted lane.
  localparam int NEIGHBOR_EVALUATED = 0;
  localparam int NEIGHBOR_LAST = 1;
  localparam int NEIGHBOR_REST = 2;
  localparam int NEIGHBOR_OUTSIDE = 3;
  localparam int SLOT_SAME = 0;
  localparam int SLOT_FORWARD = 1;
  localparam int SLOT_BACKWARD = 2;

  covergroup cg_couple with function sample (int unsigned neighbor_kind, int offset,
                                             int unsigned slot_step);
    option.per_instance = 1;
    cp_kind: coverpoint neighbor_kind {
      bins evaluated = {NEIGHBOR_EVALUATED};
      bins last = {NEIGHBOR_LAST};
      bins rest = {NEIGHBOR_REST};
      bins outside = {NEIGHBOR_OUTSIDE};
    }
    cp_offset: coverpoint offset {
      bins one = {-1, 1};
      bins near = {[-11 : -2], [2 : 11]};
      bins twelve = {-12, 12};
      bins far = {[-16 : -13], [13 : 16]};
    }
    cp_slot: coverpoint slot_step {
      bins same = {SLOT_SAME}; bins forward = {SLOT_FORWARD}; bins backward = {SLOT_BACKWARD};
    }
  endgroup

  cg_couple cov_couple = new();

  bit          has_history [N_ELEC];
  bit          rested_prev [N_ELEC];
  int          rest_bank   [N_ELEC];
  int unsigned resets;
  bit          in_reset;
  bit          aborted;

  initial begin
    resets   = 0;
    in_reset = 1'b0;
    aborted  = 1'b0;
  end

  function automatic bit post_processed(input int frame, input int e);
    return bcy_model_evaluated(frame, e) != 0 || bcy_model_rested(frame, e) != 0;
  endfunction

  function automatic void sample_terms(input int frame, input int e, input bit evaluated);
    for (int t = 0; t < int'(N_TERMS); t++) begin
      int          offset;
      int          coef;
      int          neighbor;
      int unsigned kind;
      int unsigned slot_step;
      void'(bcy_model_term(frame, e, t, offset, coef));
      if (coef == 0) begin
        continue;
      end
      neighbor = e + offset;
      if (neighbor < 0 || neighbor >= int'(N_ELEC)) begin
        kind = NEIGHBOR_OUTSIDE;
        hit(HIT_NEIGHBOR_OUTSIDE);
      end else if (bcy_model_evaluated(frame, neighbor) != 0) begin
        kind = NEIGHBOR_EVALUATED;
        hit(HIT_NEIGHBOR_EVALUATED);
      end else if (has_history[neighbor]) begin
        kind = NEIGHBOR_LAST;
        hit(HIT_NEIGHBOR_LAST);
      end else begin
        kind = NEIGHBOR_REST;
        hit(HIT_NEIGHBOR_REST);
        if (evaluated && (resets > 1 || aborted)) begin
          hit(HIT_REST_BESIDE_RESTART);
        end
      end
      slot_step = SLOT_SAME;
      if (kind != NEIGHBOR_OUTSIDE && neighbor / int'(N_PIPES) > e / int'(N_PIPES)) begin
        slot_step = SLOT_FORWARD;
        hit(HIT_SLOT_FORWARD);
      end else if (kind != NEIGHBOR_OUTSIDE && neighbor / int'(N_PIPES) < e / int'(N_PIPES)) begin
        slot_step = SLOT_BACKWARD;
        hit(HIT_SLOT_BACKWARD);
      end
      cov_couple.sample(kind, offset, slot_step);
    end
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (has_history[e]) begin
        has_history[e] = 1'b0;
        rested_prev[e] = 1'b0;
        rest_bank[e]   = -1;
      end
      in_reset = 1'b1;
    end else if (in_reset) begin
      resets++;
      in_reset = 1'b0;
    end else if (i_abort) begin
      foreach (has_history[e]) begin
        has_history[e] = 1'b0;
      end
      aborted = 1'b1;
    end else if (i_tick[3:0] == PHASE_W'(MID_PHASE) && int'(i_tick >> 4) < bcy_model_frames()) begin
      int frame;
      frame = int'(i_tick >> 4);
      for (int e = 0; e < int'(N_ELEC); e++) begin
        bit evaluated;
        bit rested;
        evaluated = bcy_model_evaluated(frame, e) != 0;
        rested    = bcy_model_rested(frame, e) != 0;
        if (evaluated || rested) begin
          sample_terms(frame, e, evaluated);
        end
        if (rested) begin
          int bank;
          hit(HIT_RESTING);
          bank = bcy_model_cal_bank(frame, e);
          if (bank < 0) begin
            bank = int'(bank_of_frame[frame%BANK_HISTORY]);
          end
          if (rested_prev[e] && rest_bank[e] >= 0 && bank != rest_bank[e]) begin
            hit(HIT_SWAP_WHILE_RESTING);
          end
          rest_bank[e] = bank;
        end
        rested_prev[e] = rested;
      end

      // Histories after this frame's post-processing
      for (int e = 0; e < int'(N_ELEC); e++) begin
        if (post_processed(frame, e)) begin
          has_history[e] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS

  // ==========================================================================
  // Cover properties
  // ==========================================================================

  // Reset history
  // Look-back points are held off until the reset has been sampled high on
  // two edges in a row, because their past values otherwise come from before
  // or inside the reset. disable iff sees the reset released on its last
  // edge, so the sampled i_rst_n is checked as well.
  logic rst_n_q;

  always_ff @(posedge i_clk) begin
    rst_n_q <= i_rst_n;
  end

  c_swap_mid_transport :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && rst_n_q && $changed(
      i_bank
  ) && any_moving);

  c_swap_in_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && rst_n_q && $changed(
      i_bank
  ) && i_abort);

  c_abort_in_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && rst_n_q && $rose(
      i_abort
  ) && (any_pass || $past(
      any_pass
  )));

  c_all_lanes_go :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_go == '1);

  c_two_decisions :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(i_dec_valid) > 1);

`endif

`endif

endmodule
