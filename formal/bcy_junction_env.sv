// ============================================================================
// bcy_junction_env.sv : arbiter and owner maps under free lanes
// ============================================================================

module bcy_junction_env
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned NUM_ELEC  = 8,
    parameter int unsigned NUM_JUNC  = 2
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_abort,
    input logic                          i_abort_clear,
    input logic      [ACQ_TIMEOUT_W-1:0] i_acquire_timeout,
    input lane_req_t [    NUM_LANES-1:0] i_req,
    input lane_act_t [    NUM_LANES-1:0] i_act,
    input logic      [    NUM_LANES-1:0] i_timeout_take,
    input logic      [    NUM_LANES-1:0] i_withdraw,
    input logic                          i_deadlock_take
);

  typedef logic [NUM_LANES-1:0][NUM_LANES-1:0] rel_t;

  // ==========================================================================
  // Frame phase
  // ==========================================================================

  logic [PHASE_W-1:0] phase_r;
  logic               sample;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  assign sample = (phase_r == PHASE_W'(PH_SAMPLE));

  // ==========================================================================
  // Units
  // ==========================================================================

  logic      [NUM_LANES-1:0] grant;
  logic      [NUM_LANES-1:0] drop;
  owner_t    [ NUM_ELEC-1:0] gmap;
  owner_t    [ NUM_JUNC-1:0] gjmap;
  owner_t    [ NUM_ELEC-1:0] owner;
  owner_t    [ NUM_JUNC-1:0] jowner;
  owner_t    [ NUM_ELEC-1:0] view;
  owner_t    [ NUM_JUNC-1:0] jview;
  lane_req_t [NUM_LANES-1:0] req;
  lane_act_t [NUM_LANES-1:0] act;
  logic      [NUM_LANES-1:0] land_r;
  logic      [NUM_LANES-1:0] timeout_pend;
  logic                      deadlock_pend;
  logic      [NUM_LANES-1:0] deadlock_mask;

  // A survivor lands its donor's entries at the boundary after its grant
  always_comb begin
    req = i_req;
    act = i_act;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      act[l].land        = land_r[l];
      act[l].donor_valid = i_req[l].donor_valid;
      act[l].donor       = i_req[l].donor;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_abort_clear || sample) begin
      land_r <= '0;
    end else begin
      land_r <= land_r | grant;
    end
  end

  bcy_junction_arbiter #(
      .NUM_LANES(NUM_LANES),
      .NUM_ELEC (NUM_ELEC),
      .NUM_JUNC (NUM_JUNC)
  ) u_arbiter (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_phase          (phase_r),
      .i_sample         (sample),
      .i_abort          (i_abort),
      .i_abort_clear    (i_abort_clear),
      .i_acquire_timeout(i_acquire_timeout),
      .i_req            (req),
      .i_view           (view),
      .i_jview          (jview),
      .o_grant          (grant),
      .o_drop           (drop),
      .o_gmap           (gmap),
      .o_gjmap          (gjmap),
      .o_timeout_pend   (timeout_pend),
      .i_timeout_take   (i_timeout_take),
      .o_timeout_drops  (),
      .i_withdraw       (i_withdraw),
      .o_deadlock_pend  (deadlock_pend),
      .o_deadlock_mask  (deadlock_mask),
      .i_deadlock_take  (i_deadlock_take)
  );

  bcy_junction_owner #(
      .NUM_LANES(NUM_LANES),
      .NUM_ELEC (NUM_ELEC),
      .NUM_JUNC (NUM_JUNC)
  ) u_owner (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_phase      (phase_r),
      .i_sample     (sample),
      .i_abort_clear(i_abort_clear),
      .i_act        (act),
      .i_gmap       (gmap),
      .i_gjmap      (gjmap),
      .o_owner      (owner),
      .o_jowner     (jowner),
      .o_view       (view),
      .o_jview      (jview)
  );

  bcy_junction_props #(
      .NUM_LANES(NUM_LANES),
      .NUM_ELEC (NUM_ELEC),
      .NUM_JUNC (NUM_JUNC)
  ) u_props (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_phase          (phase_r),
      .i_sample         (sample),
      .i_abort          (i_abort),
      .i_abort_clear    (i_abort_clear),
      .i_req            (req),
      .i_act            (act),
      .i_view           (view),
      .i_jview          (jview),
      .i_grant          (grant),
      .i_owner          (owner),
      .i_jowner         (jowner),
      .i_drop           (drop),
      .i_timeout_pend   (timeout_pend),
      .i_withdraw       (i_withdraw),
      .i_acquire_timeout(i_acquire_timeout),
      .i_deadlock_pend  (deadlock_pend),
      .i_deadlock_mask  (deadlock_mask),
      .i_ctx            ('0)
  );

  // ==========================================================================
  // Lane and abort protocol
  // ==========================================================================

  logic                      init_r = 1'b1;
  logic                      rst_prev_r;
  logic                      sample_prev_r;
  logic                      abort_prev_r;
  logic                      clear_prev_r;
  lane_req_t [NUM_LANES-1:0] req_prev_r;
  lane_act_t [NUM_LANES-1:0] act_prev_r;
  logic      [NUM_LANES-1:0] grant_prev_r;
  logic      [NUM_LANES-1:0] drop_prev_r;
  logic      [NUM_LANES-1:0] ended_r;
  logic      [NUM_LANES-1:0] retag_r;

  always_ff @(posedge i_clk) begin
    init_r        <= 1'b0;
    rst_prev_r    <= i_rst_n;
    sample_prev_r <= sample;
    abort_prev_r  <= i_abort;
    clear_prev_r  <= i_abort_clear;
    req_prev_r    <= i_req;
    act_prev_r    <= i_act;
    grant_prev_r  <= grant;
    drop_prev_r   <= drop;
  end

  // ended_r: the lane's last request has left, so a request with its tag
  // never comes back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (i_req[l].valid) begin
          ended_r[l] <= 1'b0;
        end else if (req_prev_r[l].valid) begin
          ended_r[l] <= 1'b1;
        end
      end
    end
  end

  // quiet: the lane offered no request in the last two cycles
  logic [NUM_LANES-1:0] valid_prev2_r;
  logic [NUM_LANES-1:0] quiet;

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      valid_prev2_r[l] <= req_prev_r[l].valid;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      quiet[l] = !req_prev_r[l].valid && !valid_prev2_r[l];
    end
  end

  // retag_r: the lane has offered a new request since the last snapshot.
  // Staging a command takes longer than a frame, so there is at most one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (phase_r == PHASE_W'(PH_SNAP))) begin
      retag_r <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (i_req[l].tag != req_prev_r[l].tag) begin
          retag_r[l] <= 1'b1;
        end
      end
    end
  end

  logic                 lanes_ok;
  logic [NUM_LANES-1:0] named_donor;
  logic [NUM_LANES-1:0] split_partner;

  always_comb begin
    lanes_ok      = 1'b1;
    named_donor   = '0;
    split_partner = '0;

    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      // Fields of one request hold while its tag does
      if (rst_prev_r && (i_req[l].tag == req_prev_r[l].tag)
          && ((i_req[l].win0 != req_prev_r[l].win0) || (i_req[l].two != req_prev_r[l].two)
              || (i_req[l].win1 != req_prev_r[l].win1) || (i_req[l].junc != req_prev_r[l].junc)
              || (i_req[l].donor_valid != req_prev_r[l].donor_valid)
              || (i_req[l].donor != req_prev_r[l].donor))) begin
        lanes_ok = 1'b0;
      end

      // A request that has left comes back only as a new one
      if (i_req[l].valid && !req_prev_r[l].valid && ended_r[l]
          && (i_req[l].tag == req_prev_r[l].tag)) begin
        lanes_ok = 1'b0;
      end

      // A request that left since the snapshot does not come back in the
      // same frame under its old tag
      if (u_props.frame_r && u_props.snap_r[l].valid && !u_props.waiting_r[l]
          && !u_props.granted_r[l] && i_req[l].valid && (i_req[l].tag == u_props.snap_r[l].tag)) begin
        lanes_ok = 1'b0;
      end

      // A new command is staged only after two quiet cycles, and a granted
      // lane keeps its command at least up to the boundary
      if ((land_r[l] || retag_r[l] || !quiet[l]) && (i_req[l].tag != req_prev_r[l].tag)) begin
        lanes_ok = 1'b0;
      end

      // A granted or dropped request leaves, and none is offered in an abort
      if (i_req[l].valid && (i_abort || (rst_prev_r && (grant_prev_r[l] || drop_prev_r[l])))) begin
        lanes_ok = 1'b0;
      end

      // Eligibility and the last settle frame's actions change only at a
      // boundary, or when the lanes drop their primitives in the first cycle
      // of an abort
      if (rst_prev_r && !sample_prev_r && !clear_prev_r
          && !(abort_prev_r && (phase_r == PHASE_W'(PH_SNAP)))
          && ((i_req[l].eligible != req_prev_r[l].eligible)
              || (i_act[l].settle != act_prev_r[l].settle)
              || (i_act[l].split != act_prev_r[l].split)
              || (i_act[l].exit != act_prev_r[l].exit)
              || (i_act[l].part != act_prev_r[l].part)
              || (i_act[l].partner != act_prev_r[l].partner))) begin
        lanes_ok = 1'b0;
      end

      // Starts happen at the sample point, never in an abort. A release is
      // shown from the cycle before the sample point through it, and never
      // by a lane granted in the frame
      if (i_act[l].go && (!sample || i_abort)) begin
        lanes_ok = 1'b0;
      end
      if (i_act[l].drop_all && (!(sample || (phase_r == PHASE_W'(PH_PRE))) || i_abort || land_r[l]
                                || (sample && !act_prev_r[l].drop_all))) begin
        lanes_ok = 1'b0;
      end
      if (sample && act_prev_r[l].drop_all && !i_act[l].drop_all && !i_abort) begin
        lanes_ok = 1'b0;
      end

      if (i_req[l].donor_valid && (i_req[l].donor == LANE_W'(l))) begin
        lanes_ok = 1'b0;
      end

      // Lane numbers and junctions stay within the proof's sizes
      if ((32'(i_req[l].donor) >= NUM_LANES) || (32'(i_act[l].partner) >= NUM_LANES)
          || ((i_req[l].junc >> NUM_JUNC) != '0) || ((i_act[l].go_jdrop >> NUM_JUNC) != '0)) begin
        lanes_ok = 1'b0;
      end

      if (i_req[l].donor_valid && (i_req[l].valid || land_r[l])) begin
        if (named_donor[i_req[l].donor]) begin
          lanes_ok = 1'b0;
        end
        named_donor[i_req[l].donor] = 1'b1;
      end
      if (i_act[l].settle && i_act[l].split) begin
        split_partner[i_act[l].partner] = 1'b1;
      end
    end

    // A donor rests with nothing staged, and a split partner is reserved
    if ((named_donor & split_partner) != '0) begin
      lanes_ok = 1'b0;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if ((named_donor[l] || split_partner[l])
          && (i_req[l].valid || land_r[l] || i_act[l].go || i_act[l].drop_all
              || i_act[l].settle)) begin
        lanes_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      m_lanes : assume (lanes_ok);
      // Lane control takes only a waiting timeout
      m_timeout_take : assume ((i_timeout_take & ~timeout_pend) == '0);
    end
  end

  // The abort rises at the end of a sample-point cycle, and the clear pulse
  // comes in the first cycle after it
  always_comb begin
    if (i_rst_n && !rst_prev_r) begin
      m_abort_idle : assume (!i_abort && !i_abort_clear);
    end
    if (i_rst_n && rst_prev_r) begin
      m_abort_rise : assume (!(i_abort && !abort_prev_r) || sample_prev_r);
      m_abort_fall : assume (!(!i_abort && abort_prev_r) || i_abort_clear);
      m_abort_clear : assume (!i_abort_clear || (abort_prev_r && !i_abort));
    end
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================

  // Each arbiter stage is tied to what the checker computes from its own
  // snapshot, so that the induction needs only a few steps
  function automatic rel_t close_step(rel_t rel);
    rel_t next;
    next = rel;
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      for (int unsigned b = 0; b < NUM_LANES; b++) begin
        for (int unsigned m = 0; m < NUM_LANES; m++) begin
          next[a][b] = next[a][b] || (rel[a][m] && rel[m][b]);
        end
      end
    end
    return next;
  endfunction

  logic               in_frame;
  logic [PHASE_W-1:0] stage_phase;
  logic               after_mask;
  logic               after_hold;
  logic               after_reach2;
  logic               after_reach4;
  logic               after_reach;
  logic               after_wait;
  logic               after_cand;
  logic               after_free;
  logic               after_grant;
  logic               age_agrees;
  logic               stage_bits_ok;
  logic               snapshot_ok;
  logic               relations_ok;
  logic               grants_ok;
  logic               maps_agree;

  assign in_frame     = u_props.frame_r;
  assign stage_phase  = phase_r - PHASE_W'(PH_SNAP + 1);
  assign after_mask   = in_frame && ((phase_r >= 4) || (phase_r == 0));
  assign after_hold   = in_frame && ((phase_r >= 5) || (phase_r == 0));
  assign after_reach2 = in_frame && ((phase_r >= 6) || (phase_r == 0));
  assign after_reach4 = in_frame && ((phase_r >= 7) || (phase_r == 0));
  assign after_reach  = in_frame && ((phase_r >= 8) || (phase_r == 0));
  assign after_wait   = in_frame && ((phase_r >= 9) || (phase_r == 0));
  assign after_cand   = in_frame && ((phase_r >= 10) || (phase_r == 0));
  assign after_free   = in_frame && ((phase_r >= 11) || (phase_r == 0));
  assign after_grant  = in_frame && ((phase_r >= 12) || (phase_r == 0));

  // The arbiter's age relation agrees with the checker's
  always_comb begin
    age_agrees = (u_arbiter.queued_r == u_props.queued_r)
              && (u_arbiter.queued_tag_r == u_props.queued_tag_r);
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      for (int unsigned b = 0; b < NUM_LANES; b++) begin
        if (u_props.queued_r[a] && u_props.queued_r[b]
            && (u_arbiter.older_r[a][b] != u_props.older_r[a][b])) begin
          age_agrees = 1'b0;
        end
        // Waiting requests are in one strict order
        if ((a != b) && u_props.queued_r[a] && u_props.queued_r[b]
            && (u_props.older_r[a][b] == u_props.older_r[b][a])) begin
          age_agrees = 1'b0;
        end
        for (int unsigned c = 0; c < NUM_LANES; c++) begin
          if (u_props.queued_r[a] && u_props.queued_r[b] && u_props.queued_r[c]
              && u_props.older_r[a][b] && u_props.older_r[b][c] && !u_props.older_r[a][c]) begin
            age_agrees = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    stage_bits_ok = !((i_abort || i_abort_clear) && in_frame);
    snapshot_ok   = 1'b1;
    relations_ok  = 1'b1;
    grants_ok     = 1'b1;
    for (int unsigned k = 0; k < 10; k++) begin
      if (u_arbiter.stage_r[k] != (in_frame && (phase_r >= 3) && (stage_phase == PHASE_W'(k))))
      begin
        stage_bits_ok = 1'b0;
      end
    end
    if (in_frame) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if ((u_arbiter.req_r[l].valid != u_props.snap_r[l].valid)
            || (u_arbiter.req_r[l].tag != u_props.snap_r[l].tag)
            || (u_arbiter.req_r[l].eligible != u_props.snap_r[l].eligible)
            || (u_arbiter.req_r[l].win0 != u_props.snap_r[l].win0)
            || (u_arbiter.req_r[l].two != u_props.snap_r[l].two)
            || (u_arbiter.req_r[l].win1 != u_props.snap_r[l].win1)
            || (u_arbiter.req_r[l].junc != u_props.snap_r[l].junc)
            || (u_arbiter.req_r[l].donor_valid != u_props.snap_r[l].donor_valid)
            || (u_arbiter.req_r[l].donor != u_props.snap_r[l].donor)
            || (u_props.queued_r[l] != u_props.snap_r[l].valid)
            || (u_props.queued_r[l] && (u_props.queued_tag_r[l] != u_props.snap_r[l].tag))
            || (u_props.granted_r[l] && (req[l].tag != u_props.snap_r[l].tag))
            || (!retag_r[l] && (i_req[l].tag == req_prev_r[l].tag)
                && (req[l].tag != u_props.snap_r[l].tag))
            || ((req[l].tag == u_props.snap_r[l].tag)
                && ((req[l].win0 != u_props.snap_r[l].win0)
                    || (req[l].two != u_props.snap_r[l].two)
                    || (req[l].win1 != u_props.snap_r[l].win1)
                    || (req[l].junc != u_props.snap_r[l].junc)
                    || (req[l].donor_valid != u_props.snap_r[l].donor_valid)
                    || (req[l].donor != u_props.snap_r[l].donor)))) begin
          snapshot_ok = 1'b0;
        end
      end
      if ((u_arbiter.view_r != view) || (u_arbiter.jview_r != jview)) begin
        snapshot_ok = 1'b0;
      end
      if (land_r != u_props.granted_r) begin
        snapshot_ok = 1'b0;
      end
    end else if (land_r != '0) begin
      snapshot_ok = 1'b0;
    end
    if (after_mask && ((u_arbiter.mask_r != u_props.want) || (u_arbiter.jmask_r != u_props.jwant)))
    begin
      relations_ok = 1'b0;
    end
    if (after_hold && ((u_arbiter.hold_r != u_props.hold) || (u_arbiter.share_r != u_props.share)))
    begin
      relations_ok = 1'b0;
    end
    if (after_reach2 && (u_arbiter.reach2_r != close_step(u_props.hold))) begin
      relations_ok = 1'b0;
    end
    if (after_reach4 && (u_arbiter.reach4_r != close_step(close_step(u_props.hold)))) begin
      relations_ok = 1'b0;
    end
    if (after_reach && (u_arbiter.reach_r != u_props.reach)) begin
      relations_ok = 1'b0;
    end
    if (after_cand && (u_arbiter.wait2_r != close_step(u_props.waitfor))) begin
      relations_ok = 1'b0;
    end
    if (after_free && (u_arbiter.wait4_r != close_step(close_step(u_props.waitfor)))) begin
      relations_ok = 1'b0;
    end
    if (after_grant && (u_arbiter.wait8_r != u_props.wait_close)) begin
      relations_ok = 1'b0;
    end
    if ((u_arbiter.count_r != u_props.wait_count_r)
        || (u_arbiter.cycle_seen_r != u_props.cycle_seen_r)) begin
      relations_ok = 1'b0;
    end
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      for (int unsigned b = 0; b < NUM_LANES; b++) begin
        if (after_wait && (u_arbiter.waitfor_r[a][b] != (u_props.hold[a][b]
            || (u_arbiter.older_r[a][b] && u_props.share[a][b] && !u_props.reach[b][a])))) begin
          relations_ok = 1'b0;
        end
      end
      if (after_cand && (u_arbiter.cand_r[a] != (u_props.snap_r[a].valid
          && u_props.snap_r[a].eligible && (u_arbiter.waitfor_r[a] == '0)))) begin
        relations_ok = 1'b0;
      end
    end
    if (after_free && (((u_arbiter.grant_r & ~u_arbiter.cand_r) != '0)
                       || ((u_arbiter.grant_r & ~u_props.waiting_r) != '0)
                        || ((u_arbiter.cand_r & u_props.waiting_r & ~u_arbiter.grant_r) != '0)))
    begin
      grants_ok = 1'b0;
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (in_frame && u_props.snap_r[l].valid && u_props.waiting_r[l] && !u_props.granted_r[l]
          && !(req_prev_r[l].valid && (req_prev_r[l].tag == u_props.snap_r[l].tag))) begin
        grants_ok = 1'b0;
      end
    end
    if (!in_frame && (phase_r != PHASE_W'(PH_FANOUT)) && (phase_r != PHASE_W'(PH_SNAP))
        && (u_props.granted_r != '0)) begin
      grants_ok = 1'b0;
    end
    if (in_frame && !after_grant && (u_props.granted_r != '0)) begin
      grants_ok = 1'b0;
    end
    if (after_grant && (u_props.granted_r != u_arbiter.grant_r)) begin
      grants_ok = 1'b0;
    end
  end

  // The grant map holds exactly the claims of the granted lanes, and the map
  // formed for the boundary takes entries only from it
  always_comb begin
    maps_agree = 1'b1;
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      automatic logic claimed = 1'b0;
      for (int unsigned g = 0; g < NUM_LANES; g++) begin
        if (after_grant && u_arbiter.grant_r[g] && u_props.claim[g][e]) begin
          claimed = 1'b1;
          if (!(gmap[e].valid && (gmap[e].lane == LANE_W'(g)))) begin
            maps_agree = 1'b0;
          end
        end
      end
      if (gmap[e].valid && !claimed) begin
        maps_agree = 1'b0;
      end
      if ((phase_r == PHASE_W'(PH_SAMPLE)) && u_owner.pre_r[e].valid
          && !(gmap[e].valid ? (u_owner.pre_r[e] == gmap[e]) : (u_owner.pre_r[e] == view[e]))) begin
        maps_agree = 1'b0;
      end
    end
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      automatic logic claimed = 1'b0;
      for (int unsigned g = 0; g < NUM_LANES; g++) begin
        if (after_grant && u_arbiter.grant_r[g] && u_props.jclaim[g][k]) begin
          claimed = 1'b1;
          if (!(gjmap[k].valid && (gjmap[k].lane == LANE_W'(g)))) begin
            maps_agree = 1'b0;
          end
        end
      end
      if (gjmap[k].valid && !claimed) begin
        maps_agree = 1'b0;
      end
      if ((phase_r == PHASE_W'(PH_SAMPLE)) && u_owner.jpre_r[k].valid
          && !(gjmap[k].valid ? (u_owner.jpre_r[k] == gjmap[k]) : (u_owner.jpre_r[k] == jview[k])))
      begin
        maps_agree = 1'b0;
      end
    end
  end

  // Every lane number held in a map or a captured request names a lane of
  // the proof, and captured junction sets use only its junctions
  logic ranges_ok;

  always_comb begin
    ranges_ok = 1'b1;
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      if ((u_owner.owner_r[e].valid && (32'(u_owner.owner_r[e].lane) >= NUM_LANES))
          || (u_owner.pre_r[e].valid && (32'(u_owner.pre_r[e].lane) >= NUM_LANES))
          || (in_frame && u_arbiter.view_r[e].valid
              && (32'(u_arbiter.view_r[e].lane) >= NUM_LANES))
          || (gmap[e].valid && (32'(gmap[e].lane) >= NUM_LANES))) begin
        ranges_ok = 1'b0;
      end
    end
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      if ((u_owner.jowner_r[k].valid && (32'(u_owner.jowner_r[k].lane) >= NUM_LANES))
          || (u_owner.jpre_r[k].valid && (32'(u_owner.jpre_r[k].lane) >= NUM_LANES))
          || (in_frame && u_arbiter.jview_r[k].valid
              && (32'(u_arbiter.jview_r[k].lane) >= NUM_LANES))
          || (gjmap[k].valid && (32'(gjmap[k].lane) >= NUM_LANES))) begin
        ranges_ok = 1'b0;
      end
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      if (in_frame && ((32'(u_arbiter.req_r[l].donor) >= NUM_LANES)
                       || ((u_arbiter.req_r[l].junc >> NUM_JUNC) != '0))) begin
        ranges_ok = 1'b0;
      end
    end
  end

  h_ranges :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ranges_ok);

  h_age_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) age_agrees);

  h_stage_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_bits_ok);

  h_snapshot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snapshot_ok);

  h_relations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) relations_ok);

  h_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grants_ok);

  h_maps_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maps_agree);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Each property's trigger is reached from reset
  logic [NUM_LANES-1:0] merge_lands;
  logic [NUM_LANES-1:0] part_moves;
  logic [NUM_LANES-1:0] releases;
  logic                 convoy_grant;

  always_comb begin
    merge_lands  = '0;
    part_moves   = '0;
    releases     = '0;
    convoy_grant = 1'b0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned e = 0; e < NUM_ELEC; e++) begin
        if (sample && act[l].land && act[l].donor_valid && owner[e].valid
            && (owner[e].lane == act[l].donor)) begin
          merge_lands[l] = 1'b1;
        end
        if (sample && act[l].settle && act[l].split && owner[e].valid
            && (owner[e].lane == LANE_W'(l)) && in_span(
                act[l].part, ELEC_W'(e)
            )) begin
          part_moves[l] = 1'b1;
        end
        if (sample && act[l].drop_all && owner[e].valid && (owner[e].lane == LANE_W'(l))) begin
          releases[l] = 1'b1;
        end
      end
      for (int unsigned m = 0; m < NUM_LANES; m++) begin
        if (grant[l] && u_props.older[l][m] && u_props.share[l][m] && u_props.reach[m][l]) begin
          convoy_grant = 1'b1;
        end
      end
    end
  end

  c_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |merge_lands);

  c_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |part_moves);

  c_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |releases);

  c_convoy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) convoy_grant);

  c_deadlock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) deadlock_pend);

  c_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |drop);

endmodule
