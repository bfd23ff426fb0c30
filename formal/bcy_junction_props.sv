// ============================================================================
// bcy_junction_props.sv : ownership, age order and progress checks
// ============================================================================

module bcy_junction_props
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic      [PHASE_W-1:0] i_phase,
    input logic                    i_sample,
    input logic                    i_abort,
    input logic                    i_abort_clear,
    input lane_req_t [N_LANES-1:0] i_req,
    input lane_act_t [N_LANES-1:0] i_act,
    input owner_t    [ N_ELEC-1:0] i_view,
    input owner_t    [ N_JUNC-1:0] i_jview,
    input logic      [N_LANES-1:0] i_grant,
    input owner_t    [ N_ELEC-1:0] i_owner,
    input owner_t    [ N_JUNC-1:0] i_jowner
);

  function automatic lane_rel_t compose(lane_rel_t first, lane_rel_t second);
    lane_rel_t both;
    for (int unsigned a = 0; a < N_LANES; a++) begin
      for (int unsigned b = 0; b < N_LANES; b++) begin
        both[a][b] = 1'b0;
        for (int unsigned m = 0; m < N_LANES; m++) begin
          both[a][b] = both[a][b] | (first[a][m] & second[m][b]);
        end
      end
    end
    return both;
  endfunction

  logic flush;
  logic snap;

  assign flush = i_abort || i_abort_clear;
  assign snap  = (i_phase == PHASE_W'(PH_SNAP)) && !flush;

  // ==========================================================================
  // Request snapshot
  // ==========================================================================

  // Requests are judged as they stood at the snapshot, against the view,
  // which holds still from one sample point to the next
  typedef struct packed {
    logic       valid;
    logic       tag;
    logic       eligible;
    span_t      win0;
    logic       two;
    span_t      win1;
    junc_mask_t junc;
    logic       donor_valid;
    lane_t      donor;
  } snap_t;

  snap_t [N_LANES-1:0] snap_r;
  logic                frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      frame_r <= 1'b0;
    end else if (snap) begin
      frame_r <= 1'b1;
    end else if (i_sample) begin
      frame_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snap) begin
      for (int unsigned l = 0; l < N_LANES; l++) begin
        snap_r[l] <= '{
            valid: i_req[l].valid,
            tag: i_req[l].tag,
            eligible: i_req[l].eligible,
            win0: i_req[l].win0,
            two: i_req[l].two,
            win1: i_req[l].win1,
            junc: i_req[l].junc,
            donor_valid: i_req[l].donor_valid,
            donor: i_req[l].donor
        };
      end
    end
  end

  // ==========================================================================
  // Resource sets
  // ==========================================================================

  elec_mask_t [N_LANES-1:0] want;
  junc_mask_t [N_LANES-1:0] jwant;
  elec_mask_t [N_LANES-1:0] held;
  junc_mask_t [N_LANES-1:0] jheld;
  elec_mask_t [N_LANES-1:0] claim;
  junc_mask_t [N_LANES-1:0] jclaim;
  elec_mask_t               free_elec;
  junc_mask_t               free_junc;

  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      want[l]  = '0;
      jwant[l] = '0;
      if (snap_r[l].valid) begin
        want[l]  = span_mask(snap_r[l].win0) | (snap_r[l].two ? span_mask(snap_r[l].win1) : '0);
        jwant[l] = snap_r[l].junc;
      end
      for (int unsigned e = 0; e < N_ELEC; e++) begin
        held[l][e] = i_view[e].valid && (i_view[e].lane == LANE_W'(l));
      end
      for (int unsigned k = 0; k < N_JUNC; k++) begin
        jheld[l][k] = i_jview[k].valid && (i_jview[k].lane == LANE_W'(l));
      end
    end

    for (int unsigned e = 0; e < N_ELEC; e++) begin
      free_elec[e] = !i_view[e].valid;
    end
    for (int unsigned k = 0; k < N_JUNC; k++) begin
      free_junc[k] = !i_jview[k].valid;
    end

    // A merge survivor takes its donor's entries with its grant
    for (int unsigned l = 0; l < N_LANES; l++) begin
      claim[l]  = want[l];
      jclaim[l] = jwant[l];
      for (int unsigned d = 0; d < N_LANES; d++) begin
        if (snap_r[l].valid && snap_r[l].donor_valid && (snap_r[l].donor == LANE_W'(d))) begin
          claim[l]  = claim[l] | held[d];
          jclaim[l] = jclaim[l] | jheld[d];
        end
      end
    end
  end

  // ==========================================================================
  // Hold edges, their closure and shared free resources
  // ==========================================================================

  lane_rel_t               hold;
  lane_rel_t               reach;
  lane_rel_t               share;
  logic      [N_LANES-1:0] blocked_by_hold;

  always_comb begin
    for (int unsigned a = 0; a < N_LANES; a++) begin
      for (int unsigned b = 0; b < N_LANES; b++) begin
        hold[a][b] = (a != b) && !(snap_r[a].donor_valid && (snap_r[a].donor == LANE_W'(b)))
                  && ((|(want[a] & held[b])) || (|(jwant[a] & jheld[b])));
        share[a][b] = (a != b) && ((|(want[a] & want[b] & free_elec))
                                || (|(jwant[a] & jwant[b] & free_junc)));
      end
      blocked_by_hold[a] = |hold[a];
    end

    // Paths of up to eight hold edges cover every lane, so three squarings
    // close the relation
    reach = hold;
    for (int unsigned n = 0; n < 3; n++) begin
      reach = reach | compose(reach, reach);
    end
  end

  // ==========================================================================
  // Age order
  // ==========================================================================

  // A request first seen at a snapshot is younger than every request still
  // waiting from earlier frames, and among new ones lower lanes are older
  logic      [N_LANES-1:0] queued_r;
  logic      [N_LANES-1:0] queued_tag_r;
  lane_rel_t               older_r;
  logic      [N_LANES-1:0] fresh;
  logic      [N_LANES-1:0] kept;
  lane_rel_t               older;

  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      fresh[l] = i_req[l].valid && !(queued_r[l] && (i_req[l].tag == queued_tag_r[l]));
      kept[l]  = i_req[l].valid && !fresh[l];
    end
  end

  // older_r[a][b]: lane b's request is older than lane a's
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      queued_r     <= '0;
      queued_tag_r <= '0;
      older_r      <= '0;
    end else if (snap) begin
      for (int unsigned a = 0; a < N_LANES; a++) begin
        queued_r[a]     <= i_req[a].valid;
        queued_tag_r[a] <= i_req[a].tag;
        for (int unsigned b = 0; b < N_LANES; b++) begin
          older_r[a][b] <= fresh[a] ? (kept[b] || (fresh[b] && (b < a))) : (older_r[a][b] && kept[b]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < N_LANES; a++) begin
      for (int unsigned b = 0; b < N_LANES; b++) begin
        older[a][b] = snap_r[a].valid && snap_r[b].valid && older_r[a][b];
      end
    end
  end

  // ==========================================================================
  // Grants of the frame
  // ==========================================================================

  logic [N_LANES-1:0] granted_r;
  logic [N_LANES-1:0] waiting_r;
  logic               grant_clash;
  logic               grant_takes;
  logic               grant_jumps;
  logic               progress_miss;

  // waiting_r: the snapshot request has stayed offered, unchanged, up to
  // its grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      granted_r <= '0;
      waiting_r <= '0;
    end else if (snap) begin
      granted_r <= '0;
      waiting_r <= {N_LANES{1'b1}};
    end else if (frame_r) begin
      granted_r <= granted_r | i_grant;
      for (int unsigned l = 0; l < N_LANES; l++) begin
        if (!granted_r[l] && !i_grant[l]
            && !(i_req[l].valid && (i_req[l].tag == snap_r[l].tag))) begin
          waiting_r[l] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    grant_clash = 1'b0;
    grant_takes = 1'b0;
    grant_jumps = 1'b0;
    for (int unsigned a = 0; a < N_LANES; a++) begin
      if (i_grant[a]) begin
        for (int unsigned b = 0; b < N_LANES; b++) begin
          if ((a != b) && i_grant[b]
              && ((|(claim[a] & claim[b])) || (|(jclaim[a] & jclaim[b])))) begin
            grant_clash = 1'b1;
          end
          if (hold[a][b]) begin
            grant_takes = 1'b1;
          end
          if ((a != b) && !i_grant[b] && older[a][b] && share[a][b] && !reach[b][a]) begin
            grant_jumps = 1'b1;
          end
        end
      end
    end
  end

  // Checked just before the lanes decide their starts
  always_comb begin
    progress_miss = 1'b0;
    for (int unsigned a = 0; a < N_LANES; a++) begin
      if (frame_r && (i_phase == PHASE_W'(PH_PREP)) && snap_r[a].valid && snap_r[a].eligible
          && waiting_r[a] && !blocked_by_hold[a] && !granted_r[a]) begin
        progress_miss = 1'b1;
        for (int unsigned b = 0; b < N_LANES; b++) begin
          if (older[a][b] && share[a][b]) begin
            progress_miss = 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Owner map across a boundary
  // ==========================================================================

  typedef struct packed {
    logic  settle;
    logic  split;
    logic  exit;
    span_t part;
    lane_t partner;
    logic  land;
    logic  donor_valid;
    lane_t donor;
  } edge_act_t;

  owner_t    [ N_ELEC-1:0] owner_prev_r;
  owner_t    [ N_JUNC-1:0] jowner_prev_r;
  edge_act_t [N_LANES-1:0] act_prev_r;
  logic                    sample_prev_r;
  logic                    clear_prev_r;
  logic                    rst_prev_r;
  logic                    owner_moved;
  logic                    steal;

  always_ff @(posedge i_clk) begin
    owner_prev_r  <= i_owner;
    jowner_prev_r <= i_jowner;
    sample_prev_r <= i_sample;
    clear_prev_r  <= i_abort_clear;
    rst_prev_r    <= i_rst_n;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      act_prev_r[l] <= '{
          settle: i_act[l].settle,
          split: i_act[l].split,
          exit: i_act[l].exit,
          part: i_act[l].part,
          partner: i_act[l].partner,
          land: i_act[l].land,
          donor_valid: i_act[l].donor_valid,
          donor: i_act[l].donor
      };
    end
  end

  assign owner_moved = (i_owner != owner_prev_r) || (i_jowner != jowner_prev_r);

  // An entry changes lanes only as a split part going to the partner, a merge
  // donor's entry going to the survivor, or a junction freed by an exit
  elec_mask_t [N_LANES-1:0] part_prev;

  always_comb begin
    for (int unsigned l = 0; l < N_LANES; l++) begin
      part_prev[l] = span_mask(act_prev_r[l].part);
    end
  end

  always_comb begin
    logic part_move;
    logic merge_move;
    logic exit_free;
    steal = 1'b0;
    for (int unsigned e = 0; e < N_ELEC; e++) begin
      part_move  = 1'b0;
      merge_move = 1'b0;
      for (int unsigned l = 0; l < N_LANES; l++) begin
        if ((owner_prev_r[e].lane == LANE_W'(l)) && act_prev_r[l].settle && act_prev_r[l].split
            && part_prev[l][e] && (act_prev_r[l].partner == i_owner[e].lane)) begin
          part_move = 1'b1;
        end
        if ((i_owner[e].lane == LANE_W'(l)) && act_prev_r[l].land && act_prev_r[l].donor_valid
            && (act_prev_r[l].donor == owner_prev_r[e].lane)) begin
          merge_move = 1'b1;
        end
      end
      if (owner_prev_r[e].valid && i_owner[e].valid && (owner_prev_r[e].lane != i_owner[e].lane)
          && !part_move && !merge_move) begin
        steal = 1'b1;
      end
    end
    for (int unsigned k = 0; k < N_JUNC; k++) begin
      exit_free  = 1'b0;
      merge_move = 1'b0;
      for (int unsigned l = 0; l < N_LANES; l++) begin
        if ((jowner_prev_r[k].lane == LANE_W'(l)) && act_prev_r[l].settle && act_prev_r[l].exit) begin
          exit_free = 1'b1;
        end
        if ((i_jowner[k].lane == LANE_W'(l)) && act_prev_r[l].land && act_prev_r[l].donor_valid
            && (act_prev_r[l].donor == jowner_prev_r[k].lane)) begin
          merge_move = 1'b1;
        end
      end
      if (jowner_prev_r[k].valid && i_jowner[k].valid
          && (jowner_prev_r[k].lane != i_jowner[k].lane) && !exit_free && !merge_move) begin
        steal = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  a_owner_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(rst_prev_r && !sample_prev_r && !clear_prev_r) || !owner_moved);

  a_no_steal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(rst_prev_r && sample_prev_r && !clear_prev_r) || !steal);

  a_grant_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|i_grant) || (frame_r && !grant_takes));

  a_grant_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !frame_r || !grant_clash);

  a_oldest_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !frame_r || !grant_jumps);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !progress_miss);
`else
  a_owner_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_prev_r && !sample_prev_r && !clear_prev_r |-> !owner_moved);

  a_no_steal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_prev_r && sample_prev_r && !clear_prev_r |-> !steal);

  a_grant_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_grant |-> frame_r && !grant_takes);

  a_grant_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_r |-> !grant_clash);

  a_oldest_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_r |-> !grant_jumps);

  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !progress_miss);
`endif

endmodule

`ifndef FORMAL
bind bcy_junction bcy_junction_props u_junction_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_phase      (i_time.phase),
    .i_sample     (i_time.sample),
    .i_abort      (i_abort),
    .i_abort_clear(i_abort_clear),
    .i_req        (req),
    .i_act        (act),
    .i_view       (view),
    .i_jview      (jview),
    .i_grant      (grant),
    .i_owner      (o_owner),
    .i_jowner     (jowner)
);
`endif
