// ============================================================================
// bcy_seq_cam.sv : correction window numbers and result waits
// ============================================================================

module bcy_seq_cam
  import bcy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    // Decode and execute
    input  lane_t        i_decode_lane,
    input  win_num_t     i_decode_back,
    input  logic         i_decode_new,
    input  logic         i_exec_load,
    input  logic         i_exec_valid,
    input  logic         i_exec_fresh,
    input  logic         i_exec_window,
    input  logic         i_exec_wait,
    input  logic         i_window_push,
    output lane_t        o_exec_lane,
    output win_num_t     o_exec_window,
    output logic         o_result_decided,
    output logic         o_result_lost,
    output cam_outcome_e o_result,

    // Lane result entries
    input win_num_t     [N_LANES-1:0][N_RESULT_SLOTS-1:0] i_cam_windows,
    input cam_outcome_e [N_LANES-1:0][N_RESULT_SLOTS-1:0] i_cam_outcomes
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

  win_num_t [N_LANES-1:0]               last_window_r;
  logic     [N_LANES-1:0][ISSUED_W-1:0] issued_r;
  lane_t                                exec_lane_r;
  win_num_t                             exec_window_r;

  // Numbers run on from reset, and only the issued counts restart with a run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_window_r <= '0;
    end else if (i_window_push) begin
      last_window_r[exec_lane_r] <= exec_window_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else if (i_start) begin
      issued_r <= '0;
    end else if (i_window_push) begin
      issued_r[exec_lane_r] <= issued_after(issued_r[exec_lane_r]);
    end
  end

  // ==========================================================================
  // Named window in decode
  // ==========================================================================

  logic                    exec_new;
  logic                    exec_same_lane;
  win_num_t                decode_latest;
  logic     [ISSUED_W-1:0] decode_issued;
  win_num_t                decode_window;
  logic                    decode_unmarked;

  assign exec_new       = i_exec_valid && i_exec_window;
  assign exec_same_lane = exec_new && (exec_lane_r == i_decode_lane);

  // A CAM_WINDOW in execute on the same lane is forwarded. Decode loads only
  // when execute retires, so the forwarded window has been taken by then.
  always_comb begin
    if (exec_same_lane) begin
      decode_latest = exec_window_r;
      decode_issued = issued_after(issued_r[i_decode_lane]);
    end else begin
      decode_latest = last_window_r[i_decode_lane];
      decode_issued = issued_r[i_decode_lane];
    end
    if (i_decode_new) begin
      decode_window = decode_latest + WIN_NUM_W'(1);
    end else begin
      decode_window = decode_latest - i_decode_back;
    end
  end

  // The entry of a window taken in the load cycle shows it one cycle later
  assign decode_unmarked = exec_same_lane && (exec_window_r == decode_window);

  // ==========================================================================
  // Named window in execute
  // ==========================================================================

  logic exec_seen_r;
  logic exec_lost_r;

  always_ff @(posedge i_clk) begin
    if (i_exec_load) begin
      exec_lane_r   <= i_decode_lane;
      exec_window_r <= decode_window;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_exec_load) begin
      exec_seen_r <= !decode_unmarked;
      exec_lost_r <= (i_decode_back >= WIN_NUM_W'(decode_issued));
    end else begin
      exec_seen_r <= 1'b1;
    end
  end

  assign o_exec_lane   = exec_lane_r;
  assign o_exec_window = exec_window_r;

  // ==========================================================================
  // Result lookup and wait
  // ==========================================================================

  // Registered for the instruction entering execute and for the one held
  // there, as for the readout entries
  win_num_t     decode_entry_window_r;
  cam_outcome_e decode_entry_outcome_r;
  win_num_t     held_entry_window_r;
  cam_outcome_e held_entry_outcome_r;
  win_num_t     entry_window;
  cam_outcome_e entry_outcome;
  logic         result_match;
  logic         result_final;

  always_ff @(posedge i_clk) begin
    decode_entry_window_r  <= i_cam_windows[i_decode_lane][decode_window[RESULT_SLOT_W-1:0]];
    decode_entry_outcome_r <= i_cam_outcomes[i_decode_lane][decode_window[RESULT_SLOT_W-1:0]];
    held_entry_window_r    <= i_cam_windows[exec_lane_r][exec_window_r[RESULT_SLOT_W-1:0]];
    held_entry_outcome_r   <= i_cam_outcomes[exec_lane_r][exec_window_r[RESULT_SLOT_W-1:0]];
  end

  assign entry_window     = i_exec_fresh ? decode_entry_window_r : held_entry_window_r;
  assign entry_outcome    = i_exec_fresh ? decode_entry_outcome_r : held_entry_outcome_r;
  assign result_match     = (entry_window == exec_window_r);
  assign result_final     = (entry_outcome >= CAM_APPLIED);

  assign o_result_lost    = exec_lost_r || (exec_seen_r && !result_match);
  assign o_result_decided = exec_seen_r && !o_result_lost && result_final;
  assign o_result         = entry_outcome;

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

  property p_window_number_step;
    @(posedge i_clk) disable iff (!i_rst_n) i_window_push |->
      (exec_window_r == last_window_r[exec_lane_r] + WIN_NUM_W'(1));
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

  property p_push_in_execute;
    @(posedge i_clk) disable iff (!i_rst_n) i_window_push |-> i_exec_valid && i_exec_window;
  endproperty
  a_push_in_execute :
  assert property (p_push_in_execute);

  // A wait issues nothing, so its window keeps its entry until it resolves
  property p_seen_entry_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_exec_valid && i_exec_wait && exec_seen_r && !exec_lost_r |-> result_match;
  endproperty
  a_seen_entry_held :
  assert property (p_seen_entry_held);

  property p_wait_kept;
    @(posedge i_clk) disable iff (!i_rst_n)
      !reset_began_r && i_exec_valid && i_exec_wait && !i_exec_fresh |-> $stable(
        exec_lost_r
    );
  endproperty
  a_wait_kept :
  assert property (p_wait_kept);
`endif

endmodule
