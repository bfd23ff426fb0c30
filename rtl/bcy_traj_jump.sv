// ============================================================================
// bcy_traj_jump.sv : multi-step trajectory jump engine
// ============================================================================

module bcy_traj_jump #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned COUNT_W = 7,
    parameter  int unsigned COEF_W  = 16,
    parameter  int unsigned CHUNK_W = 16,
    localparam int unsigned N_JOBS  = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [N_JOBS-1:0]              i_start,
    input  logic [N_JOBS-1:0][  WIDTH-1:0] i_x,
    input  logic [N_JOBS-1:0][  WIDTH-1:0] i_d1_old,
    input  logic [N_JOBS-1:0][  WIDTH-1:0] i_d2_old,
    input  logic [N_JOBS-1:0][  WIDTH-1:0] i_d3_old,
    input  logic [N_JOBS-1:0][COUNT_W-1:0] i_steps_old,
    input  logic [N_JOBS-1:0][  WIDTH-1:0] i_d1,
    input  logic [N_JOBS-1:0][  WIDTH-1:0] i_d2,
    input  logic [N_JOBS-1:0][  WIDTH-1:0] i_d3,
    input  logic [N_JOBS-1:0][COUNT_W-1:0] i_steps,
    output logic [N_JOBS-1:0]              o_busy,
    output logic [N_JOBS-1:0]              o_done,
    output logic [ WIDTH-1:0]              o_x,
    output logic [ WIDTH-1:0]              o_dx,
    output logic [ WIDTH-1:0]              o_d1,
    output logic [ WIDTH-1:0]              o_d2,
    output logic [ WIDTH-1:0]              o_d3
);

  localparam int unsigned N_PRODUCTS = 9;
  localparam int unsigned PROD_W = 4;
  localparam int unsigned N_COUNTS = 1 << COUNT_W;
  localparam int unsigned N_CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PAD_W = N_CHUNKS * CHUNK_W;
  localparam int unsigned PART_W = CHUNK_W + COEF_W;
  localparam int unsigned HALF_W = WIDTH / 2;
  localparam int unsigned QUARTER_W = HALF_W / 2;
  localparam int unsigned N_VALUES = 4;
  localparam int unsigned VAL_X = 0;
  localparam int unsigned VAL_DX = 1;
  localparam int unsigned VAL_D1 = 2;
  localparam int unsigned VAL_D2 = 3;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [COEF_W-1:0] coef_t;
  typedef logic [PROD_W-1:0] prod_t;
  typedef logic [N_VALUES-1:0] targets_t;

  typedef struct packed {
    word_t sum_bits;
    word_t carry_bits;
  } redundant_t;

  // Products in issue order, each with its operands and the values it adds to
  typedef enum logic [PROD_W-1:0] {
    P_K_D1       = 4'd0,
    P_C2K_D2     = 4'd1,
    P_C3K_D3     = 4'd2,
    P_K_D2       = 4'd3,
    P_C2K_D3     = 4'd4,
    P_K_D3       = 4'd5,
    P_J_D1_OLD   = 4'd6,
    P_C2J_D2_OLD = 4'd7,
    P_C3J_D3_OLD = 4'd8
  } product_e;

  // ==========================================================================
  // Binomial coefficients of a step count
  // ==========================================================================

  coef_t choose2_table[N_COUNTS];
  coef_t choose3_table[N_COUNTS];

  for (genvar n = 0; n < N_COUNTS; n++) begin : g_coef
    assign choose2_table[n] = coef_t'((n * (n - 1)) / 2);
    assign choose3_table[n] = coef_t'((n * (n - 1) * (n - 2)) / 6);
  end

  // The carry out of the top bit wraps away
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic redundant_t compress(input redundant_t acc, input word_t addend);
    redundant_t result;
    word_t      majority;
    result.sum_bits = acc.sum_bits ^ acc.carry_bits ^ addend;
    majority = (acc.sum_bits & acc.carry_bits) | (acc.sum_bits & addend)
             | (acc.carry_bits & addend);
    result.carry_bits = {majority[WIDTH-2:0], 1'b0};
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Job operands
  // ==========================================================================

  word_t [N_JOBS-1:0]      d1_old_r;
  word_t [N_JOBS-1:0]      d2_old_r;
  word_t [N_JOBS-1:0]      d3_old_r;
  word_t [N_JOBS-1:0]      d1_r;
  word_t [N_JOBS-1:0]      d2_r;
  word_t [N_JOBS-1:0]      d3_r;
  coef_t [N_JOBS-1:0][2:0] coef_old_r;
  coef_t [N_JOBS-1:0][2:0] coef_r;
  logic                    no_old_r;

  always_ff @(posedge i_clk) begin
    if (i_start[1]) begin
      no_old_r <= i_steps_old[1] == '0;
    end
    for (int j = 0; j < N_JOBS; j++) begin
      if (i_start[j]) begin
        d1_old_r[j]      <= i_d1_old[j];
        d2_old_r[j]      <= i_d2_old[j];
        d3_old_r[j]      <= i_d3_old[j];
        d1_r[j]          <= i_d1[j];
        d2_r[j]          <= i_d2[j];
        d3_r[j]          <= i_d3[j];
        coef_old_r[j][0] <= coef_t'(i_steps_old[j]);
        coef_old_r[j][1] <= choose2_table[i_steps_old[j]];
        coef_old_r[j][2] <= choose3_table[i_steps_old[j]];
        coef_r[j][0]     <= coef_t'(i_steps[j]);
        coef_r[j][1]     <= choose2_table[i_steps[j]];
        coef_r[j][2]     <= choose3_table[i_steps[j]];
      end
    end
  end

  // ==========================================================================
  // Product issue, job 0 first and job 1 in the cycles it leaves free
  // ==========================================================================

  logic     [N_JOBS-1:0] issuing_r;
  logic     [N_JOBS-1:0] issuing_nxt;
  prod_t    [N_JOBS-1:0] index_r;
  prod_t    [N_JOBS-1:0] index_nxt;
  logic     [N_JOBS-1:0] busy_r;
  logic     [N_JOBS-1:0] busy_nxt;
  logic                  issue;
  logic                  issue_last;
  logic                  issue_job;
  prod_t                 issue_index;
  word_t                 issue_operand;
  coef_t                 issue_coef;
  targets_t              issue_targets;

  assign issue       = issuing_r != '0;
  assign issue_job   = !issuing_r[0];
  assign issue_index = index_r[issue_job];

  always_comb begin
    issue_operand = '0;
    issue_coef    = '0;
    issue_targets = '0;
    case (product_e'(issue_index))
      P_K_D1: begin
        issue_operand = d1_r[issue_job];
        issue_coef    = coef_r[issue_job][0];
        issue_targets = targets_t'((1 << VAL_X) | (1 << VAL_DX));
      end
      P_C2K_D2: begin
        issue_operand = d2_r[issue_job];
        issue_coef    = coef_r[issue_job][1];
        issue_targets = targets_t'((1 << VAL_X) | (1 << VAL_DX));
      end
      P_C3K_D3: begin
        issue_operand = d3_r[issue_job];
        issue_coef    = coef_r[issue_job][2];
        issue_targets = targets_t'((1 << VAL_X) | (1 << VAL_DX));
      end
      P_K_D2: begin
        issue_operand = d2_r[issue_job];
        issue_coef    = coef_r[issue_job][0];
        issue_targets = targets_t'(1 << VAL_D1);
      end
      P_C2K_D3: begin
        issue_operand = d3_r[issue_job];
        issue_coef    = coef_r[issue_job][1];
        issue_targets = targets_t'(1 << VAL_D1);
      end
      P_K_D3: begin
        issue_operand = d3_r[issue_job];
        issue_coef    = coef_r[issue_job][0];
        issue_targets = targets_t'(1 << VAL_D2);
      end
      P_J_D1_OLD: begin
        issue_operand = d1_old_r[issue_job];
        issue_coef    = coef_old_r[issue_job][0];
        issue_targets = targets_t'((1 << VAL_X) | (1 << VAL_DX));
      end
      P_C2J_D2_OLD: begin
        issue_operand = d2_old_r[issue_job];
        issue_coef    = coef_old_r[issue_job][1];
        issue_targets = targets_t'((1 << VAL_X) | (1 << VAL_DX));
      end
      P_C3J_D3_OLD: begin
        issue_operand = d3_old_r[issue_job];
        issue_coef    = coef_old_r[issue_job][2];
        issue_targets = targets_t'((1 << VAL_X) | (1 << VAL_DX));
      end
      default: begin
      end
    endcase
  end

  // Job 1 skips the products of an old segment it does not leave, so that it
  // needs fewer of the cycles job 0 leaves free. Job 0 keeps a fixed latency.
  assign issue_last = issue_index == prod_t'(N_PRODUCTS - 1)
                   || (issue_job && no_old_r && issue_index == prod_t'(P_K_D3));

  always_comb begin
    issuing_nxt = issuing_r;
    index_nxt   = index_r;
    busy_nxt    = busy_r & ~o_done;
    if (issue) begin
      index_nxt[issue_job] = issue_index + prod_t'(1);
      if (issue_last) begin
        issuing_nxt[issue_job] = 1'b0;
      end
    end
    for (int j = 0; j < N_JOBS; j++) begin
      if (i_start[j]) begin
        issuing_nxt[j] = 1'b1;
        index_nxt[j]   = '0;
        busy_nxt[j]    = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r <= '0;
      index_r   <= '0;
      busy_r    <= '0;
    end else begin
      issuing_r <= issuing_nxt;
      index_r   <= index_nxt;
      busy_r    <= busy_nxt;
    end
  end

  assign o_busy = busy_r;

  // ==========================================================================
  // Multiplier, operand stage then partial products
  // ==========================================================================

  logic                                mul_valid_r;
  logic                                mul_job_r;
  logic                                mul_last_r;
  targets_t                            mul_targets_r;
  logic     [   PAD_W-1:0]             mul_operand_r;
  coef_t                               mul_coef_r;
  logic                                part_valid_r;
  logic                                part_job_r;
  logic                                part_last_r;
  targets_t                            part_targets_r;
  logic     [N_CHUNKS-1:0][PART_W-1:0] part_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r  <= 1'b0;
      part_valid_r <= 1'b0;
    end else begin
      mul_valid_r  <= issue;
      part_valid_r <= mul_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_job_r      <= issue_job;
    mul_last_r     <= issue_last;
    mul_targets_r  <= issue_targets;
    mul_operand_r  <= PAD_W'(issue_operand);
    mul_coef_r     <= issue_coef;
    part_job_r     <= mul_job_r;
    part_last_r    <= mul_last_r;
    part_targets_r <= mul_targets_r;
    for (int i = 0; i < N_CHUNKS; i++) begin
      part_r[i] <= PART_W'(mul_operand_r[i*CHUNK_W+:CHUNK_W]) * PART_W'(mul_coef_r);
    end
  end

  // ==========================================================================
  // Carry-save accumulation
  // ==========================================================================

  redundant_t [  N_JOBS-1:0][N_VALUES-1:0] acc_r;
  redundant_t [N_VALUES-1:0]               acc_sum;
  logic                                    resolve_valid_r;
  logic                                    resolve_job_r;

  // Partial products above the word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [PAD_W+PART_W-1:0] shifted;
    for (int v = 0; v < N_VALUES; v++) begin
      acc_sum[v] = acc_r[part_job_r][v];
      for (int i = 0; i < N_CHUNKS; i++) begin
        shifted    = (PAD_W + PART_W)'(part_r[i]) << (i * CHUNK_W);
        acc_sum[v] = compress(acc_sum[v], shifted[WIDTH-1:0]);
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_JOBS; j++) begin
      if (i_start[j]) begin
        acc_r[j][VAL_X]  <= '{sum_bits: i_x[j], carry_bits: '0};
        acc_r[j][VAL_DX] <= '{sum_bits: '0, carry_bits: '0};
        acc_r[j][VAL_D1] <= '{sum_bits: i_d1[j], carry_bits: '0};
        acc_r[j][VAL_D2] <= '{sum_bits: i_d2[j], carry_bits: '0};
      end else if (part_valid_r && part_job_r == j[0]) begin
        for (int v = 0; v < N_VALUES; v++) begin
          if (part_targets_r[v]) begin
            acc_r[j][v] <= acc_sum[v];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resolve_valid_r <= 1'b0;
    end else begin
      resolve_valid_r <= part_valid_r && part_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    resolve_job_r <= part_job_r;
  end

  // ==========================================================================
  // Resolve, low halves then high halves
  // ==========================================================================

  // Carry-select on the upper quarter of each half keeps the ripple chain to
  // a quarter word, as in the single-step adder of the lane.
  function automatic logic [HALF_W:0] add_half(input logic [HALF_W-1:0] a,
                                               input logic [HALF_W-1:0] b, input logic carry);
    logic [       QUARTER_W:0] lower;
    logic [HALF_W-QUARTER_W:0] upper;
    logic [HALF_W-QUARTER_W:0] upper_carry;
    lower = {1'b0, a[QUARTER_W-1:0]} + {1'b0, b[QUARTER_W-1:0]} + (QUARTER_W + 1)'(carry);
    upper = {1'b0, a[HALF_W-1:QUARTER_W]} + {1'b0, b[HALF_W-1:QUARTER_W]};
    upper_carry = {1'b0, a[HALF_W-1:QUARTER_W]} + {1'b0, b[HALF_W-1:QUARTER_W]}
                + (HALF_W - QUARTER_W + 1)'(1);
    return {lower[QUARTER_W] ? upper_carry : upper, lower[QUARTER_W-1:0]};
  endfunction

  logic                                  high_valid_r;
  logic                                  high_job_r;
  logic       [N_VALUES-1:0][HALF_W-1:0] low_r;
  logic       [N_VALUES-1:0]             low_carry_r;
  // The high halves use half of each word, and their carry out wraps away
  /* verilator lint_off UNUSEDSIGNAL */
  redundant_t [N_VALUES-1:0]             high_r;
  word_t      [N_VALUES-1:0]             result_r;
  logic       [  N_JOBS-1:0]             done_r;
  word_t                                 d3_out_r;

  redundant_t [N_VALUES-1:0]             resolve_in;
  logic       [N_VALUES-1:0][  HALF_W:0] low_sum;
  logic       [N_VALUES-1:0][  HALF_W:0] high_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int v = 0; v < N_VALUES; v++) begin
      resolve_in[v] = acc_r[resolve_job_r][v];
      low_sum[v] =
          add_half(resolve_in[v].sum_bits[HALF_W-1:0], resolve_in[v].carry_bits[HALF_W-1:0], 1'b0);
      high_sum[v] = add_half(high_r[v].sum_bits[HALF_W-1:0], high_r[v].carry_bits[HALF_W-1:0],
                             low_carry_r[v]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < N_VALUES; v++) begin
      low_r[v]             <= low_sum[v][HALF_W-1:0];
      low_carry_r[v]       <= low_sum[v][HALF_W];
      high_r[v].sum_bits   <= resolve_in[v].sum_bits >> HALF_W;
      high_r[v].carry_bits <= resolve_in[v].carry_bits >> HALF_W;
      result_r[v]          <= {high_sum[v][HALF_W-1:0], low_r[v]};
    end
    high_job_r <= resolve_job_r;
    d3_out_r   <= d3_r[high_job_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_valid_r <= 1'b0;
      done_r       <= '0;
    end else begin
      high_valid_r <= resolve_valid_r;
      done_r       <= '0;
      if (high_valid_r) begin
        done_r[high_job_r] <= 1'b1;
      end
    end
  end

  assign o_done = done_r;
  assign o_x    = result_r[VAL_X];
  assign o_dx   = result_r[VAL_DX];
  assign o_d1   = result_r[VAL_D1];
  assign o_d2   = result_r[VAL_D2];
  assign o_d3   = d3_out_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n

  localparam int unsigned JOB0_LATENCY = N_PRODUCTS + 5;

  for (genvar j = 0; j < N_JOBS; j++) begin : g_check
    property p_start_idle;
      @(posedge i_clk) disable iff (!i_rst_n) i_start[j] |-> !busy_r[j];
    endproperty
    a_start_idle :
    assert property (p_start_idle);

    property p_done_busy;
      @(posedge i_clk) disable iff (!i_rst_n) o_done[j] |-> busy_r[j];
    endproperty
    a_done_busy :
    assert property (p_done_busy);
  end

  // Job 0 never waits for the multiplier
  property p_job0_latency;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_start[0] |-> ##JOB0_LATENCY o_done[0];
  endproperty
  a_job0_latency :
  assert property (p_job0_latency);
`endif

endmodule
