// ============================================================================
// bcy_traj_ahead.sv : two-entry segment buffer at r > 1
// ============================================================================

module bcy_traj_ahead
  import bcy_pkg::*;
#(
    localparam int unsigned N_BUF   = 2,
    localparam int unsigned STEPS_W = 32
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_sample,
    input  logic                   i_go,
    input  logic     [        1:0] i_go_count,
    input  seg_row_t [  N_BUF-1:0] i_go_rows,
    input  logic     [  SEG_W-1:0] i_go_addr,
    input  logic     [  SEG_W-1:0] i_go_unread,
    input  logic                   i_active,
    input  logic                   i_pop_valid,
    input  logic     [        1:0] i_pop,
    input  logic                   i_planned,
    input  logic     [ RATE_W-1:0] i_rate,
    input  logic     [STEPS_W-1:0] i_plan_left,
    input  logic     [  SEG_W-1:0] i_plan_segs,
    output logic                   o_fetch_req,
    output logic                   o_fetch_busy,
    output logic                   o_fetch_reading,
    output logic     [  SEG_W-1:0] o_fetch_addr,
    input  logic                   i_fetch_grant,
    input  logic                   i_fetch_load,
    input  seg_row_t               i_rdata,
    output logic     [        1:0] o_count,
    output logic     [        1:0] o_allow,
    output seg_row_t [  N_BUF-1:0] o_rows
);

  typedef enum logic [1:0] {
    FETCH_IDLE = 2'd0,
    FETCH_REQ  = 2'd1,
    FETCH_READ = 2'd2
  } fetch_state_e;

  seg_row_t     [N_BUF-1:0] rows_r;
  seg_row_t     [N_BUF-1:0] rows_nxt;
  logic         [      1:0] count_r;
  logic         [      1:0] count_nxt;
  logic         [      1:0] kept;
  fetch_state_e             fetch_r;
  fetch_state_e             fetch_nxt;
  logic         [SEG_W-1:0] addr_r;
  logic         [SEG_W-1:0] left_r;
  logic                     granted_r;
  logic                     urgent;
  logic                     grant;
  logic                     load;

  assign grant = fetch_r == FETCH_REQ && i_fetch_grant;
  assign load  = fetch_r == FETCH_READ && i_fetch_load;

  // ==========================================================================
  // Refill requests
  // ==========================================================================

  // Segments the next frame's jump needs, known once this frame is planned
  always_comb begin
    logic [JUMP_W-1:0] rate;
    logic              need_next;
    logic              need_second;
    rate = JUMP_W'(i_rate) + JUMP_W'(1);
    need_next   = i_plan_segs != '0 && i_plan_left[STEPS_W-1:JUMP_W] == '0
                && i_plan_left[JUMP_W-1:0] < rate;
    need_second = need_next && i_plan_segs > SEG_W'(1) && i_plan_left == '0
                && rows_r[0].steps[STEPS_W-1:JUMP_W] == '0 && rows_r[0].steps[JUMP_W-1:0] < rate;
    urgent      = i_planned && fetch_r == FETCH_IDLE
                && ((need_next && count_r == '0) || (need_second && count_r == 2'd1));
  end

  // Entries left after the pops of the jump started this cycle
  assign kept = i_pop_valid ? count_r - i_pop : count_r;

  always_comb begin
    count_nxt = kept + 2'(load);
    fetch_nxt = fetch_r;
    case (fetch_r)
      FETCH_REQ: begin
        if (i_fetch_grant) begin
          fetch_nxt = FETCH_READ;
        end
      end
      FETCH_READ: begin
        if (i_fetch_load) begin
          fetch_nxt = FETCH_IDLE;
        end
      end
      default: begin
      end
    endcase
    if (i_go) begin
      count_nxt = i_go_count;
      fetch_nxt = FETCH_IDLE;
    end
    // One refill per frame keeps pace with a legal table and leaves the bank
    // port to the staging reads as at r = 1. Refills the next frame cannot do
    // without, after short segments, are made at once.
    if (fetch_nxt == FETCH_IDLE && i_active && !i_go && count_nxt < 2'(N_BUF) && left_r != '0
        && (!granted_r || count_nxt == '0 || urgent)) begin
      fetch_nxt = FETCH_REQ;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      fetch_r   <= FETCH_IDLE;
      addr_r    <= '0;
      left_r    <= '0;
      granted_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      fetch_r <= fetch_nxt;
      if (i_sample) begin
        granted_r <= 1'b0;
      end
      if (grant) begin
        granted_r <= 1'b1;
      end
      if (i_go) begin
        addr_r <= i_go_addr;
        left_r <= i_go_unread;
      end else if (grant) begin
        addr_r <= addr_r + SEG_W'(1);
        left_r <= left_r - SEG_W'(1);
      end
    end
  end

  // ==========================================================================
  // Allowance of the next plan
  // ==========================================================================

  // A plan may use only the entries that one refill a frame is sure to have
  // brought, so the frames a lane takes do not depend on when the bank
  // serves it. The go sets the entries the staging left, which always cover
  // the first plan.
  logic [1:0] allow_r;
  logic [2:0] allow_sum;

  assign allow_sum = 3'(allow_r) - 3'(i_pop) + 3'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allow_r <= '0;
    end else if (i_go) begin
      allow_r <= i_go_count;
    end else if (i_pop_valid) begin
      allow_r <= allow_sum > 3'(N_BUF) ? 2'(N_BUF) : allow_sum[1:0];
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  always_comb begin
    rows_nxt = rows_r;
    if (i_pop_valid && i_pop == 2'd1) begin
      rows_nxt[0] = rows_r[1];
    end
    if (load) begin
      rows_nxt[kept[0]] = i_rdata;
    end
    if (i_go) begin
      rows_nxt = i_go_rows;
    end
  end

  always_ff @(posedge i_clk) begin
    rows_r <= rows_nxt;
  end

  assign o_fetch_req     = fetch_r == FETCH_REQ;
  assign o_fetch_busy    = fetch_r != FETCH_IDLE;
  assign o_fetch_reading = fetch_r == FETCH_READ;
  assign o_fetch_addr    = addr_r;
  assign o_count         = count_r;
  assign o_allow         = allow_r;
  assign o_rows          = rows_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'(N_BUF);
  endproperty
  a_count_bound :
  assert property (p_count_bound);

  property p_pop_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> i_pop <= count_r;
  endproperty
  a_pop_held :
  assert property (p_pop_held);

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) load |-> kept < 2'(N_BUF);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_pop_allowed;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> i_pop <= allow_r;
  endproperty
  a_pop_allowed :
  assert property (p_pop_allowed);

  property p_go_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_go |-> fetch_r != FETCH_READ;
  endproperty
  a_go_idle :
  assert property (p_go_idle);
`endif

endmodule
