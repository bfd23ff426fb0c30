// ============================================================================
// bcy_junction_owner.sv : electrode and junction owner maps
// ============================================================================

module bcy_junction_owner
  import bcy_pkg::*;
  import bcy_junction_pkg::*;
#(
    parameter int unsigned NUM_LANES = N_LANES,
    parameter int unsigned NUM_ELEC  = N_ELEC,
    parameter int unsigned NUM_JUNC  = N_JUNC
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [PHASE_W-1:0] i_phase,
    input logic               i_sample,
    input logic               i_abort_clear,

    // Lane actions and grants at the coming boundary
    input lane_act_t [NUM_LANES-1:0] i_act,
    input owner_t    [ NUM_ELEC-1:0] i_gmap,
    input owner_t    [ NUM_JUNC-1:0] i_gjmap,

    // Owner maps of the current frame
    output owner_t [NUM_ELEC-1:0] o_owner,
    output owner_t [NUM_JUNC-1:0] o_jowner,

    // Owner maps after the coming last settle frames end
    output owner_t [NUM_ELEC-1:0] o_view,
    output owner_t [NUM_JUNC-1:0] o_jview
);

  typedef logic [NUM_ELEC-1:0] emask_t;

  function automatic emask_t span_mask(span_t span);
    emask_t mask;
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      mask[e] = in_span(span, ELEC_W'(e));
    end
    return mask;
  endfunction

  logic pre;
  logic sample;

  assign pre    = (i_phase == PHASE_W'(PH_PRE));
  assign sample = i_sample;

  owner_t [ NUM_ELEC-1:0] owner_r;
  owner_t [ NUM_JUNC-1:0] jowner_r;
  owner_t [ NUM_ELEC-1:0] pre_r;
  owner_t [ NUM_JUNC-1:0] jpre_r;
  emask_t                 fresh_r;
  logic   [ NUM_JUNC-1:0] jfresh_r;

  // ==========================================================================
  // Last settle frames
  // ==========================================================================

  // A split hands its part to the partner, and an exit frees its junctions,
  // at the boundary after the last settle frame. Both are known a frame
  // ahead, so the arbiter already sees them.
  emask_t [NUM_LANES-1:0] part_mask;
  logic   [NUM_LANES-1:0] split_end;
  logic   [NUM_LANES-1:0] exit_end;
  owner_t [ NUM_ELEC-1:0] view;
  owner_t [ NUM_JUNC-1:0] jview;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      part_mask[l] = span_mask(i_act[l].part);
      split_end[l] = i_act[l].settle && i_act[l].split;
      exit_end[l]  = i_act[l].settle && i_act[l].exit;
    end
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      view[e] = owner_r[e];
      if (owner_r[e].valid && split_end[owner_r[e].lane] && part_mask[owner_r[e].lane][e]) begin
        view[e].lane = i_act[owner_r[e].lane].partner;
      end
    end
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      jview[k] = jowner_r[k];
      if (jowner_r[k].valid && exit_end[jowner_r[k].lane]) begin
        jview[k].valid = 1'b0;
      end
    end
  end

  assign o_view  = view;
  assign o_jview = jview;

  // ==========================================================================
  // Releases and grants, formed the cycle before the sample point
  // ==========================================================================

  owner_t [NUM_ELEC-1:0] pre_nxt;
  owner_t [NUM_JUNC-1:0] jpre_nxt;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      pre_nxt[e] = view[e];
      if (view[e].valid && i_act[view[e].lane].drop_all) begin
        pre_nxt[e].valid = 1'b0;
      end
      if (i_gmap[e].valid) begin
        pre_nxt[e] = i_gmap[e];
      end
    end
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      jpre_nxt[k] = jview[k];
      if (jview[k].valid && i_act[jview[k].lane].drop_all) begin
        jpre_nxt[k].valid = 1'b0;
      end
      if (i_gjmap[k].valid) begin
        jpre_nxt[k] = i_gjmap[k];
      end
    end
  end

  // fresh_r marks entries that were free before this frame's grants
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_clear) begin
      pre_r    <= '0;
      jpre_r   <= '0;
      fresh_r  <= '0;
      jfresh_r <= '0;
    end else if (pre) begin
      pre_r  <= pre_nxt;
      jpre_r <= jpre_nxt;
      for (int unsigned e = 0; e < NUM_ELEC; e++) begin
        fresh_r[e] <= i_gmap[e].valid && !view[e].valid;
      end
      for (int unsigned k = 0; k < NUM_JUNC; k++) begin
        jfresh_r[k] <= i_gjmap[k].valid && !jview[k].valid;
      end
    end
  end

  // ==========================================================================
  // Starts at the sample point
  // ==========================================================================

  // A starting lane keeps only its new window, and the junctions that the
  // candidate not taken would have brought in are freed. A lane that left
  // its staged command after the grant does not land it, so the entries
  // that were free before the grant stay free.
  emask_t [NUM_LANES-1:0] go_mask;
  owner_t [ NUM_ELEC-1:0] owner_nxt;
  owner_t [ NUM_JUNC-1:0] jowner_nxt;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      go_mask[l] = span_mask(i_act[l].go_win);
    end
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      owner_nxt[e] = pre_r[e];
      if (pre_r[e].valid && i_act[pre_r[e].lane].go && !go_mask[pre_r[e].lane][e]) begin
        owner_nxt[e].valid = 1'b0;
      end
      if (pre_r[e].valid && fresh_r[e] && !i_act[pre_r[e].lane].land) begin
        owner_nxt[e].valid = 1'b0;
      end
    end
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      jowner_nxt[k] = jpre_r[k];
      if (jpre_r[k].valid && i_act[jpre_r[k].lane].go && i_act[jpre_r[k].lane].go_jdrop[k]) begin
        jowner_nxt[k].valid = 1'b0;
      end
      if (jpre_r[k].valid && jfresh_r[k] && !i_act[jpre_r[k].lane].land) begin
        jowner_nxt[k].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort_clear) begin
      owner_r  <= '0;
      jowner_r <= '0;
    end else if (sample) begin
      owner_r  <= owner_nxt;
      jowner_r <= jowner_nxt;
    end
  end

  assign o_owner  = owner_r;
  assign o_jowner = jowner_r;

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

  // An entry moves from one lane to another only as a split part going to
  // the partner (already in the view), or as a merge donor's entry going to
  // the survivor. Entries freed at this boundary may be granted anew.
  logic steal;

  always_comb begin
    steal = 1'b0;
    for (int unsigned e = 0; e < NUM_ELEC; e++) begin
      if (view[e].valid && owner_nxt[e].valid && (view[e].lane != owner_nxt[e].lane)
          && !(i_act[owner_nxt[e].lane].land && i_act[owner_nxt[e].lane].donor_valid
               && (i_act[owner_nxt[e].lane].donor == view[e].lane))) begin
        steal = 1'b1;
      end
    end
    for (int unsigned k = 0; k < NUM_JUNC; k++) begin
      if (jview[k].valid && jowner_nxt[k].valid && (jview[k].lane != jowner_nxt[k].lane)
          && !(i_act[jowner_nxt[k].lane].land && i_act[jowner_nxt[k].lane].donor_valid
               && (i_act[jowner_nxt[k].lane].donor == jview[k].lane))) begin
        steal = 1'b1;
      end
    end
  end

  property p_no_steal;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort_clear) sample |-> !steal;
  endproperty
  a_no_steal :
  assert property (p_no_steal);

  property p_owner_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && !$past(
        sample
    ) && !$past(
        i_abort_clear
    ) |-> ($stable(
        owner_r
    ) && $stable(
        jowner_r
    ));
  endproperty
  a_owner_at_sample :
  assert property (p_owner_at_sample);
`endif

endmodule
