// ============================================================================
// bcy_traj_jump_props.sv : jump results against single fine steps
// ============================================================================

module bcy_traj_jump_props #(
    parameter  int unsigned WIDTH    = 64,
    parameter  int unsigned COUNT_W  = 7,
    parameter  int unsigned COEF_W   = 16,
    parameter  int unsigned CHUNK_W  = 16,
    parameter  int unsigned STEPS    = ((1 << COUNT_W) - 1 < 64) ? (1 << COUNT_W) - 1 : 64,
    localparam int unsigned N_JOBS   = 2,
    localparam int unsigned N_COUNTS = 1 << COUNT_W
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [N_JOBS-1:0]              i_start,
    input logic [N_JOBS-1:0][  WIDTH-1:0] i_x,
    input logic [N_JOBS-1:0][  WIDTH-1:0] i_d1_old,
    input logic [N_JOBS-1:0][  WIDTH-1:0] i_d2_old,
    input logic [N_JOBS-1:0][  WIDTH-1:0] i_d3_old,
    input logic [N_JOBS-1:0][COUNT_W-1:0] i_steps_old,
    input logic [N_JOBS-1:0][  WIDTH-1:0] i_d1,
    input logic [N_JOBS-1:0][  WIDTH-1:0] i_d2,
    input logic [N_JOBS-1:0][  WIDTH-1:0] i_d3,
    input logic [N_JOBS-1:0][COUNT_W-1:0] i_steps,
    input logic [N_JOBS-1:0]              i_done,
    input logic [ WIDTH-1:0]              i_result_x,
    input logic [ WIDTH-1:0]              i_result_dx,
    input logic [ WIDTH-1:0]              i_result_d1,
    input logic [ WIDTH-1:0]              i_result_d2,
    input logic [ WIDTH-1:0]              i_result_d3
);

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    word_t x;
    word_t d1;
    word_t d2;
    word_t d3;
  } state_t;

  // ==========================================================================
  // Reference fine steps
  // ==========================================================================

  // The loop runs to a fixed bound with the count as a guard, so that the
  // proof unrolls it
  function automatic state_t fine_steps(input state_t start, input count_t count);
    state_t state;
    state = start;
    for (int i = 0; i < STEPS; i++) begin
      if (i < 32'(count)) begin
        state.x  = state.x + state.d1;
        state.d1 = state.d1 + state.d2;
        state.d2 = state.d2 + state.d3;
      end
    end
    return state;
  endfunction

  function automatic state_t load_segment(input state_t state, input state_t segment);
    return '{x: state.x, d1: segment.d1, d2: segment.d2, d3: segment.d3};
  endfunction

  // ==========================================================================
  // Requests in flight
  // ==========================================================================

  state_t [N_JOBS-1:0] old_start_r;
  state_t [N_JOBS-1:0] new_start_r;
  count_t [N_JOBS-1:0] old_count_r;
  count_t [N_JOBS-1:0] new_count_r;
  logic   [N_JOBS-1:0] pending_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_JOBS; j++) begin
      if (i_start[j]) begin
        old_start_r[j] <= '{x: i_x[j], d1: i_d1_old[j], d2: i_d2_old[j], d3: i_d3_old[j]};
        new_start_r[j] <= '{x: '0, d1: i_d1[j], d2: i_d2[j], d3: i_d3[j]};
        old_count_r[j] <= i_steps_old[j];
        new_count_r[j] <= i_steps[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~i_done) | i_start;
    end
  end

  // ==========================================================================
  // Simulation check
  // ==========================================================================

