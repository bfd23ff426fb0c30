// ============================================================================
// bcy_junction_arbiter.sv : wait-for relation, grants, deadlock and timeouts
// ============================================================================

module bcy_junction_arbiter
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
#(
    parameter int unsigned NUM_LANES = N_LANES,
    parameter int unsigned NUM_ELEC  = N_ELEC,
    parameter int unsigned NUM_JUNC  = N_JUNC
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic [      PHASE_W-1:0] i_phase,
    input logic                     i_sample,
    input logic                     i_abort,
    input logic                     i_abort_clear,
    input logic [ACQ_TIMEOUT_W-1:0] i_acquire_timeout,

    // Requests and owner maps at the coming boundary
    input lane_req_t [NUM_LANES-1:0] i_req,
    input owner_t    [ NUM_ELEC-1:0] i_view,
    input owner_t    [ NUM_JUNC-1:0] i_jview,

    // Grants and drops of this frame
    output logic   [NUM_LANES-1:0] o_grant,
    output logic   [NUM_LANES-1:0] o_drop,
    output owner_t [ NUM_ELEC-1:0] o_gmap,
    output owner_t [ NUM_JUNC-1:0] o_gjmap,

    // Faults
    output logic [       NUM_LANES-1:0] o_timeout_pend,
    input  logic [       NUM_LANES-1:0] i_timeout_take,
    output logic [FAULT_SRC_DROP_W-1:0] o_timeout_drops,
    input  logic [       NUM_LANES-1:0] i_withdraw,
    output logic                        o_deadlock_pend,
    output logic [       NUM_LANES-1:0] o_deadlock_mask,
    input  logic                        i_deadlock_take
);

  typedef logic [NUM_ELEC-1:0] emask_t;
  typedef logic [NUM_JUNC-1:0] jmask_t;
  typedef logic [NUM_LANES-1:0][NUM_LANES-1:0] rel_t;

  function automatic emask_t span_mask(span_t span);
    emask_t mask;
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      mask[e] = in_span(span, ELEC_W'(e));
    end
    return mask;
  endfunction

  // One register stage per cycle, starting at PH_SNAP. Grants leave in
  // phase PH_SNAP + 9 and the grant map is ready one cycle later.
  localparam int unsigned ST_CAPTURE = 0;
  localparam int unsigned ST_MASK = 1;
  localparam int unsigned ST_EDGE = 2;
  localparam int unsigned ST_REACH2 = 3;
  localparam int unsigned ST_REACH4 = 4;
  localparam int unsigned ST_REACH8 = 5;
  localparam int unsigned ST_WAIT = 6;
  localparam int unsigned ST_FREE = 7;
  localparam int unsigned ST_GRANT = 8;
  localparam int unsigned ST_MAP = 9;
  localparam int unsigned N_STAGES = 10;

  // Three squarings close paths over at most eight lanes
  localparam int unsigned MAX_LANES = 8;

  if (NUM_LANES > MAX_LANES) begin : g_lane_limit
    $error("bcy_junction_arbiter: NUM_LANES above %0d", MAX_LANES);
  end

  logic                start;
  logic [N_STAGES-1:0] stage_r;
  logic                flush;

  assign flush = i_abort || i_abort_clear;
  assign start = (i_phase == PHASE_W'(PH_SNAP)) && !flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[N_STAGES-2:0], start};
    end
  end

  // ==========================================================================
  // Relation helpers
  // ==========================================================================

  function automatic rel_t rel_compose(rel_t a, rel_t b);
    rel_t c;
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      for (int unsigned j = 0; j < NUM_LANES; j++) begin
        c[i][j] = 1'b0;
        for (int unsigned k = 0; k < NUM_LANES; k++) begin
          c[i][j] = c[i][j] | (a[i][k] & b[k][j]);
        end
      end
    end
    return c;
  endfunction

  function automatic rel_t rel_close_step(rel_t a);
    return a | rel_compose(a, a);
  endfunction

  // ==========================================================================
  // Capture and age order
  // ==========================================================================

  lane_req_t [NUM_LANES-1:0] req_r;
  owner_t    [ NUM_ELEC-1:0] view_r;
  owner_t    [ NUM_JUNC-1:0] jview_r;
  rel_t                      older_r;
  logic      [NUM_LANES-1:0] queued_r;
  logic      [NUM_LANES-1:0] queued_tag_r;
  logic      [NUM_LANES-1:0] fresh;
  logic      [NUM_LANES-1:0] kept;
  rel_t                      older_nxt;

  always_comb begin
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      fresh[i] = i_req[i].valid && (!queued_r[i] || (i_req[i].tag != queued_tag_r[i]));
      kept[i]  = i_req[i].valid && !fresh[i];
    end
    // Set in older_nxt[i][j] when lane j asked before lane i
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      for (int unsigned j = 0; j < NUM_LANES; j++) begin
        if (fresh[i]) begin
          older_nxt[i][j] = kept[j] || (fresh[j] && (j < i));
        end else begin
          older_nxt[i][j] = older_r[i][j] && kept[j];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      queued_r     <= '0;
      queued_tag_r <= '0;
      older_r      <= '0;
    end else if (start) begin
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        queued_r[i]     <= i_req[i].valid;
        queued_tag_r[i] <= i_req[i].tag;
      end
      older_r <= older_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      req_r   <= i_req;
      view_r  <= i_view;
      jview_r <= i_jview;
    end
  end

  // ==========================================================================
  // Requested electrodes
  // ==========================================================================

  emask_t [NUM_LANES-1:0] mask_r;
  jmask_t [NUM_LANES-1:0] jmask_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[ST_CAPTURE]) begin
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        if (req_r[i].valid) begin
          mask_r[i]  <= span_mask(req_r[i].win0) | (req_r[i].two ? span_mask(req_r[i].win1) : '0);
          jmask_r[i] <= req_r[i].junc[NUM_JUNC-1:0];
        end else begin
          mask_r[i]  <= '0;
          jmask_r[i] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Hold and shared-free relations
  // ==========================================================================

  emask_t [NUM_LANES-1:0] held;
  jmask_t [NUM_LANES-1:0] jheld;
  emask_t                 free_elec;
  jmask_t                 free_junc;
  rel_t                   hold_nxt;
  rel_t                   share_nxt;
  rel_t                   hold_r;
  rel_t                   share_r;

  always_comb begin
    for (int unsigned j = 0; j < NUM_LANES; j++) begin
      for (int unsigned e = 0; e < NUM_ELEC; e++) begin
        held[j][e] = view_r[e].valid && (view_r[e].lane == LANE_W'(j));
      end
      for (int unsigned k = 0; k < NUM_JUNC; k++) begin
        jheld[j][k] = jview_r[k].valid && (jview_r[k].lane == LANE_W'(j));
      end
    end
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      free_elec[e] = !view_r[e].valid;
    end
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      free_junc[k] = !jview_r[k].valid;
    end
  end

  // A merge survivor treats its donor's electrodes as its own
  always_comb begin
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      for (int unsigned j = 0; j < NUM_LANES; j++) begin
        if ((i == j) || (req_r[i].donor_valid && (req_r[i].donor == LANE_W'(j)))) begin
          hold_nxt[i][j] = 1'b0;
        end else begin
          hold_nxt[i][j] = |(mask_r[i] & held[j]) || |(jmask_r[i] & jheld[j]);
        end
        if (i == j) begin
          share_nxt[i][j] = 1'b0;
        end else begin
          share_nxt[i][j] = |(mask_r[i] & mask_r[j] & free_elec)
                         || |(jmask_r[i] & jmask_r[j] & free_junc);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[ST_MASK]) begin
      hold_r  <= hold_nxt;
      share_r <= share_nxt;
    end
  end

  // ==========================================================================
  // Reach over hold edges
  // ==========================================================================

  rel_t reach2_r;
  rel_t reach4_r;
  rel_t reach_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[ST_EDGE]) begin
      reach2_r <= rel_close_step(hold_r);
    end
    if (stage_r[ST_REACH2]) begin
      reach4_r <= rel_close_step(reach2_r);
    end
    if (stage_r[ST_REACH4]) begin
      reach_r <= rel_close_step(reach4_r);
    end
  end

  // ==========================================================================
  // Wait-for relation
  // ==========================================================================

  // An age edge i -> j is dropped when the older lane j already reaches i
  // over hold edges, because i would then wait for a lane that waits for i.
  rel_t waitfor_nxt;
  rel_t waitfor_r;

  always_comb begin
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      for (int unsigned j = 0; j < NUM_LANES; j++) begin
        waitfor_nxt[i][j] = hold_r[i][j] || (older_r[i][j] && share_r[i][j] && !reach_r[j][i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[ST_REACH8]) begin
      waitfor_r <= waitfor_nxt;
    end
  end

  // ==========================================================================
  // Grant candidates and wait counts
  // ==========================================================================

  logic [NUM_LANES-1:0]                    no_edge;
  logic [NUM_LANES-1:0]                    cand_r;
  logic [NUM_LANES-1:0][ACQ_TIMEOUT_W-1:0] count_r;

  always_comb begin
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      no_edge[i] = (waitfor_r[i] == '0);
    end
  end

  // A lane that still evaluates its last primitive in the coming frame is not
  // granted yet. Electrodes outside its window would otherwise be evaluated
  // with that primitive's rows.
  always_ff @(posedge i_clk) begin
    if (stage_r[ST_WAIT]) begin
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        cand_r[i] <= req_r[i].valid && req_r[i].eligible && no_edge[i];
      end
    end
  end

  // A request counts the frames in which it could have been granted but was not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        if (start && fresh[i]) begin
          count_r[i] <= '0;
        end else if (stage_r[ST_WAIT] && req_r[i].valid && req_r[i].eligible && !no_edge[i]
                     && (count_r[i] != '1)) begin
          count_r[i] <= count_r[i] + ACQ_TIMEOUT_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Grants and drops
  // ==========================================================================

  logic [NUM_LANES-1:0] grant_r;
  logic [NUM_LANES-1:0] drop_r;
  // Up to three ACQUIRE_TIMEOUT faults wait per lane behind the one that
  // lane control offers; a drop that finds three waiting loses its fault,
  // which is counted as dropped
  localparam int unsigned TO_WAIT_W = 2;

  logic [NUM_LANES-1:0][TO_WAIT_W-1:0] timeout_count_r;
  logic [NUM_LANES-1:0]                timeout_post;
  logic [NUM_LANES-1:0]                timeout_lost;
  logic [NUM_LANES-1:0]                same_req;
  logic [NUM_LANES-1:0]                grant_live;

  always_comb begin
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      same_req[i] = i_req[i].valid && (i_req[i].tag == req_r[i].tag);
    end
  end

  // A request can leave its lane between the decision and the grant stage,
  // so both are checked against the request once more as they go out
  assign grant_live = grant_r & same_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      grant_r <= '0;
      drop_r  <= '0;
    end else if (stage_r[ST_FREE]) begin
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        grant_r[i] <= cand_r[i] && same_req[i];
        drop_r[i]  <= !cand_r[i] && same_req[i] && req_r[i].valid && req_r[i].eligible
                   && (i_acquire_timeout != '0) && (count_r[i] >= i_acquire_timeout);
      end
    end else if (stage_r[ST_GRANT]) begin
      grant_r <= grant_live;
      drop_r  <= drop_r & same_req & ~i_withdraw;
    end
  end

  assign o_grant = stage_r[ST_GRANT] ? grant_live : '0;
  assign o_drop = stage_r[ST_GRANT] ? (drop_r & same_req) : '0;

  // A lane that disarms in the tick of its drop keeps only its own fault
  assign timeout_post = o_drop & ~i_withdraw;

  always_comb begin
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      o_timeout_pend[i] = timeout_count_r[i] != '0;
      timeout_lost[i]   = timeout_post[i] && (timeout_count_r[i] == '1) && !i_timeout_take[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_count_r <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_LANES; i++) begin
        timeout_count_r[i] <= timeout_count_r[i] - TO_WAIT_W'(i_timeout_take[i])
                            + TO_WAIT_W'(timeout_post[i] && !timeout_lost[i]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_timeout_drops <= '0;
    end else begin
      o_timeout_drops <= FAULT_SRC_DROP_W'($countones(timeout_lost));
    end
  end

  // ==========================================================================
  // Grant map
  // ==========================================================================

  owner_t [NUM_ELEC-1:0] gmap_r;
  owner_t [NUM_JUNC-1:0] gjmap_r;
  owner_t [NUM_ELEC-1:0] gmap_nxt;
  owner_t [NUM_JUNC-1:0] gjmap_nxt;
  logic                  gmap_clash;

  // A grant also takes the electrodes and junctions of a merge donor
  always_comb begin
    gmap_clash = 1'b0;
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      gmap_nxt[e] = '0;
      for (int unsigned g = 0; g < NUM_LANES; g++) begin
        if (grant_live[g] && (mask_r[g][e] || (req_r[g].donor_valid && view_r[e].valid
                                          && (view_r[e].lane == req_r[g].donor)))) begin
          gmap_clash  = gmap_clash || gmap_nxt[e].valid;
          gmap_nxt[e] = '{valid: 1'b1, lane: LANE_W'(g)};
        end
      end
    end
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      gjmap_nxt[k] = '0;
      for (int unsigned g = 0; g < NUM_LANES; g++) begin
        if (grant_live[g] && (jmask_r[g][k] || (req_r[g].donor_valid && jview_r[k].valid
                                           && (jview_r[k].lane == req_r[g].donor)))) begin
          gmap_clash   = gmap_clash || gjmap_nxt[k].valid;
          gjmap_nxt[k] = '{valid: 1'b1, lane: LANE_W'(g)};
        end
      end
    end
  end

  // Valid for the boundary that follows this evaluation only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || i_sample) begin
      gmap_r  <= '0;
      gjmap_r <= '0;
    end else if (stage_r[ST_GRANT]) begin
      gmap_r  <= gmap_nxt;
      gjmap_r <= gjmap_nxt;
    end
  end

  assign o_gmap  = gmap_r;
  assign o_gjmap = gjmap_r;

  // ==========================================================================
  // Deadlock detection
  // ==========================================================================

  rel_t                 wait2_r;
  rel_t                 wait4_r;
  rel_t                 wait8_r;
  logic [NUM_LANES-1:0] on_cycle;
  logic [NUM_LANES-1:0] stand;
  logic [NUM_LANES-1:0] cycle_live;
  logic [NUM_LANES-1:0] seen_nxt;
  logic [NUM_LANES-1:0] cycle_seen_r;
  logic                 deadlock_pend_r;
  logic [NUM_LANES-1:0] deadlock_mask_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[ST_WAIT]) begin
      wait2_r <= rel_close_step(waitfor_r);
    end
    if (stage_r[ST_FREE]) begin
      wait4_r <= rel_close_step(wait2_r);
    end
    if (stage_r[ST_GRANT]) begin
      wait8_r <= rel_close_step(wait4_r);
    end
  end

  // A request dropped in the grant stage still stands here, but one that its
  // lane withdraws in this tick does not
  assign stand = (same_req | drop_r) & ~i_withdraw;

  // A lane that has withdrawn takes down every lane that waits for it and
  // that it waits for. Finding the cycles left among them would take the
  // closure again in this stage, so they are judged at the next snapshot.
  always_comb begin
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      on_cycle[i]   = wait8_r[i][i];
      cycle_live[i] = on_cycle[i];
      for (int unsigned j = 0; j < NUM_LANES; j++) begin
        if (wait8_r[i][j] && wait8_r[j][i] && !stand[j]) begin
          cycle_live[i] = 1'b0;
        end
      end
    end
  end

  // Lanes of a cycle taken down stay seen only if they were seen before, so
  // a reported cycle is not raised again through them
  assign seen_nxt = cycle_live | (on_cycle & stand & cycle_seen_r);

  // One fault per new set of lanes on a cycle. A set found while the last
  // fault is still waiting to leave is reported in a later frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_clear) begin
      cycle_seen_r    <= '0;
      deadlock_pend_r <= 1'b0;
      deadlock_mask_r <= '0;
    end else begin
      if (i_deadlock_take) begin
        deadlock_pend_r <= 1'b0;
      end
      if (stage_r[ST_MAP]) begin
        if ((cycle_live & ~cycle_seen_r) == '0) begin
          cycle_seen_r <= seen_nxt;
        end else if (!deadlock_pend_r) begin
          cycle_seen_r    <= seen_nxt;
          deadlock_pend_r <= 1'b1;
          deadlock_mask_r <= cycle_live;
        end
      end
    end
  end

  assign o_deadlock_pend = deadlock_pend_r;
  assign o_deadlock_mask = deadlock_mask_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reset history
  // Look-back checks are held off while reset_began_r is set, because their
  // past values still hold the state from before the reset. disable iff sees
  // the reset released on its last edge, so checks that span edges are also
  // gated by the sampled i_rst_n.
  logic rst_n_q;
  logic reset_began_r;

  always_ff @(posedge i_clk) begin
    rst_n_q       <= i_rst_n;
    reset_began_r <= !i_rst_n && rst_n_q;
  end

  logic grant_share;

  always_comb begin
    grant_share = 1'b0;
    for (int unsigned i = 0; i < NUM_LANES; i++) begin
      for (int unsigned j = 0; j < NUM_LANES; j++) begin
        if (grant_r[i] && grant_r[j] && (share_r[i][j] || hold_r[i][j])) begin
          grant_share = 1'b1;
        end
      end
    end
  end

  property p_grant_disjoint;
    @(posedge i_clk) disable iff (!i_rst_n) stage_r[ST_GRANT] |-> !grant_share;
  endproperty
  a_grant_disjoint :
  assert property (p_grant_disjoint);

  property p_grant_map_single;
    @(posedge i_clk) disable iff (!i_rst_n) stage_r[ST_GRANT] |-> !gmap_clash;
  endproperty
  a_grant_map_single :
  assert property (p_grant_map_single);

  property p_grant_without_edges;
    @(posedge i_clk) disable iff (!i_rst_n) stage_r[ST_GRANT] |-> ((grant_r & ~no_edge) == '0);
  endproperty
  a_grant_without_edges :
  assert property (p_grant_without_edges);

  property p_cycle_not_granted;
    @(posedge i_clk) disable iff (!i_rst_n) stage_r[ST_MAP] |-> ((on_cycle & grant_r) == '0);
  endproperty
  a_cycle_not_granted :
  assert property (p_cycle_not_granted);

  property p_grant_drop_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n) (o_grant & o_drop) == '0;
  endproperty
  a_grant_drop_exclusive :
  assert property (p_grant_drop_exclusive);

  property p_grant_before_prep;
    @(posedge i_clk) disable iff (!i_rst_n) (o_grant != '0) |-> (i_phase < PHASE_W'(PH_PREP));
  endproperty
  a_grant_before_prep :
  assert property (p_grant_before_prep);

  // A raised deadlock names only requests that stood in the tick it was raised
  property p_deadlock_standing;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && $rose(
        deadlock_pend_r
    ) |-> ((deadlock_mask_r & ~$past(
        stand
    )) == '0);
  endproperty
  a_deadlock_standing :
  assert property (p_deadlock_standing);

  property p_timeout_take_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) (i_timeout_take & ~o_timeout_pend) == '0;
  endproperty
  a_timeout_take_waiting :
  assert property (p_timeout_take_waiting);
`endif

endmodule
