// ============================================================================
// bcy_junction_props.sv : ownership, age order and progress checks
// ============================================================================

module bcy_junction_props
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
#(
    parameter int unsigned NUM_LANES = N_LANES,
    parameter int unsigned NUM_ELEC  = N_ELEC,
    parameter int unsigned NUM_JUNC  = N_JUNC
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic      [      PHASE_W-1:0] i_phase,
    input logic                          i_sample,
    input logic                          i_abort,
    input logic                          i_abort_clear,
    input lane_req_t [    NUM_LANES-1:0] i_req,
    input lane_act_t [    NUM_LANES-1:0] i_act,
    input owner_t    [     NUM_ELEC-1:0] i_view,
    input owner_t    [     NUM_JUNC-1:0] i_jview,
    input logic      [    NUM_LANES-1:0] i_grant,
    input owner_t    [     NUM_ELEC-1:0] i_owner,
    input owner_t    [     NUM_JUNC-1:0] i_jowner,
    input logic      [    NUM_LANES-1:0] i_drop,
    input logic      [    NUM_LANES-1:0] i_timeout_pend,
    input logic      [    NUM_LANES-1:0] i_withdraw,
    input logic      [ACQ_TIMEOUT_W-1:0] i_acquire_timeout,
    input logic                          i_deadlock_pend,
    input logic      [    NUM_LANES-1:0] i_deadlock_mask,
    input lane_ctx_t [    NUM_LANES-1:0] i_ctx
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

  function automatic rel_t compose(rel_t first, rel_t second);
    rel_t both;
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      for (int unsigned b = 0; b < NUM_LANES; b++) begin
        both[a][b] = 1'b0;
        for (int unsigned m = 0; m < NUM_LANES; m++) begin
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
    logic   valid;
    logic   tag;
    logic   eligible;
    span_t  win0;
    logic   two;
    span_t  win1;
    jmask_t junc;
    logic   donor_valid;
    lane_t  donor;
  } snap_t;

  snap_t [NUM_LANES-1:0] snap_r;
  logic                  frame_r;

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
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        snap_r[l] <= '{
            valid: i_req[l].valid,
            tag: i_req[l].tag,
            eligible: i_req[l].eligible,
            win0: i_req[l].win0,
            two: i_req[l].two,
            win1: i_req[l].win1,
            junc: i_req[l].junc[NUM_JUNC-1:0],
            donor_valid: i_req[l].donor_valid,
            donor: i_req[l].donor
        };
      end
    end
  end

  // ==========================================================================
  // Resource sets
  // ==========================================================================

  emask_t [NUM_LANES-1:0] want;
  jmask_t [NUM_LANES-1:0] jwant;
  emask_t [NUM_LANES-1:0] held;
  jmask_t [NUM_LANES-1:0] jheld;
  emask_t [NUM_LANES-1:0] claim;
  jmask_t [NUM_LANES-1:0] jclaim;
  emask_t                 free_elec;
  jmask_t                 free_junc;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      want[l]  = '0;
      jwant[l] = '0;
      if (snap_r[l].valid) begin
        want[l]  = span_mask(snap_r[l].win0) | (snap_r[l].two ? span_mask(snap_r[l].win1) : '0);
        jwant[l] = snap_r[l].junc;
      end
      for (int unsigned e = 0; e < NUM_ELEC; e++) begin
        held[l][e] = i_view[e].valid && (i_view[e].lane == LANE_W'(l));
      end
      for (int unsigned k = 0; k < NUM_JUNC; k++) begin
        jheld[l][k] = i_jview[k].valid && (i_jview[k].lane == LANE_W'(l));
      end
    end

    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      free_elec[e] = !i_view[e].valid;
    end
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      free_junc[k] = !i_jview[k].valid;
    end

    // A merge survivor takes its donor's entries with its grant
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      claim[l]  = want[l];
      jclaim[l] = jwant[l];
      for (int unsigned d = 0; d < NUM_LANES; d++) begin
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

  rel_t                 hold;
  rel_t                 reach;
  rel_t                 share;
  logic [NUM_LANES-1:0] blocked_by_hold;

  always_comb begin
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      for (int unsigned b = 0; b < NUM_LANES; b++) begin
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
  logic [NUM_LANES-1:0] queued_r;
  logic [NUM_LANES-1:0] queued_tag_r;
  rel_t                 older_r;
  logic [NUM_LANES-1:0] fresh;
  logic [NUM_LANES-1:0] kept;
  rel_t                 older;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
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
      for (int unsigned a = 0; a < NUM_LANES; a++) begin
        queued_r[a]     <= i_req[a].valid;
        queued_tag_r[a] <= i_req[a].tag;
        for (int unsigned b = 0; b < NUM_LANES; b++) begin
          older_r[a][b] <= fresh[a] ? (kept[b] || (fresh[b] && (b < a))) : (older_r[a][b] && kept[b]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      for (int unsigned b = 0; b < NUM_LANES; b++) begin
        older[a][b] = snap_r[a].valid && snap_r[b].valid && older_r[a][b];
      end
    end
  end

  // ==========================================================================
  // Grants of the frame
  // ==========================================================================

  logic [NUM_LANES-1:0] granted_r;
  logic [NUM_LANES-1:0] waiting_r;
  logic                 grant_clash;
  logic                 grant_takes;
  logic                 grant_jumps;
  logic                 progress_miss;

  // waiting_r: the snapshot request has stayed offered, unchanged, up to
  // its grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      granted_r <= '0;
      waiting_r <= '0;
    end else if (snap) begin
      granted_r <= '0;
      waiting_r <= {NUM_LANES{1'b1}};
    end else if (frame_r) begin
      granted_r <= granted_r | i_grant;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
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
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      if (i_grant[a]) begin
        for (int unsigned b = 0; b < NUM_LANES; b++) begin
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
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      if (frame_r && (i_phase == PHASE_W'(PH_PREP)) && snap_r[a].valid && snap_r[a].eligible
          && waiting_r[a] && !blocked_by_hold[a] && !granted_r[a]) begin
        progress_miss = 1'b1;
        for (int unsigned b = 0; b < NUM_LANES; b++) begin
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
    logic   go;
    span_t  go_win;
    jmask_t go_jdrop;
    logic   drop_all;
    logic   settle;
    logic   split;
    logic   exit;
    span_t  part;
    lane_t  partner;
    logic   land;
    logic   donor_valid;
    lane_t  donor;
  } edge_act_t;

  owner_t    [ NUM_ELEC-1:0] owner_prev_r;
  owner_t    [ NUM_JUNC-1:0] jowner_prev_r;
  edge_act_t [NUM_LANES-1:0] act_prev_r;
  logic                      sample_prev_r;
  logic                      clear_prev_r;
  logic                      rst_prev_r;
  logic                      owner_moved;
  logic                      steal;

  always_ff @(posedge i_clk) begin
    owner_prev_r  <= i_owner;
    jowner_prev_r <= i_jowner;
    sample_prev_r <= i_sample;
    clear_prev_r  <= i_abort_clear;
    rst_prev_r    <= i_rst_n;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      act_prev_r[l] <= '{
          go: i_act[l].go,
          go_win: i_act[l].go_win,
          go_jdrop: i_act[l].go_jdrop[NUM_JUNC-1:0],
          drop_all: i_act[l].drop_all,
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
  emask_t [NUM_LANES-1:0] part_prev;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      part_prev[l] = span_mask(act_prev_r[l].part);
    end
  end

  always_comb begin
    logic part_move;
    logic merge_move;
    logic exit_free;
    steal = 1'b0;
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      part_move  = 1'b0;
      merge_move = 1'b0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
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
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      exit_free  = 1'b0;
      merge_move = 1'b0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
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

  // Every entry that a lane gains at a boundary comes from its grant, a split
  // part or a merge donor, and every entry a lane loses is released, trimmed
  // by its start, freed by an exit or handed on
  emask_t [NUM_LANES-1:0] claim_prev_r;
  jmask_t [NUM_LANES-1:0] jclaim_prev_r;
  emask_t [NUM_LANES-1:0] go_prev;
  logic   [NUM_LANES-1:0] granted_prev_r;
  logic                   unsourced;
  logic                   partial;

  // Grants of a frame cut short by an abort never land
  always_ff @(posedge i_clk) begin
    claim_prev_r   <= claim;
    jclaim_prev_r  <= jclaim;
    granted_prev_r <= frame_r ? (granted_r | i_grant) : '0;
  end

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      go_prev[l] = span_mask(act_prev_r[l].go_win);
    end
  end

  always_comb begin
    logic gained;
    logic lost;
    logic source;
    logic freed;
    unsourced = 1'b0;
    partial   = 1'b0;
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      gained = i_owner[e].valid
            && (!owner_prev_r[e].valid || (owner_prev_r[e].lane != i_owner[e].lane));
      lost   = owner_prev_r[e].valid
            && (!i_owner[e].valid || (owner_prev_r[e].lane != i_owner[e].lane));
      source = 1'b0;
      freed = 1'b0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if ((i_owner[e].lane == LANE_W'(l)) && granted_prev_r[l] && act_prev_r[l].land
            && claim_prev_r[l][e]) begin
          source = 1'b1;
        end
        if ((i_owner[e].lane == LANE_W'(l)) && act_prev_r[l].land && act_prev_r[l].donor_valid
            && owner_prev_r[e].valid && (act_prev_r[l].donor == owner_prev_r[e].lane)) begin
          source = 1'b1;
        end
        if ((owner_prev_r[e].lane == LANE_W'(l)) && act_prev_r[l].settle && act_prev_r[l].split
            && part_prev[l][e] && (act_prev_r[l].partner == i_owner[e].lane)) begin
          source = 1'b1;
        end
        if ((owner_prev_r[e].lane == LANE_W'(l))
            && (act_prev_r[l].drop_all || (act_prev_r[l].go && !go_prev[l][e]))) begin
          freed = 1'b1;
        end
        if (granted_prev_r[l] && claim_prev_r[l][e] && act_prev_r[l].go && !go_prev[l][e]) begin
          freed = 1'b1;
        end
        // A landed grant holds its whole claim, less what its own start trims
        if (granted_prev_r[l] && act_prev_r[l].land && claim_prev_r[l][e]
            && !(act_prev_r[l].go && !go_prev[l][e])
            && !(i_owner[e].valid && (i_owner[e].lane == LANE_W'(l)))) begin
          partial = 1'b1;
        end
      end
      if ((gained && !source) || (lost && !i_owner[e].valid && !freed)) begin
        unsourced = 1'b1;
      end
    end
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      gained = i_jowner[k].valid
            && (!jowner_prev_r[k].valid || (jowner_prev_r[k].lane != i_jowner[k].lane));
      lost   = jowner_prev_r[k].valid
            && (!i_jowner[k].valid || (jowner_prev_r[k].lane != i_jowner[k].lane));
      source = 1'b0;
      freed = 1'b0;
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if ((i_jowner[k].lane == LANE_W'(l)) && granted_prev_r[l] && act_prev_r[l].land
            && jclaim_prev_r[l][k]) begin
          source = 1'b1;
        end
        if ((i_jowner[k].lane == LANE_W'(l)) && act_prev_r[l].land && act_prev_r[l].donor_valid
            && jowner_prev_r[k].valid && (act_prev_r[l].donor == jowner_prev_r[k].lane)) begin
          source = 1'b1;
        end
        if ((jowner_prev_r[k].lane == LANE_W'(l))
            && (act_prev_r[l].drop_all || (act_prev_r[l].settle && act_prev_r[l].exit)
                || (act_prev_r[l].go && act_prev_r[l].go_jdrop[k]))) begin
          freed = 1'b1;
        end
        if (granted_prev_r[l] && jclaim_prev_r[l][k] && act_prev_r[l].go
            && act_prev_r[l].go_jdrop[k]) begin
          freed = 1'b1;
        end
        if (granted_prev_r[l] && act_prev_r[l].land && jclaim_prev_r[l][k]
            && !(act_prev_r[l].go && act_prev_r[l].go_jdrop[k])
            && !(i_jowner[k].valid && (i_jowner[k].lane == LANE_W'(l)))) begin
          partial = 1'b1;
        end
      end
      if ((gained && !source) || (lost && !i_jowner[k].valid && !freed)) begin
        unsourced = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Deadlock and acquire timeout
  // ==========================================================================

  // The arbiter's map stage sees the cycles of the frame's wait-for relation
  localparam int unsigned PH_CYCLES = PH_SNAP + 10;
  localparam int unsigned PH_DROP = PH_SNAP + 9;
  localparam int unsigned PH_COUNT = PH_SNAP + 7;

  typedef logic [ACQ_TIMEOUT_W-1:0] wait_count_t;

  rel_t                        waitfor;
  rel_t                        wait_close;
  logic        [NUM_LANES-1:0] on_cycle;
  logic        [NUM_LANES-1:0] dropped_r;
  logic        [NUM_LANES-1:0] standing;
  logic        [NUM_LANES-1:0] cycle_kept;
  logic        [NUM_LANES-1:0] cycle_seen_r;
  logic                        cycle_new;
  logic                        deadlock_due_r;
  logic        [NUM_LANES-1:0] deadlock_lanes_r;
  logic                        deadlock_prev_r;
  logic                        deadlock_wrong;
  wait_count_t [NUM_LANES-1:0] wait_count_r;
  logic        [NUM_LANES-1:0] drop_due_r;
  logic        [NUM_LANES-1:0] drop_due;
  logic                        drop_wrong;

  always_comb begin
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      for (int unsigned b = 0; b < NUM_LANES; b++) begin
        waitfor[a][b] = hold[a][b] || (older[a][b] && share[a][b] && !reach[b][a]);
      end
    end
    wait_close = waitfor;
    for (int unsigned n = 0; n < 3; n++) begin
      wait_close = wait_close | compose(wait_close, wait_close);
    end
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      on_cycle[a] = wait_close[a][a];
      standing[a] = ((i_req[a].valid && (i_req[a].tag == snap_r[a].tag)) || dropped_r[a])
                 && !i_withdraw[a];
    end
    // Lanes that wait for each other fall together when one of them leaves
    for (int unsigned a = 0; a < NUM_LANES; a++) begin
      cycle_kept[a] = on_cycle[a];
      for (int unsigned b = 0; b < NUM_LANES; b++) begin
        if (wait_close[a][b] && wait_close[b][a] && !standing[b]) begin
          cycle_kept[a] = 1'b0;
        end
      end
    end
    cycle_new = (cycle_kept & ~cycle_seen_r) != '0;
  end

  // A drop that lands counts as standing in the tick after it
  always_ff @(posedge i_clk) begin
    dropped_r <= i_drop & ~i_withdraw;
  end

  // A cycle with a lane not in the last reported set is raised in its own
  // frame, unless the previous deadlock has not left yet or one of its lanes
  // has withdrawn. Lanes of a fallen cycle stay seen only if they were.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_clear) begin
      cycle_seen_r   <= '0;
      deadlock_due_r <= 1'b0;
    end else begin
      deadlock_due_r <= 1'b0;
      if (frame_r && (i_phase == PHASE_W'(PH_CYCLES))) begin
        if (!cycle_new || !i_deadlock_pend) begin
          cycle_seen_r <= cycle_kept | (on_cycle & standing & cycle_seen_r);
        end
        deadlock_due_r <= cycle_new && !i_deadlock_pend;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    deadlock_prev_r  <= i_deadlock_pend;
    deadlock_lanes_r <= cycle_kept;
  end

  assign deadlock_wrong = deadlock_due_r ? !(i_deadlock_pend && (i_deadlock_mask == deadlock_lanes_r))
                        : (rst_prev_r && i_deadlock_pend && !deadlock_prev_r);

  // A waiting request counts every frame in which it is eligible but not
  // granted, and is dropped in the frame its count reaches the timeout
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_count_r <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (snap && fresh[l]) begin
          wait_count_r[l] <= '0;
        end else if (frame_r && (i_phase == PHASE_W'(PH_COUNT)) && snap_r[l].valid
                     && snap_r[l].eligible && (waitfor[l] != '0) && (wait_count_r[l] != '1)) begin
          wait_count_r[l] <= wait_count_r[l] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      drop_due_r[l] <= i_rst_n && frame_r && (i_phase == PHASE_W'(PH_DROP - 1)) && snap_r[l].valid
                    && snap_r[l].eligible && (waitfor[l] != '0)
                    && i_req[l].valid && (i_req[l].tag == snap_r[l].tag)
                    && (i_acquire_timeout != '0) && (wait_count_r[l] >= i_acquire_timeout);
    end
  end

  // A request that has left by the drop tick is not dropped
  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      drop_due[l] = drop_due_r[l] && i_req[l].valid && (i_req[l].tag == snap_r[l].tag);
    end
  end

  assign drop_wrong = i_drop != drop_due;

  logic [NUM_LANES-1:0] grant_gone;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      grant_gone[l] = i_grant[l] && !(i_req[l].valid && (i_req[l].tag == snap_r[l].tag));
    end
  end

  // ==========================================================================
  // Evaluated entries
  // ==========================================================================

  // A lane that evaluates in the new frame without starting at its boundary
  // gains no electrode there, so no electrode is evaluated with the rows of
  // a primitive that did not name it
  logic eval_gain;

  always_comb begin
    eval_gain = 1'b0;
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      for (int unsigned l = 0; l < NUM_LANES; l++) begin
        if (i_ctx[l].eval && !act_prev_r[l].go && i_owner[e].valid
            && (i_owner[e].lane == LANE_W'(l))
            && !(owner_prev_r[e].valid && (owner_prev_r[e].lane == LANE_W'(l)))) begin
          eval_gain = 1'b1;
        end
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

  a_owner_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(rst_prev_r && sample_prev_r && !clear_prev_r) || !unsourced);

  a_grant_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(rst_prev_r && sample_prev_r && !clear_prev_r) || !partial);

  a_deadlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !deadlock_wrong);

  a_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !drop_wrong);

  a_grant_standing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_gone == '0);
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

  a_owner_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_prev_r && sample_prev_r && !clear_prev_r |-> !unsourced);

  a_grant_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_prev_r && sample_prev_r && !clear_prev_r |-> !partial);

  a_deadlock_raised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deadlock_due_r |-> i_deadlock_pend && (i_deadlock_mask == deadlock_lanes_r));

  a_deadlock_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_prev_r && i_deadlock_pend && !deadlock_prev_r |-> deadlock_due_r);

  a_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop == drop_due);

  a_grant_standing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_gone == '0);

  a_eval_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rst_prev_r && sample_prev_r && !clear_prev_r |-> !eval_gain);
`endif

endmodule

`ifndef FORMAL
bind bcy_junction bcy_junction_props u_junction_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_phase          (i_time.phase),
    .i_sample         (i_time.sample),
    .i_abort          (i_abort),
    .i_abort_clear    (i_abort_clear),
    .i_req            (req),
    .i_act            (act),
    .i_view           (view),
    .i_jview          (jview),
    .i_grant          (grant),
    .i_owner          (o_owner),
    .i_jowner         (jowner),
    .i_drop           (drop),
    .i_timeout_pend   (timeout_pend),
    .i_withdraw       (withdraw),
    .i_acquire_timeout(i_acquire_timeout),
    .i_deadlock_pend  (deadlock_pend),
    .i_deadlock_mask  (deadlock_mask),
    .i_ctx            (o_lane_ctx)
);
`endif
