// ============================================================================
// bcy_seq_window.sv : window numbers, references and result waits
// ============================================================================

module bcy_seq_window
  import bcy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_abort,

    // Decode and execute
    // Only the opcode and the channel and back-reference fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  instr_t               i_decode_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_exec_load,
    input  logic                 i_exec_valid,
    input  logic                 i_exec_fresh,
    input  logic                 i_exec_window,
    input  logic                 i_exec_wait,
    input  logic                 i_exec_arm,
    input  logic                 i_window_push,
    output logic     [DET_W-1:0] o_exec_channel,
    output win_num_t             o_exec_window,
    output win_ref_t             o_exec_ref_next,
    output logic                 o_result_decided,
    output logic                 o_result_lost,
    output result_e              o_result,

    // Window buffer entries as marks
    input win_mark_t i_win_head,
    input win_mark_t i_win_skid,
    input logic      i_win_accept,

    // Lane buffer
    input  logic      i_lane_head_valid,
    input  lane_cmd_t i_lane_head,
    input  logic      i_lane_skid_valid,
    input  lane_cmd_t i_lane_skid,
    output lane_cmd_t o_lane_head_next,
    output lane_cmd_t o_lane_skid_next,

    // Result file
    input result_t [N_DET-1:0][N_RESULT_SLOTS-1:0] i_results
);

  localparam int unsigned ISSUED_W = $clog2(N_RESULT_SLOTS + 1);

  function automatic logic [ISSUED_W-1:0] issued_after(input logic [ISSUED_W-1:0] issued);
    if (issued == ISSUED_W'(N_RESULT_SLOTS)) begin
      return issued;
    end
    return issued + ISSUED_W'(1);
  endfunction

  // ==========================================================================
  // Window numbers and issued counts
  // ==========================================================================

  logic     [N_DET-1:0][WIN_NUM_W-1:0] last_window_r;
  logic     [N_DET-1:0][ ISSUED_W-1:0] issued_r;
  logic     [DET_W-1:0]                exec_channel_r;
  win_num_t                            exec_window_r;

  // Numbers run on from reset through every CTRL.RUN, and only the issued
  // counts restart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_window_r <= '0;
    end else if (i_window_push) begin
      last_window_r[exec_channel_r] <= exec_window_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else if (i_start) begin
      issued_r <= '0;
    end else if (i_window_push) begin
      issued_r[exec_channel_r] <= issued_after(issued_r[exec_channel_r]);
    end
  end

  // ==========================================================================
  // Named window in decode
  // ==========================================================================

  logic                    decode_arm;
  logic                    decode_new;
  logic                    exec_new;
  logic     [   DET_W-1:0] decode_channel;
  win_num_t                decode_back;
  win_num_t                decode_latest;
  logic     [ISSUED_W-1:0] decode_issued;
  win_num_t                decode_window;
  logic                    decode_buffered;

  assign decode_arm = (i_decode_instr.opcode == OP_LANE_ARM);
  assign decode_new = (i_decode_instr.opcode == OP_WINDOW);
  assign exec_new   = i_exec_valid && i_exec_window;

  // The latest window number and the issued count forward a WINDOW in
  // execute on the same channel
  always_comb begin
    if (decode_arm) begin
      decode_channel = i_decode_instr.f_d[DET_W-1:0];
      decode_back    = i_decode_instr.f_e;
    end else begin
      decode_channel = i_decode_instr.f_a[DET_W-1:0];
      decode_back    = i_decode_instr.f_c;
    end
    if (exec_new && (exec_channel_r == decode_channel)) begin
      decode_latest = exec_window_r;
      decode_issued = issued_after(issued_r[decode_channel]);
    end else begin
      decode_latest = last_window_r[decode_channel];
      decode_issued = issued_r[decode_channel];
    end
    if (decode_new) begin
      decode_window = decode_latest + WIN_NUM_W'(1);
    end else begin
      decode_window = decode_latest - decode_back;
    end
  end

  // A named window still in the window buffer, or entering it from execute
  // in this cycle, has not been seen to leave
  assign decode_buffered =
      (exec_new && (exec_channel_r == decode_channel) && (exec_window_r == decode_window)) ||
      (i_win_head.valid &&
       (i_win_head.channel == decode_channel) && (i_win_head.window == decode_window)) ||
      (i_win_skid.valid &&
       (i_win_skid.channel == decode_channel) && (i_win_skid.window == decode_window));

  // ==========================================================================
  // Named window in execute
  // ==========================================================================

  win_mark_t mark_r;
  logic      exec_seen_r;
  logic      exec_lost_r;
  win_ref_t  exec_ref;
  win_ref_t  exec_ref_next;

  always_ff @(posedge i_clk) begin
    if (i_exec_load) begin
      exec_channel_r <= decode_channel;
      exec_window_r  <= decode_window;
    end
  end

  assign exec_ref = '{
          channel: exec_channel_r,
          window: exec_window_r,
          seen: exec_seen_r,
          lost: exec_lost_r
      };
  assign exec_ref_next = follow_mark(exec_ref, mark_r);

  always_ff @(posedge i_clk) begin
    if (i_exec_load) begin
      exec_seen_r <= !decode_buffered;
      exec_lost_r <= (decode_back >= WIN_NUM_W'(decode_issued));
    end else begin
      exec_seen_r <= exec_ref_next.seen;
      exec_lost_r <= exec_ref_next.lost;
    end
  end

  assign o_exec_channel  = exec_channel_r;
  assign o_exec_window   = exec_window_r;
  assign o_exec_ref_next = exec_ref_next;

  // ==========================================================================
  // Pending marks
  // ==========================================================================

  // Holders follow each mark one cycle after the accept, when the result
  // file shows it, so a reference and the registered entry lookup agree
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r.valid <= 1'b0;
    end else begin
      mark_r.valid <= i_win_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    mark_r.channel <= i_win_head.channel;
    mark_r.window  <= i_win_head.window;
  end

  assign o_lane_head_next = follow_arm(i_lane_head, mark_r);
  assign o_lane_skid_next = follow_arm(i_lane_skid, mark_r);

  // ==========================================================================
  // Result lookup and wait
  // ==========================================================================

  // The entry is registered once for the instruction entering execute and
  // once for the one held there, so a wait sees a broadcast one cycle after
  // it lands
  result_t decode_result_r;
  result_t held_result_r;
  result_t exec_result;
  logic    result_match;
  logic    result_final;

  always_ff @(posedge i_clk) begin
    decode_result_r <= i_results[decode_channel][decode_window[RESULT_SLOT_W-1:0]];
    held_result_r   <= i_results[exec_channel_r][exec_window_r[RESULT_SLOT_W-1:0]];
  end

  assign exec_result = i_exec_fresh ? decode_result_r : held_result_r;
  assign result_match = (exec_result.window == exec_window_r);
  assign result_final = (exec_result.result >= RES_BRIGHT) && (exec_result.result <= RES_ABORTED);

  assign o_result_lost = exec_lost_r || (exec_seen_r && !result_match);
  assign o_result_decided = exec_seen_r && !o_result_lost && result_final;
  assign o_result = exec_result.result;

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

  function automatic logic on_its_way(input win_mark_t named, input win_mark_t head,
                                      input win_mark_t skid, input win_mark_t mark);
    return named.valid && (
        (head.valid && (head.channel == named.channel) && (head.window == named.window)) ||
        (skid.valid && (skid.channel == named.channel) && (skid.window == named.window)) ||
        (mark.valid && (mark.channel == named.channel) && (mark.window == named.window)));
  endfunction

  win_mark_t exec_tag;
  win_mark_t lane_head_tag;
  win_mark_t lane_skid_tag;
  logic      exec_on_its_way;
  logic      lane_head_on_its_way;
  logic      lane_skid_on_its_way;

  assign exec_tag = '{valid: 1'b1, channel: exec_channel_r, window: exec_window_r};
  assign lane_head_tag = '{
          valid: 1'b1,
          channel: i_lane_head.arm.channel,
          window: i_lane_head.arm.window
      };
  assign lane_skid_tag = '{
          valid: 1'b1,
          channel: i_lane_skid.arm.channel,
          window: i_lane_skid.arm.window
      };

  assign exec_on_its_way = on_its_way(exec_tag, i_win_head, i_win_skid, mark_r);
  assign lane_head_on_its_way = on_its_way(lane_head_tag, i_win_head, i_win_skid, mark_r);
  assign lane_skid_on_its_way = on_its_way(lane_skid_tag, i_win_head, i_win_skid, mark_r);

  // A named window is on its way out of the window buffer exactly while its
  // holder has not seen it leave. An abort empties the buffers at once.
  property p_exec_seen;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort)
      i_exec_valid && (i_exec_wait || i_exec_arm) && !exec_lost_r |->
        (exec_seen_r == !exec_on_its_way);
  endproperty
  a_exec_seen :
  assert property (p_exec_seen);

  property p_lane_head_seen;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort)
      i_lane_head_valid && (i_lane_head.op == LCMD_ARM) && !i_lane_head.arm.lost |->
        (i_lane_head.arm.seen == !lane_head_on_its_way);
  endproperty
  a_lane_head_seen :
  assert property (p_lane_head_seen);

  property p_lane_skid_seen;
    @(posedge i_clk) disable iff (!i_rst_n || i_abort)
      i_lane_skid_valid && (i_lane_skid.op == LCMD_ARM) && !i_lane_skid.arm.lost |->
        (i_lane_skid.arm.seen == !lane_skid_on_its_way);
  endproperty
  a_lane_skid_seen :
  assert property (p_lane_skid_seen);

  // Once seen, the entry holds the named window until a later one takes it
  property p_seen_entry_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_exec_valid && i_exec_wait && exec_seen_r && !exec_lost_r |-> result_match;
  endproperty
  a_seen_entry_held :
  assert property (p_seen_entry_held);

  // A wait is lost only at issue, because the window four after the named
  // one is not issued before the wait ends
  property p_wait_kept;
    @(posedge i_clk) disable iff (!i_rst_n)
      !reset_began_r && i_exec_valid && i_exec_wait && !i_exec_fresh |-> $stable(
        exec_lost_r
    );
  endproperty
  a_wait_kept :
  assert property (p_wait_kept);

  property p_window_number_step;
    @(posedge i_clk) disable iff (!i_rst_n) i_window_push |->
      (exec_window_r == last_window_r[exec_channel_r] + WIN_NUM_W'(1));
  endproperty
  a_window_number_step :
  assert property (p_window_number_step);

  property p_window_numbers_kept;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_window_push |=> $stable(
        last_window_r
    );
  endproperty
  a_window_numbers_kept :
  assert property (p_window_numbers_kept);

  property p_issued_restart;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_start |=> (issued_r == '0);
  endproperty
  a_issued_restart :
  assert property (p_issued_restart);
`endif

endmodule
