// ============================================================================
// bcy_seq_fault.sv : late-command checks and sequencer fault port
// ============================================================================

module bcy_seq_fault
  import bcy_pkg::*;
#(
    parameter int unsigned N_UNITS = 3
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  tick_t                i_tick,
    input  logic   [N_UNITS-1:0] i_accept,
    input  tick_t  [N_UNITS-1:0] i_stamp,
    output logic   [N_UNITS-1:0] o_backlog,
    output logic   [       15:0] o_late_count,
    input  logic                 i_stop_valid,
    input  fault_t               i_stop,
    output logic                 o_stop_busy,
    output logic                 o_fault_valid,
    output fault_t               o_fault,
    input  logic                 i_fault_ready
);

  localparam int unsigned HALF_W = 32;
  localparam int unsigned LATE_COUNT_W = 16;
  localparam int unsigned OWED_W = 8;
  localparam int unsigned TOTAL_W = $clog2(N_UNITS + 1);

  // Issue to a unit stops at this many unposted late faults. Up to five more
  // commands can still turn late behind the limit (two buffered, one being
  // pushed, two in the check), so the counter never wraps.
  localparam logic [OWED_W-1:0] OWED_LIMIT = OWED_W'(248);

  // ==========================================================================
  // Late check
  // ==========================================================================

  // The 64-bit compare of stamp and tick is split over the accept cycle and
  // the next one.
  logic [N_UNITS-1:0] accept_r;
  logic [N_UNITS-1:0] hi_lt_r;
  logic [N_UNITS-1:0] hi_eq_r;
  logic [N_UNITS-1:0] lo_lt_r;
  logic [N_UNITS-1:0] late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r <= '0;
    end else begin
      accept_r <= i_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < N_UNITS; u++) begin
      hi_lt_r[u] <= (i_stamp[u][63:HALF_W] < i_tick[63:HALF_W]);
      hi_eq_r[u] <= (i_stamp[u][63:HALF_W] == i_tick[63:HALF_W]);
      lo_lt_r[u] <= (i_stamp[u][HALF_W-1:0] < i_tick[HALF_W-1:0]);
    end
  end

  assign late = accept_r & (hi_lt_r | (hi_eq_r & lo_lt_r));

  // ==========================================================================
  // Late count
  // ==========================================================================

  logic [TOTAL_W-1:0] late_total;
  logic [LATE_COUNT_W:0] count_sum;
  logic [LATE_COUNT_W-1:0] late_count_r;

  always_comb begin
    late_total = '0;
    for (int u = 0; u < N_UNITS; u++) begin
      late_total = late_total + TOTAL_W'(late[u]);
    end
  end

  assign count_sum = {1'b0, late_count_r} + (LATE_COUNT_W + 1)'(late_total);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_count_r <= '0;
    end else if (count_sum[LATE_COUNT_W]) begin
      late_count_r <= '1;
    end else begin
      late_count_r <= count_sum[LATE_COUNT_W-1:0];
    end
  end

  assign o_late_count = late_count_r;

  // ==========================================================================
  // Fault sources
  // ==========================================================================

  // Late faults of one unit are all alike, so a counter per unit stands in
  // for a queue of them.
  logic   [N_UNITS-1:0][OWED_W-1:0] owed_r;
  logic   [N_UNITS-1:0]             take_late;
  logic                             stop_valid_r;
  fault_t                           stop_r;
  logic                             take_stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int u = 0; u < N_UNITS; u++) begin
        owed_r[u] <= owed_r[u] + OWED_W'(late[u]) - OWED_W'(take_late[u]);
      end
    end
  end

  always_comb begin
    for (int u = 0; u < N_UNITS; u++) begin
      o_backlog[u] = (owed_r[u] >= OWED_LIMIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_valid_r <= 1'b0;
      stop_r       <= '{code: FLT_ILLEGAL_INSTR, index: '0};
    end else if (i_stop_valid) begin
      stop_valid_r <= 1'b1;
      stop_r       <= i_stop;
    end else if (take_stop) begin
      stop_valid_r <= 1'b0;
    end
  end

  assign o_stop_busy = stop_valid_r;

  // ==========================================================================
  // Fault port
  // ==========================================================================

  logic   fault_valid_r;
  logic   fault_valid_nxt;
  fault_t fault_r;
  fault_t fault_nxt;
  logic   fault_load;

  assign fault_load = !fault_valid_r || i_fault_ready;

  // Stop faults go first, then late faults in unit order
  always_comb begin
    take_stop       = 1'b0;
    take_late       = '0;
    fault_valid_nxt = fault_valid_r && !i_fault_ready;
    fault_nxt       = fault_r;
    if (fault_load) begin
      if (stop_valid_r) begin
        take_stop       = 1'b1;
        fault_valid_nxt = 1'b1;
        fault_nxt       = stop_r;
      end else begin
        for (int u = N_UNITS - 1; u >= 0; u--) begin
          if (owed_r[u] != '0) begin
            take_late       = '0;
            take_late[u]    = 1'b1;
            fault_valid_nxt = 1'b1;
            fault_nxt       = '{code: FLT_LATE_CMD, index: 8'(u)};
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r <= 1'b0;
      fault_r       <= '{code: FLT_ILLEGAL_INSTR, index: '0};
    end else begin
      fault_valid_r <= fault_valid_nxt;
      fault_r       <= fault_nxt;
    end
  end

  assign o_fault_valid = fault_valid_r;
  assign o_fault       = fault_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_fault_stable;
    @(posedge i_clk) i_rst_n && o_fault_valid && !i_fault_ready |=> o_fault_valid && $stable(
        o_fault
    );
  endproperty
  a_fault_stable :
  assert property (p_fault_stable);

  property p_stop_single;
    @(posedge i_clk) i_rst_n && i_stop_valid |-> !stop_valid_r;
  endproperty
  a_stop_single :
  assert property (p_stop_single);

  for (genvar u = 0; u < N_UNITS; u++) begin : g_owed_check
    property p_owed_no_wrap;
      @(posedge i_clk) i_rst_n && late[u] |-> (owed_r[u] != '1);
    endproperty
    a_owed_no_wrap :
    assert property (p_owed_no_wrap);
  end
`endif

endmodule
