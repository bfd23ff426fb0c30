// ============================================================================
// bcy_cam_fifo.sv : camera record FIFO from i_cam_clk into i_clk
// ============================================================================

module bcy_cam_fifo #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned PTR_W   = ADDR_W + 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_cam_clk,
    input  logic               i_cam_rst_n,
    input  logic               i_cam_valid,
    output logic               o_cam_ready,
    input  logic [  WIDTH-1:0] i_cam_data,
    input  logic               i_clk,
    input  logic               i_rst_n,
    output logic               o_rd_valid,
    input  logic               i_rd_ready,
    output logic [  WIDTH-1:0] o_rd_data,
    output logic [COUNT_W-1:0] o_drop_count
);

  function automatic logic [PTR_W-1:0] to_gray(logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] from_gray(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] value;
    value[PTR_W-1] = gray[PTR_W-1];
    for (int b = PTR_W - 2; b >= 0; b--) begin
      value[b] = value[b+1] ^ gray[b];
    end
    return value;
  endfunction

  // Reset hand-off. Each side's reset raises its down flag, which holds
  // until the other side echoes it with its seen flag, so that no reset goes
  // unnoticed and no flag sent before the other side's reset is taken for
  // one sent after it. Then the core side requests the link and the camera
  // side acknowledges it.
  logic             core_req_r;
  logic             core_down_r;
  logic             core_seen_r;
  logic             cam_ack_r;
  logic             cam_down_r;
  logic             cam_seen_r;

  logic [PTR_W-1:0] wptr_r;
  logic [PTR_W-1:0] wgray_r;
  logic [PTR_W-1:0] rptr_r;
  logic [PTR_W-1:0] rgray_r;

  // ==========================================================================
  // Camera side
  // ==========================================================================

  logic [PTR_W-1:0] cam_rgray;
  logic             cam_req;
  logic             cam_core_down;
  logic             cam_core_seen;

  bcy_sync #(
      .WIDTH(PTR_W)
  ) u_cam_ptr_sync (
      .i_clk  (i_cam_clk),
      .i_rst_n(i_cam_rst_n),
      .i_async(rgray_r),
      .o_sync (cam_rgray)
  );

  bcy_sync #(
      .WIDTH(3)
  ) u_cam_flag_sync (
      .i_clk  (i_cam_clk),
      .i_rst_n(i_cam_rst_n),
      .i_async({core_req_r, core_down_r, core_seen_r}),
      .o_sync ({cam_req, cam_core_down, cam_core_seen})
  );

  logic             cam_open;
  logic             cam_full;
  logic             cam_clear;
  logic             push;
  logic [PTR_W-1:0] wptr_nxt;

  assign cam_open    = cam_ack_r && cam_req && !cam_down_r && !cam_core_down && !cam_core_seen;
  assign cam_full    = (wgray_r == {~cam_rgray[PTR_W-1:PTR_W-2], cam_rgray[PTR_W-3:0]});
  assign o_cam_ready = i_cam_rst_n && cam_open && !cam_full;
  assign push        = i_cam_valid && o_cam_ready;

  // While down, the pointer is cleared only once the core side has counted
  // the drop and echoed it. The flag synchronizers read zero for two cycles
  // after this side's reset, and the down flag masks that stale request.
  assign cam_clear   = i_cam_rst_n && (cam_down_r ? cam_core_seen : (!cam_req || cam_core_down));
  assign wptr_nxt    = cam_clear ? '0 : wptr_r + PTR_W'(push);

  always_ff @(posedge i_cam_clk) begin
    if (!i_cam_rst_n) begin
      cam_down_r <= 1'b1;
      cam_seen_r <= 1'b0;
      cam_ack_r  <= 1'b0;
    end else begin
      cam_seen_r <= cam_core_down;

      if (cam_core_seen) begin
        cam_down_r <= 1'b0;
      end

      if (!cam_req || cam_down_r || cam_core_down || cam_core_seen) begin
        cam_ack_r <= 1'b0;
      end else if (cam_rgray == wgray_r) begin
        cam_ack_r <= 1'b1;
      end
    end
  end

  // Kept through this side's reset, because a pointer cleared at the reset
  // edge could reach the core side before the down flag and be read there
  // as records or miscounted as drops
  always_ff @(posedge i_cam_clk) begin
    wptr_r  <= wptr_nxt;
    wgray_r <= to_gray(wptr_nxt);
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic             core_open;
  logic             pop;
  logic [PTR_W-1:0] rptr_nxt;

  bcy_ram_2c #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_wclk (i_cam_clk),
      .i_we   (push),
      .i_waddr(wptr_r[ADDR_W-1:0]),
      .i_wdata(i_cam_data),
      .i_rclk (i_clk),
      .i_re   (i_rst_n && core_req_r),
      .i_raddr(rptr_nxt[ADDR_W-1:0]),
      .o_rdata(o_rd_data)
  );

  // ==========================================================================
  // Core side
  // ==========================================================================

  localparam logic [1:0] QUIET_CYCLES = 2'd3;

  logic [PTR_W-1:0] core_wgray;
  logic             core_cam_ack;
  logic             core_cam_down;
  logic             core_cam_seen;

  bcy_sync #(
      .WIDTH(PTR_W)
  ) u_core_ptr_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(wgray_r),
      .o_sync (core_wgray)
  );

  bcy_sync #(
      .WIDTH(3)
  ) u_core_flag_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async({cam_ack_r, cam_down_r, cam_seen_r}),
      .o_sync ({core_cam_ack, core_cam_down, core_cam_seen})
  );

  logic               linked_r;
  logic [        1:0] quiet_r;
  logic               answer_r;
  logic [COUNT_W-1:0] drop_count_r;
  logic               core_quiet;
  logic               core_clear;
  logic               core_lost;
  logic [  PTR_W-1:0] held;

  // The link is lost when the camera side goes down, or when its
  // acknowledgment falls first, as the two flags can cross a cycle apart
  assign core_lost  = core_req_r && !answer_r && (core_cam_down || (linked_r && !core_cam_ack));
  assign core_open  = linked_r && !core_lost && !answer_r;
  assign o_rd_valid = i_rst_n && core_open && (core_wgray != rgray_r);
  assign pop        = o_rd_valid && i_rd_ready;

  assign core_quiet = !core_cam_ack && !core_cam_down && !core_cam_seen;
  assign core_clear = i_rst_n && !core_req_r && !answer_r && !core_down_r && !core_seen_r &&
                      core_quiet && (quiet_r == QUIET_CYCLES);
  assign rptr_nxt   = core_clear ? '0 : rptr_r + PTR_W'(pop);
  assign held       = from_gray(core_wgray) - rptr_r;

  // The request rises again only after the camera flags have read low in
  // two cycles running, as a camera reset drops the acknowledgment and
  // raises the down flag at one edge and the two can cross a cycle apart.
  // The count must reach three, because the flag synchronizer shows two
  // stale zeros after this side's reset.
  //
  // A lost link is answered one cycle after it is seen, because a record
  // written just before the camera reset can reach the write pointer's
  // synchronizer a cycle after the down flag, and the count must include it.
  // The down flag is echoed only after that, so the write pointer is
  // cleared only once the count is taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_req_r   <= 1'b0;
      core_down_r  <= 1'b1;
      core_seen_r  <= 1'b0;
      linked_r     <= 1'b0;
      quiet_r      <= '0;
      answer_r     <= 1'b0;
      drop_count_r <= '0;
    end else begin
      answer_r     <= core_lost;
      drop_count_r <= answer_r ? COUNT_W'(held) : '0;

      if (!core_quiet) begin
        quiet_r <= '0;
      end else if (quiet_r != QUIET_CYCLES) begin
        quiet_r <= quiet_r + 1'b1;
      end

      if (core_cam_seen) begin
        core_down_r <= 1'b0;
      end

      if (!core_cam_down) begin
        core_seen_r <= 1'b0;
      end else if (!core_lost && !answer_r) begin
        core_seen_r <= 1'b1;
      end

      if (answer_r) begin
        core_req_r <= 1'b0;
        linked_r   <= 1'b0;
      end else if (core_clear) begin
        core_req_r <= 1'b1;
      end else if (core_req_r && core_cam_ack && !core_cam_down) begin
        linked_r <= 1'b1;
      end
    end
  end

  // Kept through this side's reset and cleared only by the hand-off, because
  // a pointer cleared at the reset edge could reach the camera side while it
  // is still open and be taken there as room
  always_ff @(posedge i_clk) begin
    rptr_r  <= rptr_nxt;
    rgray_r <= to_gray(rptr_nxt);
  end

  assign o_drop_count = drop_count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "bcy_cam_fifo: depth %0d is not a power of two of at least 4", DEPTH);
  end

  logic [PTR_W-1:0] cam_used;
  logic             cam_waiting;
  logic             rd_waiting;
  logic             wgray_one_step;
  logic             rgray_one_step;

  assign cam_used       = wptr_r - from_gray(cam_rgray);
  assign cam_waiting    = i_cam_rst_n && i_cam_valid && !o_cam_ready;
  assign rd_waiting     = o_rd_valid && !i_rd_ready;
  assign wgray_one_step = $countones(wgray_r ^ to_gray(wptr_nxt)) <= 1;
  assign rgray_one_step = $countones(rgray_r ^ to_gray(rptr_nxt)) <= 1;

  // Camera port protocol. A camera reset may withdraw an offered record.
  property p_cam_held;
    @(posedge i_cam_clk) disable iff (!i_cam_rst_n)
    cam_waiting |=> !i_cam_rst_n || (i_cam_valid && $stable(
        i_cam_data
    ));
  endproperty
  a_cam_held :
  assert property (p_cam_held);

  // An offered record stays until taken, unless a camera reset drops it.
  // disable iff sees the reset released on its last edge, so the check
  // is also gated by the sampled i_rst_n.
  property p_rd_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && rd_waiting |=> !i_rst_n || core_lost || (o_rd_valid && $stable(
        o_rd_data
    ));
  endproperty
  a_rd_held :
  assert property (p_rd_held);

  property p_no_push_full;
    @(posedge i_cam_clk) disable iff (!i_cam_rst_n) push |-> cam_used < PTR_W'(DEPTH);
  endproperty
  a_no_push_full :
  assert property (p_no_push_full);

  property p_no_pop_empty;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> held != '0;
  endproperty
  a_no_pop_empty :
  assert property (p_no_pop_empty);

  // Pointers move one Gray step at a time while their side is open
  property p_wgray_step;
    @(posedge i_cam_clk) disable iff (!i_cam_rst_n) cam_open |-> wgray_one_step;
  endproperty
  a_wgray_step :
  assert property (p_wgray_step);

  property p_rgray_step;
    @(posedge i_clk) disable iff (!i_rst_n) core_open |-> rgray_one_step;
  endproperty
  a_rgray_step :
  assert property (p_rgray_step);

  property p_held_bound;
    @(posedge i_clk) disable iff (!i_rst_n) core_open |-> held <= PTR_W'(DEPTH);
  endproperty
  a_held_bound :
  assert property (p_held_bound);
`endif

endmodule
