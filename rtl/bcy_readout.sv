// ============================================================================
// bcy_readout.sv : detector synchronizers, windows and decisions
// ============================================================================

module bcy_readout
  import bcy_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  frame_time_t               i_time,
    input  logic        [  N_DET-1:0] i_det,
    input  zone_cfg_t   [  N_DET-1:0] i_zone_cfg,
    input  pos_t        [N_LANES-1:0] i_pos,
    input  pos_t        [N_LANES-1:0] i_vel,
    input  logic                      i_win_cmd_valid,
    input  win_cmd_t                  i_win_cmd,
    output logic                      o_win_cmd_ready,
    input  logic                      i_abort,
    output logic        [  N_DET-1:0] o_dec_valid,
    output result_t     [  N_DET-1:0] o_dec,
    output logic                      o_fault_valid,
    output fault_t                    o_fault,
    input  logic                      i_fault_ready,
    output zone_count_t [  N_DET-1:0] o_zone_count
);

  localparam int unsigned OWED_W = 2;
  localparam int unsigned FRAME_W = $bits(tick_t) - PHASE_W;

  // ==========================================================================
  // Detector edges
  // ==========================================================================

  // An input first sampled high at the end of tick n shows as an edge in tick
  // n + 3, after the synchronizer and the edge register.
  logic [N_DET-1:0] det_sync;
  logic [N_DET-1:0] det_prev_r;
  logic [N_DET-1:0] edge_r;

  bcy_sync #(
      .WIDTH(N_DET)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_det),
      .o_sync (det_sync)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      det_prev_r <= '0;
      edge_r     <= '0;
    end else begin
      det_prev_r <= det_sync;
      edge_r     <= det_sync & ~det_prev_r;
    end
  end

  // ==========================================================================
  // Frame number at the sample point
  // ==========================================================================

  // The windows are compared with the frame that the sample point showed,
  // which differs from the tick's own frame bits for the rest of a frame in
  // which a tick load lands
  logic [FRAME_W-1:0] frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
    end else if (i_time.sample) begin
      frame_r <= i_time.tick[63:PHASE_W];
    end
  end

  // ==========================================================================
  // Window commands
  // ==========================================================================

  logic [N_DET-1:0] chan_free;
  logic [N_DET-1:0] chan_idle;
  logic [N_DET-1:0] chan_accept;
  logic [N_DET-1:0] chan_timeout;
  logic [N_DET-1:0] chan_count_inc;
  logic [N_DET-1:0] place_free;
  logic [N_DET-1:0] place_on_accept;

  // A place freed by the acceptance of a held fault is usable in that cycle,
  // so the fault ready joins only after the channel select.
  assign o_win_cmd_ready = !i_abort && (place_free[i_win_cmd.channel] ||
                                        (i_fault_ready && place_on_accept[i_win_cmd.channel]));

  always_comb begin
    chan_accept = '0;
    chan_accept[i_win_cmd.channel] = i_win_cmd_valid && o_win_cmd_ready;
  end

  // ==========================================================================
  // Channels
  // ==========================================================================

  for (genvar ch = 0; ch < N_DET; ch++) begin : g_chan
    bcy_readout_chan u_chan (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_time     (i_time),
        .i_frame    (frame_r),
        .i_edge     (edge_r[ch]),
        .i_zone     (i_zone_cfg[ch]),
        .i_pos      (i_pos),
        .i_vel      (i_vel),
        .i_cmd_valid(chan_accept[ch]),
        .i_cmd      (i_win_cmd),
        .o_free     (chan_free[ch]),
        .o_idle     (chan_idle[ch]),
        .i_abort    (i_abort),
        .o_dec_valid(o_dec_valid[ch]),
        .o_dec      (o_dec[ch]),
        .o_timeout  (chan_timeout[ch]),
        .o_count_inc(chan_count_inc[ch])
    );
  end

  // ==========================================================================
  // Photon counts
  // ==========================================================================

  zone_count_t [N_DET-1:0] zone_count_r;

  for (genvar ch = 0; ch < N_DET; ch++) begin : g_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        zone_count_r[ch] <= '0;
      end else if (chan_count_inc[ch]) begin
        zone_count_r[ch] <= zone_count_r[ch] + zone_count_t'(1);
      end
    end
  end

  assign o_zone_count = zone_count_r;

  // ==========================================================================
  // Timeout faults
  // ==========================================================================

  // A TIMEOUT window keeps its place from its post until the arbiter accepts
  // its fault, so a channel owes at most two. The timeout shows in the cycle
  // before the post and is loaded at once, so a free arbiter accepts it in
  // the tick of the post and the place is given up on the usual schedule.
  logic   [N_DET-1:0][OWED_W-1:0] owed_r;
  logic   [N_DET-1:0]             held_r;
  logic   [N_DET-1:0]             pending;
  logic   [N_DET-1:0]             take;
  logic                           fault_valid_r;
  fault_t                         fault_r;
  logic                           fault_load;
  logic                           fault_valid_nxt;
  fault_t                         fault_nxt;

  assign fault_load = !fault_valid_r || i_fault_ready;

  // Lowest channel first
  always_comb begin
    take            = '0;
    fault_valid_nxt = fault_valid_r && !i_fault_ready;
    fault_nxt       = fault_r;
    if (fault_load) begin
      for (int ch = N_DET - 1; ch >= 0; ch--) begin
        if (pending[ch]) begin
          take            = '0;
          take[ch]        = 1'b1;
          fault_valid_nxt = 1'b1;
          fault_nxt       = '{code: FLT_READOUT_TIMEOUT, index: FAULT_INDEX_W'(ch)};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r        <= '0;
      held_r        <= '0;
      fault_valid_r <= 1'b0;
      fault_r       <= '{code: FLT_READOUT_TIMEOUT, index: '0};
    end else begin
      for (int ch = 0; ch < N_DET; ch++) begin
        owed_r[ch] <= owed_r[ch] + OWED_W'(chan_timeout[ch]) - OWED_W'(take[ch]);
      end
      if (fault_load) begin
        held_r <= take;
      end
      fault_valid_r <= fault_valid_nxt;
      fault_r       <= fault_nxt;
    end
  end

  assign o_fault_valid = fault_valid_r;
  assign o_fault       = fault_r;

  // ==========================================================================
  // Window places
  // ==========================================================================

  // Places held by faults, before the acceptance of this cycle
  logic [N_DET-1:0][OWED_W-1:0] held_places;

  for (genvar ch = 0; ch < N_DET; ch++) begin : g_place
    assign pending[ch]     = (owed_r[ch] != '0) || chan_timeout[ch];
    assign held_places[ch] = owed_r[ch] + OWED_W'(held_r[ch]);

    always_comb begin
      unique case (held_places[ch])
        OWED_W'(0): place_free[ch] = chan_free[ch];
        OWED_W'(1): place_free[ch] = chan_idle[ch];
        default:    place_free[ch] = 1'b0;
      endcase
      unique case (held_places[ch])
        OWED_W'(1): place_on_accept[ch] = held_r[ch] && chan_free[ch];
        OWED_W'(2): place_on_accept[ch] = held_r[ch] && chan_idle[ch];
        default:    place_on_accept[ch] = 1'b0;
      endcase
    end
  end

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

  property p_no_accept_in_abort;
    @(posedge i_clk) i_rst_n && i_abort |-> !o_win_cmd_ready;
  endproperty
  a_no_accept_in_abort :
  assert property (p_no_accept_in_abort);

  property p_cmd_held;
    @(posedge i_clk) i_rst_n && i_win_cmd_valid && !o_win_cmd_ready && !i_abort |=>
      i_win_cmd_valid || i_abort;
  endproperty
  a_cmd_held :
  assert property (p_cmd_held);

  property p_fault_held;
    @(posedge i_clk) i_rst_n && o_fault_valid && !i_fault_ready |=> o_fault_valid && $stable(
        o_fault
    );
  endproperty
  a_fault_held :
  assert property (p_fault_held);

  for (genvar ch = 0; ch < N_DET; ch++) begin : g_owed_check
    property p_owed_no_wrap;
      @(posedge i_clk) i_rst_n && chan_timeout[ch] |-> (owed_r[ch] != '1);
    endproperty
    a_owed_no_wrap :
    assert property (p_owed_no_wrap);

    // Windows and held faults never take more than the two places
    property p_places_bound;
      @(posedge i_clk) i_rst_n |-> (32'(held_places[ch]) + 32'(!chan_free[ch]) + 32'(!chan_idle[ch])
          <= 2);
    endproperty
    a_places_bound :
    assert property (p_places_bound);

    property p_count_step;
      @(posedge i_clk) i_rst_n && $past(
          i_rst_n
      ) |-> (zone_count_r[ch] == $past(
          zone_count_r[ch]
      ) + zone_count_t'($past(
          chan_count_inc[ch]
      )));
    endproperty
    a_count_step :
    assert property (p_count_step);

    property p_count_from_edge;
      @(posedge i_clk) i_rst_n && !reset_began_r && chan_count_inc[ch] |-> $past(
          edge_r[ch]
      );
    endproperty
    a_count_from_edge :
    assert property (p_count_from_edge);

    property p_edge_single;
      @(posedge i_clk) i_rst_n && edge_r[ch] |=> !edge_r[ch];
    endproperty
    a_edge_single :
    assert property (p_edge_single);
  end
`endif

endmodule
