// ============================================================================
// bcy_locate_lane.sv : locator pipeline and grids of one lane
// ============================================================================

module bcy_locate_lane
  import bcy_pkg::*;
#(
    localparam int unsigned N_CANDS = 2
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Only the phase and the sample flag of the frame time are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_time_t i_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_pos_next_valid,
    input  pos_t        i_pos_next,
    input  pos_t        i_pos,
    input  pos_t        i_trim,
    input  logic        i_correcting,
    input  logic        i_stage_valid,
    input  logic        i_stage_cand,
    input  grid_t       i_stage_grid,
    input  pos_t        i_stage_pos,
    output logic        o_stage_done,
    output logic        o_stage_outside,
    input  logic        i_go,
    input  logic        i_go_cand,
    output loc_t        o_loc,
    output logic        o_outside
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int unsigned LIMB_W = 16;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned DX_W = 65;
  localparam int unsigned DXU_W = 64;
  localparam int unsigned T_W = 96;
  localparam int unsigned T_SPLIT = 48;
  localparam int unsigned M_W = ROW_W + U_W + 1;
  localparam int unsigned QP_W = ROW_W + LIMB_W;
  localparam int unsigned QP_GAP = HALF_W - QP_W;
  localparam int unsigned R0_W = HALF_W + QP_W;
  localparam int unsigned R1_W = 3 * LIMB_W + QP_W;
  localparam int unsigned CMP_SPLIT = 38;
  localparam int unsigned CMP_LO_W = CMP_SPLIT + 3;
  localparam int unsigned CMP_HI_W = 40;
  localparam int unsigned CARRY_W = 3;
  localparam int unsigned ROUND_SH = U_W + 1;
  localparam int unsigned CY_W = 2;
  localparam int unsigned PH_RELOCATE = 3;

  typedef struct packed {
    logic valid;
    logic staged;
    logic cand;
  } tag_t;

  // ==========================================================================
  // Grids, staging and issue
  // ==========================================================================

  grid_t               grid_r;
  grid_t [N_CANDS-1:0] cand_grid_r;
  loc_t  [N_CANDS-1:0] cand_loc_r;
  pos_t  [N_CANDS-1:0] stage_pos_r;
  logic  [N_CANDS-1:0] stage_pend_r;
  logic  [N_CANDS-1:0] stage_busy_r;
  logic                active_r;
  logic                armed_r;
  loc_t                nloc_r;
  logic                nloc_valid_r;
  loc_t                loc_r;

  tag_t                issue;
  tag_t                s0_tag_r;
  tag_t                s1_tag_r;
  tag_t                s2_tag_r;
  tag_t                s3_tag_r;
  tag_t                s4_tag_r;
  tag_t                s5_tag_r;
  tag_t                s6_tag_r;
  tag_t                s7_tag_r;
  tag_t                s8_tag_r;
  tag_t                s9_tag_r;

  // A correcting lane takes no step, so its resting position is located
  // again with the moved trim in the slot of the hand-off
  logic                relocate;
  logic                own_issue;

  assign relocate  = i_correcting && !i_pos_next_valid && (i_time.phase == PHASE_W'(PH_RELOCATE));
  assign own_issue = i_pos_next_valid || relocate;

  always_comb begin
    issue.valid  = own_issue || (stage_pend_r != '0);
    issue.staged = !own_issue;
    issue.cand   = !stage_pend_r[0];
  end

  // Grid of the operation held in each stage
  function automatic grid_t grid_of(input logic staged, input logic cand_sel, input grid_t active,
                                    input grid_t [N_CANDS-1:0] cand);
    return staged ? cand[cand_sel] : active;
  endfunction

  // ==========================================================================
  // Stage 0: the next position or a staged one
  // ==========================================================================

  pos_t s0_x_r;
  pos_t s0_x0_r;
  pos_t s0_t_r;
  pos_t own_x;

  assign own_x = i_pos_next_valid ? i_pos_next : i_pos;

  // The trim is constant from staging to start, so a staged position takes
  // the trim of its issue cycle
  always_ff @(posedge i_clk) begin
    s0_x_r  <= own_issue ? own_x : stage_pos_r[issue.cand];
    s0_x0_r <= own_issue ? grid_r.origin : cand_grid_r[issue.cand].origin;
    s0_t_r  <= i_trim;
  end

  // ==========================================================================
  // Stages 1 and 2: dx = x + T - x0 and its low products
  // ==========================================================================

  // The low half carries -1, 0 or +1 into the high half
  logic [HALF_W+CY_W-1:0] s1_sum;
  logic [     HALF_W-1:0] s1_dx_lo_r;
  logic [       CY_W-1:0] s1_carry_r;
  logic [     HALF_W-1:0] s1_x_hi_r;
  logic [     HALF_W-1:0] s1_x0_hi_r;
  logic [     HALF_W-1:0] s1_t_hi_r;
  logic [    RECIP_W-1:0] s1_recip_r;

  assign s1_sum = (HALF_W + CY_W)'(s0_x_r[HALF_W-1:0]) + (HALF_W + CY_W)'(s0_t_r[HALF_W-1:0])
                - (HALF_W + CY_W)'(s0_x0_r[HALF_W-1:0]);

  always_ff @(posedge i_clk) begin
    s1_dx_lo_r <= s1_sum[HALF_W-1:0];
    s1_carry_r <= s1_sum[HALF_W+CY_W-1:HALF_W];
    s1_x_hi_r  <= s0_x_r[2*HALF_W-1:HALF_W];
    s1_x0_hi_r <= s0_x0_r[2*HALF_W-1:HALF_W];
    s1_t_hi_r  <= s0_t_r[2*HALF_W-1:HALF_W];
    s1_recip_r <= grid_of(s0_tag_r.staged, s0_tag_r.cand, grid_r, cand_grid_r).recip;
  end

  // High halves sign-extended, so dx is signed
  logic [   DX_W-1:0]                  s2_dx_r;
  logic [RECIP_W-1:0]                  s2_recip_r;
  logic [   HALF_W:0]                  s2_dx_hi;
  logic [        1:0][1:0][HALF_W-1:0] s2_prod_lo_r;

  assign s2_dx_hi = {s1_x_hi_r[HALF_W-1], s1_x_hi_r} + {s1_t_hi_r[HALF_W-1], s1_t_hi_r}
                  - {s1_x0_hi_r[HALF_W-1], s1_x0_hi_r}
                  + {{(HALF_W + 1 - CY_W) {s1_carry_r[CY_W-1]}}, s1_carry_r};

  // The low half of dx is known a stage early, so its products start here
  // and the reciprocal drives half as many multipliers in each stage.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        s2_prod_lo_r[i][j] <= s1_dx_lo_r[LIMB_W*i+:LIMB_W] * s1_recip_r[LIMB_W*j+:LIMB_W];
      end
    end
    s2_dx_r    <= {s2_dx_hi, s1_dx_lo_r};
    s2_recip_r <= s1_recip_r;
  end

  // ==========================================================================
  // Stages 3 to 5: t = dx * recip, upper bound check dx > L
  // ==========================================================================

  logic [HALF_W-1:0] s2_length_lo;
  logic [HALF_W-1:0] s3_length_hi;
  logic [  HALF_W:0] s3_len_sub;
  logic [HALF_W+1:0] s4_len_hi;

  assign s2_length_lo = s2_tag_r.staged ? cand_grid_r[s2_tag_r.cand].length[HALF_W-1:0]
                                        : grid_r.length[HALF_W-1:0];
  assign s3_length_hi = s3_tag_r.staged ? cand_grid_r[s3_tag_r.cand].length[2*HALF_W-1:HALF_W]
                                        : grid_r.length[2*HALF_W-1:HALF_W];
  assign s3_len_sub = {1'b0, s2_length_lo} - {1'b0, s2_dx_r[HALF_W-1:0]};

  logic [     3:0][1:0][HALF_W-1:0] s3_prod_r;
  logic [DX_W-1:0]                  s3_dx_r;
  logic                             s3_len_borrow_r;
  logic                             s3_below_r;

  // Partial products, one 16x16 multiply each
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 2; j++) begin
        if (i < 2) begin
          s3_prod_r[i][j] <= s2_prod_lo_r[i][j];
        end else begin
          s3_prod_r[i][j] <= s2_dx_r[LIMB_W*i+:LIMB_W] * s2_recip_r[LIMB_W*j+:LIMB_W];
        end
      end
    end
    s3_dx_r         <= s2_dx_r;
    s3_len_borrow_r <= s3_len_sub[HALF_W];
    s3_below_r      <= s2_dx_r[DX_W-1];
  end

  // Products that do not overlap share a row
  logic [    T_W-1:0] row_a;
  logic [    T_W-1:0] row_b;
  logic [    T_W-1:0] row_c;
  logic [    T_W-1:0] row_d;
  logic [T_SPLIT+1:0] t_lo_sum;
  logic [T_SPLIT-1:0] hi_s1;
  logic [T_SPLIT-1:0] hi_c1;
  logic [T_SPLIT-1:0] hi_s2;
  logic [T_SPLIT-1:0] hi_c2;

  always_comb begin
    row_a = {s3_prod_r[3][1], s3_prod_r[2][0], s3_prod_r[0][0]};
    row_b = {LIMB_W'(0), s3_prod_r[3][0], s3_prod_r[1][0], LIMB_W'(0)};
    row_c = {LIMB_W'(0), s3_prod_r[2][1], s3_prod_r[0][1], LIMB_W'(0)};
    row_d = {HALF_W'(0), s3_prod_r[1][1], HALF_W'(0)};

    t_lo_sum = (T_SPLIT + 2)'(row_a[T_SPLIT-1:0]) + (T_SPLIT + 2)'(row_b[T_SPLIT-1:0])
             + (T_SPLIT + 2)'(row_c[T_SPLIT-1:0]) + (T_SPLIT + 2)'(row_d[T_SPLIT-1:0]);

    // Upper rows reduced to two in carry-save form, the add follows next cycle
    hi_s1 = row_a[T_W-1:T_SPLIT] ^ row_b[T_W-1:T_SPLIT] ^ row_c[T_W-1:T_SPLIT];
    hi_c1 = ((row_a[T_W-1:T_SPLIT] & row_b[T_W-1:T_SPLIT])
           | (row_a[T_W-1:T_SPLIT] & row_c[T_W-1:T_SPLIT])
           | (row_b[T_W-1:T_SPLIT] & row_c[T_W-1:T_SPLIT])) << 1;
    hi_s2 = hi_s1 ^ hi_c1 ^ row_d[T_W-1:T_SPLIT];
    hi_c2 = ((hi_s1 & hi_c1) | (hi_s1 & row_d[T_W-1:T_SPLIT])
           | (hi_c1 & row_d[T_W-1:T_SPLIT])) << 1;
  end

  assign s4_len_hi = {{2{s3_length_hi[HALF_W-1]}}, s3_length_hi}
                   - {s3_dx_r[DX_W-1], s3_dx_r[DX_W-1:HALF_W]} - (HALF_W + 2)'(s3_len_borrow_r);

  logic [T_SPLIT-1:0] s4_t_lo_r;
  logic [        1:0] s4_t_cy_r;
  logic [T_SPLIT-1:0] s4_hi_s_r;
  logic [T_SPLIT-1:0] s4_hi_c_r;
  logic [  DXU_W-1:0] s4_dx_r;
  logic               s4_below_r;
  logic               s4_above_r;

  always_ff @(posedge i_clk) begin
    s4_t_lo_r  <= t_lo_sum[T_SPLIT-1:0];
    s4_t_cy_r  <= t_lo_sum[T_SPLIT+1:T_SPLIT];
    s4_hi_s_r  <= hi_s2;
    s4_hi_c_r  <= hi_c2;
    s4_dx_r    <= s3_dx_r[DXU_W-1:0];
    s4_below_r <= s3_below_r;
    s4_above_r <= s4_len_hi[HALF_W+1];
  end

  // The shift amount is picked a stage ahead of its shifter
  logic [SHIFT_W-1:0] s4_shamt;

  assign s4_shamt = grid_of(
      s4_tag_r.staged, s4_tag_r.cand, grid_r, cand_grid_r
  ).shift - SHIFT_W'(ROUND_SH);

  logic [    T_W-1:0] s5_t_r;
  logic [SHIFT_W-1:0] s5_shamt_r;
  logic [  DXU_W-1:0] s5_dx_r;
  logic               s5_below_r;
  logic               s5_above_r;

  always_ff @(posedge i_clk) begin
    s5_t_r     <= {s4_hi_s_r + s4_hi_c_r + T_SPLIT'(s4_t_cy_r), s4_t_lo_r};
    s5_shamt_r <= s4_shamt;
    s5_dx_r    <= s4_dx_r;
    s5_below_r <= s4_below_r;
    s5_above_r <= s4_above_r;
  end

  // ==========================================================================
  // Stage 6: m = t >> (sh - 21), knot estimate and fraction with a round bit
  // ==========================================================================

  logic [M_W-1:0] s6_m;

  assign s6_m = M_W'(s5_t_r >> s5_shamt_r);

  logic [  M_W-1:0] s6_m_r;
  logic [DXU_W-1:0] s6_pitch_r;
  logic [DXU_W-1:0] s6_dx_r;
  logic             s6_below_r;
  logic             s6_above_r;

  // The pitch is picked a stage ahead of its multiply
  always_ff @(posedge i_clk) begin
    s6_m_r     <= s6_m;
    s6_pitch_r <= grid_of(s5_tag_r.staged, s5_tag_r.cand, grid_r, cand_grid_r).pitch;
    s6_dx_r    <= s5_dx_r;
    s6_below_r <= s5_below_r;
    s6_above_r <= s5_above_r;
  end

  // ==========================================================================
  // Stages 7 and 8: dx - q * P - P and the fraction in parallel
  // ==========================================================================

  knot_t         s7_q;
  logic  [U_W:0] s7_f;

  assign s7_q = s6_m_r[M_W-1:ROUND_SH];
  assign s7_f = (U_W + 1)'(((U_W + 2)'(s6_m_r[ROUND_SH-1:0]) + (U_W + 2)'(1)) >> 1);

  knot_t                       s7_q_r;
  logic  [    U_W:0]           s7_f_r;
  logic  [      3:0][QP_W-1:0] s7_qp_r;
  logic  [DXU_W-1:0]           s7_pitch_r;
  logic  [DXU_W-1:0]           s7_dx_r;
  logic                        s7_below_r;
  logic                        s7_above_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < 4; j++) begin
      s7_qp_r[j] <= s7_q * s6_pitch_r[LIMB_W*j+:LIMB_W];
    end
    s7_q_r     <= s7_q;
    s7_f_r     <= s7_f;
    s7_pitch_r <= s6_pitch_r;
    s7_dx_r    <= s6_dx_r;
    s7_below_r <= s6_below_r;
    s7_above_r <= s6_above_r;
  end

  // Sign of dx - q * P - P, low and high parts
  logic [    R0_W-1:0] qp_row0;
  logic [    R1_W-1:0] qp_row1;
  // The low half only passes its borrow on
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CMP_LO_W-1:0] cmp_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CMP_HI_W-1:0] cmp_hi;

  always_comb begin
    qp_row0 = {s7_qp_r[2], QP_GAP'(0), s7_qp_r[0]};
    qp_row1 = {s7_qp_r[3], QP_GAP'(0), s7_qp_r[1], LIMB_W'(0)};
    cmp_lo  = CMP_LO_W'(s7_dx_r[CMP_SPLIT-1:0]) - CMP_LO_W'(qp_row0[CMP_SPLIT-1:0])
            - CMP_LO_W'(qp_row1[CMP_SPLIT-1:0]) - CMP_LO_W'(s7_pitch_r[CMP_SPLIT-1:0]);
    cmp_hi  = CMP_HI_W'(s7_dx_r[DXU_W-1:CMP_SPLIT]) - CMP_HI_W'(qp_row0[R0_W-1:CMP_SPLIT])
            - CMP_HI_W'(qp_row1[R1_W-1:CMP_SPLIT]) - CMP_HI_W'(s7_pitch_r[DXU_W-1:CMP_SPLIT]);
  end

  knot_t                s8_q_r;
  logic  [       U_W:0] s8_f_r;
  logic  [ CARRY_W-1:0] s8_cmp_cy_r;
  logic  [CMP_HI_W-1:0] s8_cmp_hi_r;
  logic                 s8_below_r;
  logic                 s8_above_r;

  always_ff @(posedge i_clk) begin
    s8_q_r      <= s7_q_r;
    s8_f_r      <= s7_f_r;
    s8_cmp_cy_r <= cmp_lo[CMP_LO_W-1:CMP_SPLIT];
    s8_cmp_hi_r <= cmp_hi;
    s8_below_r  <= s7_below_r;
    s8_above_r  <= s7_above_r;
  end

  // ==========================================================================
  // Stage 9: correction, select and clamp
  // ==========================================================================

  // dx >= q * P + P when the high part reaches the low part's borrow (0 to 3),
  // so a range test stands in for the add
  logic  [    1:0] borrow_mag;
  logic            s8_corr;
  knot_t           s8_n;
  logic  [ROW_W:0] s8_k;
  loc_t            s9_loc;

  assign borrow_mag = 2'(-s8_cmp_cy_r);
  assign s8_corr    = !s8_cmp_hi_r[CMP_HI_W-1]
                   && (s8_cmp_hi_r[CMP_HI_W-2:2] != '0 || s8_cmp_hi_r[1:0] >= borrow_mag);
  assign s8_n = grid_of(s8_tag_r.staged, s8_tag_r.cand, grid_r, cand_grid_r).segments;
  assign s8_k = s8_corr ? (ROW_W + 1)'(s8_q_r) + (ROW_W + 1)'(1) : (ROW_W + 1)'(s8_q_r);

  always_comb begin
    s9_loc.outside = s8_below_r || s8_above_r;
    s9_loc.k       = knot_t'(s8_k);
    s9_loc.u       = s8_corr ? '0 : (s8_f_r[U_W] ? '1 : s8_f_r[U_W-1:0]);
    if (s8_below_r) begin
      s9_loc.k = '0;
      s9_loc.u = '0;
    end else if (s8_above_r || s8_k >= (ROW_W + 1)'(s8_n)) begin
      s9_loc.k = s8_n;
      s9_loc.u = '0;
    end
  end

  loc_t s9_loc_r;

  always_ff @(posedge i_clk) begin
    s9_loc_r <= s9_loc;
  end

  // Stage valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_tag_r <= '0;
      s1_tag_r <= '0;
      s2_tag_r <= '0;
      s3_tag_r <= '0;
      s4_tag_r <= '0;
      s5_tag_r <= '0;
      s6_tag_r <= '0;
      s7_tag_r <= '0;
      s8_tag_r <= '0;
      s9_tag_r <= '0;
    end else begin
      s0_tag_r <= issue;
      s1_tag_r <= s0_tag_r;
      s2_tag_r <= s1_tag_r;
      s3_tag_r <= s2_tag_r;
      s4_tag_r <= s3_tag_r;
      s5_tag_r <= s4_tag_r;
      s6_tag_r <= s5_tag_r;
      s7_tag_r <= s6_tag_r;
      s8_tag_r <= s7_tag_r;
      s9_tag_r <= s8_tag_r;
    end
  end

  // ==========================================================================
  // Results, go and the frame location
  // ==========================================================================

  logic done_staged;
  logic done_next;
  logic go_now;

  assign done_staged = s9_tag_r.valid && s9_tag_r.staged;
  assign done_next   = s9_tag_r.valid && !s9_tag_r.staged;
  assign go_now      = i_time.sample && i_go;

  logic [N_CANDS-1:0] stage_pend_nxt;
  logic [N_CANDS-1:0] stage_busy_nxt;
  logic               active_nxt;
  logic               armed_nxt;
  logic               nloc_valid_nxt;
  loc_t               loc_nxt;
  logic               outside_post;
  logic               stage_done_r;
  logic               stage_outside_r;

  always_comb begin
    stage_pend_nxt = stage_pend_r;
    stage_busy_nxt = stage_busy_r;
    if (issue.valid && issue.staged) begin
      stage_pend_nxt[issue.cand] = 1'b0;
    end
    if (done_staged) begin
      stage_busy_nxt[s9_tag_r.cand] = 1'b0;
    end
    if (i_stage_valid) begin
      stage_pend_nxt[i_stage_cand] = 1'b1;
      stage_busy_nxt[i_stage_cand] = 1'b1;
    end

    active_nxt     = active_r;
    armed_nxt      = armed_r;
    outside_post   = 1'b0;
    nloc_valid_nxt = nloc_valid_r;
    loc_nxt        = loc_r;

    if (done_next) begin
      nloc_valid_nxt = 1'b1;
      if (s9_loc_r.outside && armed_r) begin
        outside_post = 1'b1;
        armed_nxt    = 1'b0;
      end
    end

    if (i_time.sample) begin
      nloc_valid_nxt = 1'b0;
      if (i_go) begin
        loc_nxt    = cand_loc_r[i_go_cand];
        active_nxt = 1'b1;
        armed_nxt  = !cand_loc_r[i_go_cand].outside;
        if (cand_loc_r[i_go_cand].outside) begin
          outside_post = 1'b1;
        end
      end else if (nloc_valid_r) begin
        loc_nxt = nloc_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_pend_r    <= '0;
      stage_busy_r    <= '0;
      active_r        <= 1'b0;
      armed_r         <= 1'b0;
      nloc_valid_r    <= 1'b0;
      loc_r           <= '0;
      o_outside       <= 1'b0;
      stage_done_r    <= 1'b0;
      stage_outside_r <= 1'b0;
    end else begin
      stage_pend_r    <= stage_pend_nxt;
      stage_busy_r    <= stage_busy_nxt;
      active_r        <= active_nxt;
      armed_r         <= armed_nxt;
      nloc_valid_r    <= nloc_valid_nxt;
      loc_r           <= loc_nxt;
      o_outside       <= outside_post;
      stage_done_r    <= done_staged;
      stage_outside_r <= done_staged && s9_loc_r.outside;
    end
  end

  // Grid and position registers
  always_ff @(posedge i_clk) begin
    if (i_stage_valid) begin
      cand_grid_r[i_stage_cand] <= i_stage_grid;
      stage_pos_r[i_stage_cand] <= i_stage_pos;
    end
    if (done_staged) begin
      cand_loc_r[s9_tag_r.cand] <= s9_loc_r;
    end
    if (done_next) begin
      nloc_r <= s9_loc_r;
    end
    if (go_now) begin
      grid_r <= cand_grid_r[i_go_cand];
    end
  end

  // Done follows the write of the staged result, so a go may use it at once
  assign o_stage_done    = stage_done_r;
  assign o_stage_outside = stage_outside_r;
  assign o_loc           = loc_r;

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

  localparam int unsigned PH_NEXT_LAST = 5;

  property p_next_in_window;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_pos_next_valid |-> i_time.phase >= PHASE_W'(PH_FANOUT)
                         && i_time.phase <= PHASE_W'(PH_NEXT_LAST);
  endproperty
  a_next_in_window :
  assert property (p_next_in_window);

  // A frame's location is complete before the sample point that presents it
  property p_next_done_early;
    @(posedge i_clk) disable iff (!i_rst_n) done_next |-> !i_time.sample;
  endproperty
  a_next_done_early :
  assert property (p_next_done_early);

  property p_loc_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_time.sample |=> $stable(
        o_loc
    );
  endproperty
  a_loc_at_sample :
  assert property (p_loc_at_sample);

  property p_k_in_grid;
    @(posedge i_clk) disable iff (!i_rst_n) active_r |-> o_loc.k <= grid_r.segments;
  endproperty
  a_k_in_grid :
  assert property (p_k_in_grid);

  property p_end_knot_whole;
    @(posedge i_clk) disable iff (!i_rst_n)
      active_r && (o_loc.outside || o_loc.k == grid_r.segments) |-> o_loc.u == '0;
  endproperty
  a_end_knot_whole :
  assert property (p_end_knot_whole);

  property p_result_k_in_grid;
    @(posedge i_clk) disable iff (!i_rst_n) s8_tag_r.valid |-> s9_loc.k <= s8_n;
  endproperty
  a_result_k_in_grid :
  assert property (p_result_k_in_grid);

  property p_stage_one_at_a_time;
    @(posedge i_clk) disable iff (!i_rst_n) i_stage_valid |-> !stage_busy_r[i_stage_cand];
  endproperty
  a_stage_one_at_a_time :
  assert property (p_stage_one_at_a_time);

  // Trim rules of the correction play, as the locator relies on them
  property p_trim_held_while_staged;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && (stage_busy_r != '0) |-> $stable(
        i_trim
    );
  endproperty
  a_trim_held_while_staged :
  assert property (p_trim_held_while_staged);

  property p_relocate_unstaged;
    @(posedge i_clk) disable iff (!i_rst_n) i_correcting |-> (stage_busy_r == '0) && !i_stage_valid;
  endproperty
  a_relocate_unstaged :
  assert property (p_relocate_unstaged);

  property p_correcting_at_rest;
    @(posedge i_clk) disable iff (!i_rst_n) i_correcting |-> !i_pos_next_valid && !go_now;
  endproperty
  a_correcting_at_rest :
  assert property (p_correcting_at_rest);

  property p_go_staged;
    @(posedge i_clk) disable iff (!i_rst_n) go_now |-> !stage_busy_r[i_go_cand];
  endproperty
  a_go_staged :
  assert property (p_go_staged);
`endif

endmodule