`ifndef FORMAL
  state_t [N_JOBS-1:0] stepped;
  logic   [N_JOBS-1:0] stepped_ok;

  always_comb begin
    for (int j = 0; j < N_JOBS; j++) begin
      stepped[j] = fine_steps(
          load_segment(fine_steps(old_start_r[j], old_count_r[j]), new_start_r[j]), new_count_r[j]);
      stepped_ok[j] = (i_result_x == stepped[j].x)
                   && (i_result_dx == stepped[j].x - old_start_r[j].x)
                   && (i_result_d1 == stepped[j].d1) && (i_result_d2 == stepped[j].d2)
                   && (i_result_d3 == stepped[j].d3);
    end
  end

  for (genvar j = 0; j < N_JOBS; j++) begin : g_job
    a_total_steps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_start[j] |-> 32'(i_steps_old[j]) + 32'(i_steps[j]) <= STEPS);

    a_done_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done[j] |-> pending_r[j]);

    a_jump_steps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done[j] |-> stepped_ok[j]);
  end
`endif

  // ==========================================================================
  // Proof: binomial jump of a segment
  // ==========================================================================

  // The solver cannot equate a product by a free count with a chain of
  // additions. The proof therefore shows the engine equal to the jump
  // formula, and the formula equal to fine steps for each count separately.
