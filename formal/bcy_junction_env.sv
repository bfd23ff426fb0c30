// ============================================================================
// bcy_junction_env.sv : arbiter and owner maps under free lanes
// ============================================================================

module bcy_junction_env
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_abort,
    input logic                          i_abort_clear,
    input logic      [ACQ_TIMEOUT_W-1:0] i_acquire_timeout,
    input lane_req_t [      N_LANES-1:0] i_req,
    input lane_act_t [      N_LANES-1:0] i_act,
    input logic      [      N_LANES-1:0] i_timeout_take,
    input logic                          i_deadlock_take
);

  // Windows lie in the first 16 electrodes, which keeps the proof small and
  // still lets all eight lanes and junctions collide
  localparam int unsigned SPAN_W = 4;

  function automatic span_t narrow(span_t span);
    return '{lo: ELEC_W'(span.lo[SPAN_W-1:0]), hi: ELEC_W'(span.hi[SPAN_W-1:0])};
  endfunction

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

  logic      [N_LANES-1:0] grant;
  logic      [N_LANES-1:0] drop;
  owner_t    [ N_ELEC-1:0] gmap;
  owner_t    [ N_JUNC-1:0] gjmap;
  owner_t    [ N_ELEC-1:0] owner;
  owner_t    [ N_JUNC-1:0] jowner;
  owner_t    [ N_ELEC-1:0] view;
  owner_t    [ N_JUNC-1:0] jview;
  lane_req_t [N_LANES-1:0] req;
  lane_act_t [N_LANES-1:0] act;
  logic      [N_LANES-1:0] land_r;

  // A survivor lands its donor's entries at the boundary after its grant
  always_comb begin
    req = i_req;
    act = i_act;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      req[l].win0        = narrow(i_req[l].win0);
      req[l].win1        = narrow(i_req[l].win1);
      act[l].go_win      = narrow(i_act[l].go_win);
      act[l].part        = narrow(i_act[l].part);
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

  bcy_junction_arbiter u_arbiter (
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
      .o_timeout_pend   (),
      .i_timeout_take   (i_timeout_take),
      .o_deadlock_pend  (),
      .o_deadlock_mask  (),
      .i_deadlock_take  (i_deadlock_take)
  );

  bcy_junction_owner u_owner (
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

  bcy_junction_props u_props (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_phase      (phase_r),
      .i_sample     (sample),
      .i_abort      (i_abort),
      .i_abort_clear(i_abort_clear),
      .i_req        (req),
      .i_act        (act),
      .i_view       (view),
      .i_jview      (jview),
      .i_grant      (grant),
      .i_owner      (owner),
      .i_jowner     (jowner)
  );

  // ==========================================================================
  // Lane and abort protocol
  // ==========================================================================

  logic                    init_r = 1'b1;
  logic                    rst_prev_r;
  logic                    sample_prev_r;
  logic                    abort_prev_r;
  logic                    clear_prev_r;
  lane_req_t [N_LANES-1:0] req_prev_r;
  lane_act_t [N_LANES-1:0] act_prev_r;
  logic      [N_LANES-1:0] grant_prev_r;
  logic      [N_LANES-1:0] drop_prev_r;
  logic      [N_LANES-1:0] ended_r;
  logic      [N_LANES-1:0] retag_r;
  logic      [N_LANES-1:0] quiet_r;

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
      for (int unsigned l = 0; l < N_LANES; l++) begin
        if (i_req[l].valid) begin
          ended_r[l] <= 1'b0;
        end else if (req_prev_r[l].valid) begin
          ended_r[l] <= 1'b1;
        end
      end
    end
  end

  // quiet_r: the lane offered no request in the last two cycles
  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      quiet_r[l] <= !i_req[l].valid && !req_prev_r[l].valid;
    end
  end

  // retag_r: the lane has offered a new request since the last snapshot.
  // Staging a command takes longer than a frame, so there is at most one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (phase_r == PHASE_W'(PH_SNAP))) begin
      retag_r <= '0;
    end else begin
      for (int unsigned l = 0; l < N_LANES; l++) begin
        if (i_req[l].tag != req_prev_r[l].tag) begin
          retag_r[l] <= 1'b1;
        end
      end
    end
  end

  logic               lanes_ok;
  logic [N_LANES-1:0] named_donor;
  logic [N_LANES-1:0] split_partner;

  always_comb begin
    lanes_ok      = 1'b1;
    named_donor   = '0;
    split_partner = '0;

    for (int unsigned l = 0; l < N_LANES; l++) begin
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

      // A new command is staged only after two quiet cycles, and a granted
      // lane keeps its command at least up to the boundary
      if ((land_r[l] || retag_r[l] || !quiet_r[l]) && (i_req[l].tag != req_prev_r[l].tag)) begin
        lanes_ok = 1'b0;
      end

      // A granted or dropped request leaves, and none is offered in an abort
      if (i_req[l].valid && (i_abort || (rst_prev_r && (grant_prev_r[l] || drop_prev_r[l])))) begin
        lanes_ok = 1'b0;
      end

      // Eligibility and the settle-frame actions change only at a boundary,
      // or when the lanes drop their primitives in the first cycle of an abort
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

      // Starts and releases happen at the sample point, never in an abort
      if ((i_act[l].go || i_act[l].drop_all) && (!sample || i_abort)) begin
        lanes_ok = 1'b0;
      end

      if (i_req[l].donor_valid && (i_req[l].donor == LANE_W'(l))) begin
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
    for (int unsigned l = 0; l < N_LANES; l++) begin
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
  function automatic lane_rel_t close_step(lane_rel_t rel);
    lane_rel_t next;
    next = rel;
    for (int unsigned a = 0; a < N_LANES; a++) begin
      for (int unsigned b = 0; b < N_LANES; b++) begin
        for (int unsigned m = 0; m < N_LANES; m++) begin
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
  assign after_grant  = in_frame && ((phase_r >= 12) || (phase_r == 0));

  // The arbiter's age relation agrees with the checker's
  always_comb begin
    age_agrees = (u_arbiter.queued_r == u_props.queued_r)
              && (u_arbiter.queued_tag_r == u_props.queued_tag_r);
    for (int unsigned a = 0; a < N_LANES; a++) begin
      for (int unsigned b = 0; b < N_LANES; b++) begin
        if (u_props.queued_r[a] && u_props.queued_r[b]
            && (u_arbiter.older_r[a][b] != u_props.older_r[a][b])) begin
          age_agrees = 1'b0;
        end
      end
    end
  end

  always_comb begin
    stage_bits_ok = 1'b1;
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
      for (int unsigned l = 0; l < N_LANES; l++) begin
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
    for (int unsigned a = 0; a < N_LANES; a++) begin
      for (int unsigned b = 0; b < N_LANES; b++) begin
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
    if (after_grant && (((u_arbiter.grant_r & ~u_arbiter.cand_r) != '0)
                        || ((u_arbiter.cand_r & u_props.waiting_r & ~u_arbiter.grant_r) != '0)))
    begin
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
    for (int unsigned e = 0; e < N_ELEC; e++) begin
      automatic logic claimed = 1'b0;
      for (int unsigned g = 0; g < N_LANES; g++) begin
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
    for (int unsigned k = 0; k < N_JUNC; k++) begin
      automatic logic claimed = 1'b0;
      for (int unsigned g = 0; g < N_LANES; g++) begin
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

  // Entries past the narrowed windows are never taken
  logic narrow_ok;

  always_comb begin
    narrow_ok = 1'b1;
    for (int unsigned e = 1 << SPAN_W; e < N_ELEC; e++) begin
      if (owner[e].valid || u_owner.pre_r[e].valid || (in_frame && u_arbiter.view_r[e].valid)
          || gmap[e].valid) begin
        narrow_ok = 1'b0;
      end
    end
  end

  h_narrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) narrow_ok);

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

endmodule
