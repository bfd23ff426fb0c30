// ============================================================================
// bcy_cam_fifo_props.sv : camera FIFO order, drops and latency
// ============================================================================

module bcy_cam_fifo_props #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned PTR_W   = $clog2(DEPTH) + 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_cam_clk,
    input logic               i_cam_rst_n,
    input logic               i_cam_valid,
    input logic               i_cam_ready,
    input logic [  WIDTH-1:0] i_cam_data,
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_rd_valid,
    input logic               i_rd_ready,
    input logic [  WIDTH-1:0] i_rd_data,
    input logic [COUNT_W-1:0] i_drop_count,
    // Unit state that marks drops, and the start state of the idle proof
    input logic               i_cam_open,
    input logic               i_core_open,
    input logic               i_cam_clear,
    input logic               i_core_clear,
    input logic               i_answer,
    input logic               i_core_req,
    input logic               i_core_down,
    input logic               i_core_seen,
    input logic               i_linked,
    input logic               i_cam_ack,
    input logic               i_cam_down,
    input logic               i_cam_seen,
    input logic [  PTR_W-1:0] i_wptr,
    input logic [  PTR_W-1:0] i_wgray,
    input logic [  PTR_W-1:0] i_rptr,
    input logic [  PTR_W-1:0] i_rgray
);

  // Record numbers wrap at 2^INDEX_W. Comparisons take the difference, so
  // a run needs fewer than 2^(INDEX_W-1) records in flight, and as many
  // between the camera-side and core-side drop marks.
`ifdef FORMAL
  localparam int unsigned INDEX_W = 7;
`else
  localparam int unsigned INDEX_W = 16;
`endif
  localparam int unsigned AGE_W = 2;
  localparam int unsigned LATENCY_MIN = 2;
  localparam int unsigned LATENCY_MAX = 3;
  localparam int unsigned ROOM_AGE = 3;

  typedef logic [INDEX_W-1:0] index_t;

  function automatic logic later(index_t a, index_t b);
    index_t diff;
    diff = a - b;
    return (diff != '0) && !diff[INDEX_W-1];
  endfunction

  logic push;
  logic pop;

  assign push = i_cam_valid && i_cam_ready;
  assign pop  = i_rd_valid && i_rd_ready;

  // ==========================================================================
  // Record numbers
  // ==========================================================================

  // Every accepted record takes the next number. The core side expects the
  // record numbered taken, which moves past a record when it is read or
  // dropped. A core reset drops every record accepted before it. A
  // camera-side drop is kept on that side, and the later of the two marks is
  // the next record due.
  index_t pushed_r = '0;
  index_t read_next_r = '0;
  index_t cam_skip_r = '0;
  index_t taken;
  index_t in_flight;

  assign taken     = later(cam_skip_r, read_next_r) ? cam_skip_r : read_next_r;
  assign in_flight = pushed_r - taken;

  always_ff @(posedge i_cam_clk) begin
    if (push) begin
      pushed_r <= pushed_r + 1'b1;
    end
    if (i_cam_clear) begin
      cam_skip_r <= pushed_r;
    end
  end

  logic [COUNT_W-1:0] drop_expect_r = '0;
  logic               reset_down_r = 1'b0;

  // A core reset holds the request low until the camera side has cleared
  // its pointer, and only that clear may lose records uncounted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_down_r <= 1'b1;
    end else if (i_core_clear) begin
      reset_down_r <= 1'b0;
    end

    if (!i_rst_n || i_answer) begin
      read_next_r <= pushed_r;
    end else if (pop) begin
      read_next_r <= taken + 1'b1;
    end

    if (i_rst_n && i_answer) begin
      drop_expect_r <= COUNT_W'(in_flight);
    end else begin
      drop_expect_r <= '0;
    end
  end

  // ==========================================================================
  // Watched record
  // ==========================================================================

  // The proof watches any one record, chosen by a free input of its
  // wrapper. In simulation a new record is watched at random once the last
  // one is gone.
  logic watch_pick;

`ifdef FORMAL
  assign watch_pick = bcy_cam_fifo_env.i_watch;