`ifdef FORMAL
  localparam int unsigned N_PRODUCTS = 9;
  localparam int unsigned N_CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;

  typedef logic [COEF_W-1:0] coef_t;
  typedef logic [3:0] index_t;

  coef_t choose1[N_COUNTS];
  coef_t choose2[N_COUNTS];
  coef_t choose3[N_COUNTS];

  for (genvar n = 0; n < N_COUNTS; n++) begin : g_choose
    assign choose1[n] = coef_t'(n);
    assign choose2[n] = coef_t'((n * (n - 1)) / 2);
    assign choose3[n] = coef_t'((n * (n - 1) * (n - 2)) / 6);
  end

  function automatic word_t product(input coef_t coef, input word_t operand);
    return word_t'(coef) * operand;
  endfunction

  function automatic state_t formula_jump(input state_t s, input count_t count);
    state_t r;
    r.x = s.x + product(choose1[count], s.d1) + product(choose2[count], s.d2) +
        product(choose3[count], s.d3);
    r.d1 = s.d1 + product(choose1[count], s.d2) + product(choose2[count], s.d3);
    r.d2 = s.d2 + product(choose1[count], s.d3);
    r.d3 = s.d3;
    return r;
  endfunction

  // ==========================================================================
  // Proof: formula against fine steps
  // ==========================================================================

  // Every count is a constant here, so the solver reduces both sides to the
  // same sum of multiples of the free state
  state_t lemma_state;

  assign lemma_state = bcy_traj_jump_env.i_lemma_state;

  for (genvar c = 0; c <= STEPS; c++) begin : g_lemma
    always_comb begin
      if ((c >= bcy_traj_jump_env.LEMMA_FIRST) && (c <= bcy_traj_jump_env.LEMMA_LAST)) begin
        a_formula_steps :
        assert (formula_jump(lemma_state, count_t'(c)) == fine_steps(lemma_state, count_t'(c)));
      end
    end
  end

  // ==========================================================================
  // Proof: products in issue order
  // ==========================================================================

  // Operands and coefficients of the engine's products, in its issue order,
  // and the values each adds to (bits: x, dx, d1, d2)
  function automatic word_t operand_of(input int unsigned job, input index_t index);
    case (index)
      4'd0:    return new_start_r[job].d1;
      4'd1:    return new_start_r[job].d2;
      4'd2:    return new_start_r[job].d3;
      4'd3:    return new_start_r[job].d2;
      4'd4:    return new_start_r[job].d3;
      4'd5:    return new_start_r[job].d3;
      4'd6:    return old_start_r[job].d1;
      4'd7:    return old_start_r[job].d2;
      default: return old_start_r[job].d3;
    endcase
  endfunction

  function automatic coef_t coef_of(input int unsigned job, input index_t index);
    case (index)
      4'd0, 4'd3, 4'd5: return choose1[new_count_r[job]];
      4'd1, 4'd4:       return choose2[new_count_r[job]];
      4'd2:             return choose3[new_count_r[job]];
      4'd6:             return choose1[old_count_r[job]];
      4'd7:             return choose2[old_count_r[job]];
      default:          return choose3[old_count_r[job]];
    endcase
  endfunction

  function automatic logic [3:0] targets_of(input index_t index);
    case (index)
      4'd3, 4'd4: return 4'b0100;
      4'd5:       return 4'b1000;
      default:    return 4'b0011;
    endcase
  endfunction

  // Job 1 leaves out the old segment's products when it takes no steps there
  function automatic index_t products_of(input int unsigned job);
    return ((job == 1) && (old_count_r[job] == '0)) ? index_t'(6) : index_t'(N_PRODUCTS);
  endfunction

  // ==========================================================================
  // Proof: reference products
  // ==========================================================================

  // The products are taken from the request in the cycle it starts and then
  // held, so that the solver multiplies each operand once and never has to
  // show two products of equal operands equal
  word_t [N_JOBS-1:0][N_PRODUCTS-1:0] products_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_JOBS; j++) begin
      if (i_start[j]) begin
        products_r[j][0] <= product(choose1[i_steps[j]], i_d1[j]);
        products_r[j][1] <= product(choose2[i_steps[j]], i_d2[j]);
        products_r[j][2] <= product(choose3[i_steps[j]], i_d3[j]);
        products_r[j][3] <= product(choose1[i_steps[j]], i_d2[j]);
        products_r[j][4] <= product(choose2[i_steps[j]], i_d3[j]);
        products_r[j][5] <= product(choose1[i_steps[j]], i_d3[j]);
        products_r[j][6] <= product(choose1[i_steps_old[j]], i_d1_old[j]);
        products_r[j][7] <= product(choose2[i_steps_old[j]], i_d2_old[j]);
        products_r[j][8] <= product(choose3[i_steps_old[j]], i_d3_old[j]);
      end
    end
  end

  // Value v of job j once its first m products are added. With all nine it
  // is the jump of the old segment and then of the new one, by the formula.
  function automatic word_t partial_sum(input int unsigned job, input int unsigned value,
                                        input index_t count);
    word_t sum;
    case (value)
      0:       sum = old_start_r[job].x;
      1:       sum = '0;
      2:       sum = new_start_r[job].d1;
      default: sum = new_start_r[job].d2;
    endcase
    for (int p = 0; p < N_PRODUCTS; p++) begin
      if ((p < 32'(count)) && targets_of(index_t'(p)) [value]) begin
        sum = sum + products_r[job][p];
      end
    end
    return sum;
  endfunction

  // ==========================================================================
  // Proof: ghost issue index, product count and sums
  // ==========================================================================

  index_t              mul_index_r;
  index_t              part_index_r;
  index_t [N_JOBS-1:0] added_r;
  word_t               part_word;

  always_ff @(posedge i_clk) begin
    mul_index_r  <= bcy_traj_jump.issue_index;
    part_index_r <= mul_index_r;
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_JOBS; j++) begin
      if (i_start[j]) begin
        added_r[j] <= '0;
      end else if (bcy_traj_jump.part_valid_r && (bcy_traj_jump.part_job_r == 1'(j))) begin
        added_r[j] <= added_r[j] + 1'b1;
      end
    end
  end

  always_comb begin
    part_word = '0;
    for (int i = 0; i < N_CHUNKS; i++) begin
      part_word = part_word + word_t'(64'(bcy_traj_jump.part_r[i]) << (i * CHUNK_W));
    end
  end

  // Word-level copy of the accumulators, fed with the engine's own products
  word_t [N_JOBS-1:0][3:0] sum_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N_JOBS; j++) begin
      if (i_start[j]) begin
        sum_r[j] <= {i_d2[j], i_d1[j], word_t'(0), i_x[j]};
      end else if (bcy_traj_jump.part_valid_r && (bcy_traj_jump.part_job_r == 1'(j))) begin
        for (int v = 0; v < 4; v++) begin
          if (bcy_traj_jump.part_targets_r[v]) begin
            sum_r[j][v] <= sum_r[j][v] + part_word;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Proof: cut points
  // ==========================================================================

  logic              mul_ok;
  logic              part_ok;
  logic              acc_ok;
  logic              sum_ok;
  logic              high_ok;
  logic [N_JOBS-1:0] position_ok;
  logic [N_JOBS-1:0] differences_ok;

  always_comb begin
    logic job;
    job = bcy_traj_jump.mul_job_r;
    mul_ok = !bcy_traj_jump.mul_valid_r ||
        (pending_r[job] && (mul_index_r < products_of(job)) &&
         (bcy_traj_jump.mul_operand_r[WIDTH-1:0] == operand_of(job, mul_index_r)) &&
         (bcy_traj_jump.mul_coef_r == coef_of(job, mul_index_r)) &&
         (bcy_traj_jump.mul_targets_r == targets_of(mul_index_r)) &&
         (bcy_traj_jump.mul_last_r == (mul_index_r == products_of(job) - 1'b1)));
  end

  always_comb begin
    logic job;
    job = bcy_traj_jump.part_job_r;
    part_ok = !bcy_traj_jump.part_valid_r
           || (pending_r[job] && (part_index_r == added_r[job])
               && (part_index_r < products_of(job)) && (part_word == products_r[job][part_index_r])
        && (bcy_traj_jump.part_targets_r == targets_of(part_index_r)) &&
        (bcy_traj_jump.part_last_r == (part_index_r == products_of(job) - 1'b1)));
  end

  always_comb begin
    acc_ok = 1'b1;
    sum_ok = 1'b1;
    for (int j = 0; j < N_JOBS; j++) begin
      if (pending_r[j]) begin
        for (int v = 0; v < 4; v++) begin
          if (bcy_traj_jump.acc_r[j][v].sum_bits + bcy_traj_jump.acc_r[j][v].carry_bits
              != sum_r[j][v]) begin
            acc_ok = 1'b0;
          end
          if (sum_r[j][v] != partial_sum(j, v, added_r[j])) begin
            sum_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    logic job;
    job     = bcy_traj_jump.high_job_r;
    high_ok = !bcy_traj_jump.high_valid_r || pending_r[job];
    for (int v = 0; v < 4; v++) begin
      if (bcy_traj_jump.high_valid_r
          && ({bcy_traj_jump.high_r[v].sum_bits[WIDTH/2-1:0]
               + bcy_traj_jump.high_r[v].carry_bits[WIDTH/2-1:0]
               + (WIDTH / 2)'(bcy_traj_jump.low_carry_r[v]), bcy_traj_jump.low_r[v]}
              != partial_sum(
              job, v, products_of(job)
          ))) begin
        high_ok = 1'b0;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < N_JOBS; j++) begin
      position_ok[j] = (i_result_x == partial_sum(j, 0, index_t'(N_PRODUCTS))) &&
          (i_result_dx == partial_sum(j, 1, index_t'(N_PRODUCTS)));
      differences_ok[j] = (i_result_d1 == partial_sum(j, 2, index_t'(N_PRODUCTS))) &&
          (i_result_d2 == partial_sum(j, 3, index_t'(N_PRODUCTS))) &&
          (i_result_d3 == new_start_r[j].d3);
    end
  end

  h_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r == bcy_traj_jump.busy_r);
  h_mul :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_ok);
  h_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_ok);
  h_acc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_ok);
  h_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sum_ok);
  h_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) high_ok);

  for (genvar j = 0; j < N_JOBS; j++) begin : g_job
    always_comb begin
      if (i_rst_n && i_start[j]) begin
        m_total_steps : assume (32'(i_steps_old[j]) + 32'(i_steps[j]) <= STEPS);
      end
    end

    a_done_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_done[j] || pending_r[j]);

    a_jump_position :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_done[j] || position_ok[j]);

    a_jump_differences :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_done[j] || differences_ok[j]);
  end
`endif

endmodule

bind bcy_traj_jump bcy_traj_jump_props #(
    .WIDTH  (WIDTH),
    .COUNT_W(COUNT_W),
    .COEF_W (COEF_W),
    .CHUNK_W(CHUNK_W)
) u_traj_jump_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_start    (i_start),
    .i_x        (i_x),
    .i_d1_old   (i_d1_old),
    .i_d2_old   (i_d2_old),
    .i_d3_old   (i_d3_old),
    .i_steps_old(i_steps_old),
    .i_d1       (i_d1),
    .i_d2       (i_d2),
    .i_d3       (i_d3),
    .i_steps    (i_steps),
    .i_done     (o_done),
    .i_result_x (o_x),
    .i_result_dx(o_dx),
    .i_result_d1(o_d1),
    .i_result_d2(o_d2),
    .i_result_d3(o_d3)
);
