// ============================================================================
// bcy_cam.sv : camera correction unit
// ============================================================================

module bcy_cam
  import bcy_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input frame_time_t i_time,

    // camera port
    input  logic     i_cam_clk,
    input  logic     i_cam_rst_n,
    input  logic     i_cam_valid,
    output logic     o_cam_ready,
    input  cam_rec_t i_cam_data,

    // configuration, applied at a frame boundary
    input logic [GAIN_W-1:0] i_gain,
    input pos_t              i_err_max,
    input pos_t              i_trim_max,
    input pos_t              i_trim_step,

    // software target write
    input logic  i_target_wr_valid,
    input lane_t i_target_wr_lane,
    input pos_t  i_target_wr_value,

    // correction window from the sequencer
    input  logic     i_win_valid,
    output logic     o_win_ready,
    input  cam_win_t i_win,

    // lane status from lane control
    input logic  [N_LANES-1:0] i_lane_correctable,
    input logic  [N_LANES-1:0] i_lane_correcting,
    input logic  [N_LANES-1:0] i_lane_step,
    input logic  [N_LANES-1:0] i_lane_play_done,
    input logic  [N_LANES-1:0] i_lane_leave,
    input logic  [N_LANES-1:0] i_lane_clear,
    input logic                i_split_valid,
    input lane_t               i_split_from,
    input lane_t               i_split_to,
    input logic                i_abort,

    // planned positions
    input pos_t [N_LANES-1:0] i_lane_pos,

    // trims
    output pos_t [N_LANES-1:0] o_trim,
    output pos_t [N_LANES-1:0] o_target,
    output logic [N_LANES-1:0] o_trim_differs,

    // results, faults and counts
    output logic                            o_result_valid,
    output cam_result_t                     o_result,
    output logic                            o_fault_valid,
    output fault_t                          o_fault,
    input  logic                            i_fault_ready,
    output logic        [EVENT_COUNT_W-1:0] o_stray_count,
    output logic        [EVENT_COUNT_W-1:0] o_drop_count
);

  localparam int unsigned N_KINDS = 4;
  localparam int unsigned KIND_REJECTED = 0;
  localparam int unsigned KIND_REFUSED = 1;
  localparam int unsigned KIND_TIMEOUT = 2;
  localparam int unsigned KIND_STRAY = 3;
  localparam fault_e [N_KINDS-1:0] KIND_CODES = {
    FLT_CAM_STRAY, FLT_CAM_TIMEOUT, FLT_CAM_REFUSED, FLT_CAM_REJECTED
  };

  typedef logic [EVENT_COUNT_W-1:0] count_t;

  // ==========================================================================
  // Record FIFO
  // ==========================================================================

  logic                      rd_valid;
  logic     [ CAM_REC_W-1:0] rd_data;
  logic     [CAM_DROP_W-1:0] fifo_drops;
  cam_rec_t                  record;

  bcy_cam_fifo #(
      .WIDTH(CAM_REC_W),
      .DEPTH(CAM_FIFO_DEPTH)
  ) u_fifo (
      .i_cam_clk   (i_cam_clk),
      .i_cam_rst_n (i_cam_rst_n),
      .i_cam_valid (i_cam_valid),
      .o_cam_ready (o_cam_ready),
      .i_cam_data  (i_cam_data),
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_rd_valid  (rd_valid),
      .i_rd_ready  (1'b1),
      .o_rd_data   (rd_data),
      .o_drop_count(fifo_drops)
  );

  assign record = cam_rec_t'(rd_data);

  // Reserved record bits are ignored
  logic unused_inputs;
  assign unused_inputs = ^{record.reserved, i_time.tick, i_time.fanout};

  // ==========================================================================
  // Record match
  // ==========================================================================

  logic     [N_LANES-1:0] lane_open;
  win_num_t [N_LANES-1:0] lane_window;
  logic                   match;
  logic     [N_LANES-1:0] rec_take;
  logic                   stray;

  assign match = rd_valid && !i_abort && lane_open[record.lane]
               && (lane_window[record.lane] == record.window);
  assign stray = rd_valid && !match;

  always_comb begin
    rec_take = '0;
    rec_take[record.lane] = match;
  end

  // ==========================================================================
  // Window and target decode
  // ==========================================================================

  logic [N_LANES-1:0] lane_idle;
  logic [N_LANES-1:0] win_take;
  logic [N_LANES-1:0] target_wr;
  logic [N_LANES-1:0] split_load;
  logic [N_LANES-1:0] sample_pulse;

  assign o_win_ready = i_rst_n && lane_idle[i_win.lane];

  always_comb begin
    win_take = '0;
    target_wr = '0;
    split_load = '0;
    win_take[i_win.lane] = i_win_valid && o_win_ready;
    target_wr[i_target_wr_lane] = i_target_wr_valid;
    split_load[i_split_to] = i_split_valid && i_time.sample;
  end

  assign sample_pulse = {N_LANES{i_time.sample}};

  // ==========================================================================
  // Lanes
  // ==========================================================================

  logic         [N_LANES-1:0]              issue;
  logic         [N_LANES-1:0]              issue_refuse;
  logic         [N_LANES-1:0]              issue_found;
  logic signed  [N_LANES-1:0][CAM_M_W-1:0] issue_m;
  logic                                    early_valid;
  lane_t                                   early_lane;
  cam_outcome_e                            early_outcome;
  logic                                    write_valid;
  lane_t                                   write_lane;
  pos_t                                    write_target;
  logic                                    write_clamped;
  logic         [N_LANES-1:0]              result_valid;
  cam_result_t  [N_LANES-1:0]              result;
  logic         [N_LANES-1:0]              result_pop;
  logic         [N_KINDS-1:0][N_LANES-1:0] fault_req;

  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    bcy_cam_lane #(
        .LANE(l)
    ) u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_phase         (i_time.phase),
        .i_sample        (i_time.sample),
        .i_abort         (i_abort),
        .i_trim_max      (i_trim_max),
        .i_trim_step     (i_trim_step),
        .i_win_take      (win_take[l]),
        .i_win_number    (i_win.window),
        .i_win_length    (i_win.length),
        .o_idle          (lane_idle[l]),
        .o_open          (lane_open[l]),
        .o_window        (lane_window[l]),
        .i_rec_take      (rec_take[l]),
        .i_rec_found     (record.found),
        .i_rec_m         (record.m),
        .i_correctable   (i_lane_correctable[l]),
        .i_leave         (i_lane_leave[l] && sample_pulse[l]),
        .i_step          (i_lane_step[l] && sample_pulse[l]),
        .i_play_done     (i_lane_play_done[l] && sample_pulse[l]),
        .i_clear         (i_lane_clear[l]),
        .i_split_load    (split_load[l]),
        .i_split_trim    (o_trim[i_split_from]),
        .i_target_wr     (target_wr[l]),
        .i_target_value  (i_target_wr_value),
        .o_issue         (issue[l]),
        .o_issue_refuse  (issue_refuse[l]),
        .o_issue_found   (issue_found[l]),
        .o_issue_m       (issue_m[l]),
        .i_early_valid   (early_valid && (early_lane == lane_t'(l))),
        .i_early_outcome (early_outcome),
        .i_write_valid   (write_valid && (write_lane == lane_t'(l))),
        .i_write_target  (write_target),
        .i_write_clamped (write_clamped),
        .o_result_valid  (result_valid[l]),
        .o_result        (result[l]),
        .i_result_pop    (result_pop[l]),
        .o_fault_rejected(fault_req[KIND_REJECTED][l]),
        .o_fault_refused (fault_req[KIND_REFUSED][l]),
        .o_fault_timeout (fault_req[KIND_TIMEOUT][l]),
        .o_trim          (o_trim[l]),
        .o_target        (o_target[l]),
        .o_trim_differs  (o_trim_differs[l])
    );
  end

  always_comb begin
    fault_req[KIND_STRAY] = '0;
    fault_req[KIND_STRAY][record.lane] = stray;
  end

  // ==========================================================================
  // Arithmetic pipeline
  // ==========================================================================

  // Lanes issue in their own phase, so at most one bit of issue is set
  logic                      calc_issue;
  lane_t                     calc_lane;
  logic                      calc_refuse;
  logic                      calc_found;
  logic signed [CAM_M_W-1:0] calc_m;
  pos_t                      calc_x;

  always_comb begin
    calc_issue  = 1'b0;
    calc_lane   = '0;
    calc_refuse = 1'b0;
    calc_found  = 1'b0;
    calc_m      = '0;
    calc_x      = '0;
    for (int l = 0; l < N_LANES; l++) begin
      if (issue[l]) begin
        calc_issue  = 1'b1;
        calc_lane   = lane_t'(l);
        calc_refuse = issue_refuse[l];
        calc_found  = issue_found[l];
        calc_m      = issue_m[l];
        calc_x      = i_lane_pos[l];
      end
    end
  end

  bcy_cam_calc u_calc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_gain         (i_gain),
      .i_err_max      (i_err_max),
      .i_trim_max     (i_trim_max),
      .i_issue        (calc_issue),
      .i_issue_lane   (calc_lane),
      .i_issue_refuse (calc_refuse),
      .i_issue_found  (calc_found),
      .i_issue_m      (calc_m),
      .i_issue_x      (calc_x),
      .o_early_valid  (early_valid),
      .o_early_lane   (early_lane),
      .o_early_outcome(early_outcome),
      .o_write_valid  (write_valid),
      .o_write_lane   (write_lane),
      .i_write_trim   (o_trim[write_lane]),
      .o_write_target (write_target),
      .o_write_clamped(write_clamped)
  );

  // ==========================================================================
  // Results, lowest lane first
  // ==========================================================================

  always_comb begin
    result_pop     = '0;
    o_result_valid = 1'b0;
    o_result       = result[0];
    for (int l = N_LANES - 1; l >= 0; l--) begin
      if (result_valid[l]) begin
        result_pop     = '0;
        result_pop[l]  = 1'b1;
        o_result_valid = 1'b1;
        o_result       = result[l];
      end
    end
  end

  // ==========================================================================
  // Faults, lowest code then lowest lane
  // ==========================================================================

  logic   [N_KINDS-1:0][N_LANES-1:0] waiting_r;
  logic   [N_KINDS-1:0][N_LANES-1:0] waiting_nxt;
  logic   [N_KINDS-1:0][N_LANES-1:0] pick;
  fault_t                            pick_fault;
  logic                              load;
  logic                              fault_valid_r;
  fault_t                            fault_r;

  always_comb begin
    pick       = '0;
    pick_fault = '{code: KIND_CODES[0], index: '0};
    for (int k = N_KINDS - 1; k >= 0; k--) begin
      for (int l = N_LANES - 1; l >= 0; l--) begin
        if (waiting_r[k][l]) begin
          pick       = '0;
          pick[k][l] = 1'b1;
          pick_fault = '{code: KIND_CODES[k], index: FAULT_INDEX_W'(l)};
        end
      end
    end
  end

  assign load        = (!fault_valid_r || i_fault_ready) && (waiting_r != '0);
  assign waiting_nxt = (waiting_r & ~(load ? pick : '0)) | fault_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r     <= '0;
      fault_valid_r <= 1'b0;
    end else begin
      waiting_r     <= waiting_nxt;
      fault_valid_r <= load || (fault_valid_r && !i_fault_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      fault_r <= pick_fault;
    end
  end

  assign o_fault_valid = fault_valid_r;
  assign o_fault       = fault_r;

  // ==========================================================================
  // Counts
  // ==========================================================================

  count_t stray_count_r;
  count_t drop_count_r;
  logic [EVENT_COUNT_W:0] drop_sum;

  assign drop_sum = {1'b0, drop_count_r} + (EVENT_COUNT_W + 1)'(fifo_drops);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stray_count_r <= '0;
      drop_count_r  <= '0;
    end else begin
      if (stray && (stray_count_r != '1)) begin
        stray_count_r <= stray_count_r + count_t'(1);
      end
      drop_count_r <= drop_sum[EVENT_COUNT_W] ? '1 : drop_sum[EVENT_COUNT_W-1:0];
    end
  end

  assign o_stray_count = stray_count_r;
  assign o_drop_count  = drop_count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n

  logic [N_LANES-1:0] correcting_seen;

  assign correcting_seen = i_lane_correcting & i_lane_correctable;

  property p_pulse_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n)
      !i_time.sample |-> (i_lane_step == '0) && (i_lane_play_done == '0)
        && (i_lane_leave == '0) && !i_split_valid;
  endproperty
  a_pulse_at_sample :
  assert property (p_pulse_at_sample);

  property p_gain_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_gain <= CAM_GAIN_ONE;
  endproperty
  a_gain_range :
  assert property (p_gain_range);

  property p_fault_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_fault_valid && !i_fault_ready |=> o_fault_valid && $stable(
        o_fault
    );
  endproperty
  a_fault_held :
  assert property (p_fault_held);

  property p_one_issue;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        issue
    ) && (!calc_issue || (i_time.phase == PHASE_W'(calc_lane) + PHASE_W'(1)));
  endproperty
  a_one_issue :
  assert property (p_one_issue);

  property p_correcting_not_correctable;
    @(posedge i_clk) disable iff (!i_rst_n) i_time.sample |-> correcting_seen == '0;
  endproperty
  a_correcting_not_correctable :
  assert property (p_correcting_not_correctable);

  property p_split_partner;
    @(posedge i_clk) disable iff (!i_rst_n) i_split_valid |-> i_split_from != i_split_to;
  endproperty
  a_split_partner :
  assert property (p_split_partner);
`endif

endmodule