`else
  logic [15:0] lfsr_r = 16'h5a3c;

  always_ff @(posedge i_cam_clk) begin
    lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
  end

  assign watch_pick = lfsr_r[0];
`endif

  logic               watch_r = 1'b0;
  index_t             watch_index_r;
  logic   [WIDTH-1:0] watch_data_r;
  logic               watch_cam_reset_r;
  logic               watch_gone;
  logic               watch_start;

  assign watch_gone  = later(taken, watch_index_r);
  assign watch_start = push && watch_pick && (!watch_r || watch_gone);

  always_ff @(posedge i_cam_clk) begin
    if (watch_start) begin
      watch_r           <= 1'b1;
      watch_index_r     <= pushed_r;
      watch_data_r      <= i_cam_data;
      watch_cam_reset_r <= 1'b0;
    end else if (!i_cam_rst_n) begin
      watch_cam_reset_r <= 1'b1;
    end
  end

  // Core cycles since the watched record was taken, and whether the core
  // side has been closed since. Records taken while a core reset is still
  // on its way to the camera side are dropped there, so the latency holds
  // only for a record that finds the core side open throughout.
  logic               watch_pushed;
  logic               watch_due;
  index_t             watch_seen_r;
  logic               watch_seen_valid_r = 1'b0;
  logic   [AGE_W-1:0] watch_age_r;
  logic               watch_closed_r;

  assign watch_pushed = watch_r && later(pushed_r, watch_index_r);
  assign watch_due    = watch_pushed && !later(taken, watch_index_r);

  always_ff @(posedge i_clk) begin
    if (watch_pushed && (!watch_seen_valid_r || (watch_seen_r != watch_index_r))) begin
      watch_seen_valid_r <= 1'b1;
      watch_seen_r       <= watch_index_r;
      watch_age_r        <= AGE_W'(1);
      watch_closed_r     <= !i_rst_n || !i_core_open;
    end else begin
      if (watch_age_r != '1) begin
        watch_age_r <= watch_age_r + 1'b1;
      end
      if (!i_rst_n || !i_core_open) begin
        watch_closed_r <= 1'b1;
      end
    end
  end

  logic watch_at_head;
  logic watch_timed;
  logic watch_undisturbed;

  assign watch_at_head     = watch_due && (taken == watch_index_r);
  assign watch_timed       = watch_seen_valid_r && (watch_seen_r == watch_index_r);
  assign watch_undisturbed = !watch_cam_reset_r && !watch_closed_r;

  // ==========================================================================
  // Room on the camera side
  // ==========================================================================

  logic [1:0] room_age_r = '0;

  always_ff @(posedge i_cam_clk) begin
    if (push || (32'(in_flight) >= DEPTH)) begin
      room_age_r <= '0;
    end else if (room_age_r != 2'(ROOM_AGE)) begin
      room_age_r <= room_age_r + 1'b1;
    end
  end

  // ==========================================================================
  // Start states
  // ==========================================================================

`ifdef FORMAL
  logic       init_r;
  logic [7:0] init_unused;

  bcy_global_step u_step (
      .i_value('0),
      .o_last (init_unused),
      .o_first(init_r)
  );

`ifdef BCY_CAM_FIFO_IDLE
  // Both sides open and empty, at any pointer value
  always_comb begin
    if (init_r) begin
      assume (i_core_req && i_linked && i_cam_ack && !i_cam_down && !i_answer && !i_core_down &&
              !i_core_seen && !i_cam_seen);
      assume (i_wptr == i_rptr && i_wgray == (i_wptr ^ (i_wptr >> 1)) && i_rgray == i_wgray);
      assume (i_drop_count == '0);
    end
  end
`else
  always_comb begin
    if (init_r) begin
      assume (!i_cam_rst_n && !i_rst_n);
    end
  end
`endif
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef FORMAL
  // Nothing is read that was not written, read before or dropped
  a_no_extra :
  assert property (@(posedge i_clk) !pop || later(pushed_r, taken));

  // Records leave in order, each with its own data
  a_order :
  assert property (@(posedge i_clk) !(pop && watch_at_head) || (i_rd_data == watch_data_r));

  // Every record dropped by a camera reset is counted, exactly
  a_drop_count :
  assert property (@(posedge i_clk) !i_rst_n || (i_drop_count == drop_expect_r));

  // The camera side drops records only after a core reset
  a_no_silent_drop :
  assert property (@(posedge i_cam_clk) !i_cam_clear || (in_flight == '0) || reset_down_r);

  a_no_overflow :
  assert property (@(posedge i_cam_clk) !push || (32'(in_flight) < DEPTH));

  a_latency_min :
  assert property (@(posedge i_clk) !(pop && watch_at_head) || (watch_timed && (watch_age_r >= AGE_W'(LATENCY_MIN))));

  a_latency_max :
  assert property (@(posedge i_clk)
      !(i_rst_n && watch_due && watch_timed && watch_undisturbed && (watch_age_r >= AGE_W'(LATENCY_MAX))) || i_rd_valid);

  a_room_returns :
  assert property (@(posedge i_cam_clk)
      !(i_cam_rst_n && i_cam_open && (room_age_r == 2'(ROOM_AGE))) || i_cam_ready);
`else
  a_no_extra :
  assert property (@(posedge i_clk) pop |-> later(pushed_r, taken));

  a_order :
  assert property (@(posedge i_clk) pop && watch_at_head |-> i_rd_data == watch_data_r);

  a_drop_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_count == drop_expect_r);

  a_no_silent_drop :
  assert property (@(posedge i_cam_clk) i_cam_clear |-> (in_flight == '0) || reset_down_r);

  a_no_overflow :
  assert property (@(posedge i_cam_clk) push |-> 32'(in_flight) < DEPTH);

  a_latency_min :
  assert property (@(posedge i_clk) pop && watch_at_head |-> watch_timed && (watch_age_r >= AGE_W'(LATENCY_MIN)));

  a_latency_max :
  assert property (@(posedge i_clk)
      i_rst_n && watch_due && watch_timed && watch_undisturbed && (watch_age_r >= AGE_W'(LATENCY_MAX)) |-> i_rd_valid);

  a_room_returns :
  assert property (@(posedge i_cam_clk)
      i_cam_rst_n && i_cam_open && (room_age_r == 2'(ROOM_AGE)) |-> i_cam_ready);
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Records taken after a reset in mid-traffic are read, for either side
  logic   cam_reset_seen_r = 1'b0;
  logic   core_reset_seen_r = 1'b0;
  index_t cam_reset_mark_r;
  index_t core_reset_mark_r;

  always_ff @(posedge i_cam_clk) begin
    if (!i_cam_rst_n && i_cam_open) begin
      cam_reset_seen_r <= 1'b1;
      cam_reset_mark_r <= pushed_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n && i_core_open) begin
      core_reset_seen_r <= 1'b1;
      core_reset_mark_r <= pushed_r;
    end
  end

  c_drop_counted :
  cover property (@(posedge i_clk) i_drop_count != '0);

  c_read_after_cam_reset :
  cover property (@(posedge i_clk) pop && cam_reset_seen_r && !later(cam_reset_mark_r, taken));

  c_read_after_core_reset :
  cover property (@(posedge i_clk) pop && core_reset_seen_r && !later(core_reset_mark_r, taken));

endmodule

bind bcy_cam_fifo bcy_cam_fifo_props #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_cam_fifo_props (
    .i_cam_clk   (i_cam_clk),
    .i_cam_rst_n (i_cam_rst_n),
    .i_cam_valid (i_cam_valid),
    .i_cam_ready (o_cam_ready),
    .i_cam_data  (i_cam_data),
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rd_valid  (o_rd_valid),
    .i_rd_ready  (i_rd_ready),
    .i_rd_data   (o_rd_data),
    .i_drop_count(o_drop_count),
    .i_cam_open  (cam_open),
    .i_core_open (core_open),
    .i_cam_clear (cam_clear),
    .i_core_clear(core_clear),
    .i_answer    (answer_r),
    .i_core_req  (core_req_r),
    .i_core_down (core_down_r),
    .i_core_seen (core_seen_r),
    .i_linked    (linked_r),
    .i_cam_ack   (cam_ack_r),
    .i_cam_down  (cam_down_r),
    .i_cam_seen  (cam_seen_r),
    .i_wptr      (wptr_r),
    .i_wgray     (wgray_r),
    .i_rptr      (rptr_r),
    .i_rgray     (rgray_r)
);
