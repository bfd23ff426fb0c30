// ============================================================================
// bcy_fb.sv : result file, result and fault queues, abort
// ============================================================================

module bcy_fb
  import bcy_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // Only the sample flag and the frame number bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_time_t                                       i_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [      N_DET-1:0]                     i_dec_valid,
    input  result_t     [      N_DET-1:0]                     i_dec,
    input  logic                                              i_pend_valid,
    input  logic        [      DET_W-1:0]                     i_pend_channel,
    input  win_num_t                                          i_pend_window,
    output result_t     [      N_DET-1:0][N_RESULT_SLOTS-1:0] o_results,
    output logic        [      N_DET-1:0]                     o_bcast_valid,
    output result_t     [      N_DET-1:0]                     o_bcast,
    input  logic                                              i_result_pop,
    output logic                                              o_result_head_valid,
    output result_rec_t                                       o_result_head,
    output logic        [            7:0]                     o_result_count,
    output logic        [            7:0]                     o_result_drops,
    input  logic        [N_FAULT_SRC-1:0]                     i_fault_valid,
    input  fault_t      [N_FAULT_SRC-1:0]                     i_fault,
    output logic        [N_FAULT_SRC-1:0]                     o_fault_ready,
    input  logic                                              i_fault_pop,
    output logic                                              o_fault_head_valid,
    output fault_rec_t                                        o_fault_head,
    output logic        [           15:0]                     o_fault_drops,
    output logic        [            7:0]                     o_fault_count,
    input  logic        [           31:0]                     i_abort_enable,
    input  logic                                              i_abort_req_reg,
    input  logic                                              i_abort_req_seq,
    input  logic                                              i_underrun,
    input  logic                                              i_ramp_done,
    input  logic                                              i_abort_clear_req,
    output logic                                              o_abort,
    output logic                                              o_abort_done,
    output logic                                              o_abort_clear
);

  localparam int unsigned SLOT_SEL_W = $clog2(N_RESULT_SLOTS);
  localparam int unsigned RESULT_DEPTH = 32;
  localparam int unsigned RESULT_BANKS = 2;
  localparam int unsigned BANK_DEPTH = RESULT_DEPTH / RESULT_BANKS;
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned RESULT_DROP_W = 8;
  localparam int unsigned FAULT_DEPTH = 32;
  localparam int unsigned FAULT_COUNT_W = $clog2(FAULT_DEPTH + 1);
  localparam int unsigned FAULT_DROP_W = 16;
  localparam int unsigned FRAME_LSB = PHASE_W;
  // An abort ends a channel's open and waiting windows in consecutive cycles,
  // so a channel can have two records waiting to be queued
  localparam int unsigned HOLD_DEPTH = 2;
  // Every waiting record arrived in the last 32 cycles, one mask per cycle
  localparam int unsigned MASK_DEPTH = HOLD_DEPTH * FRAME_CYCLES;
  localparam int unsigned MASK_COUNT_W = $clog2(MASK_DEPTH + 1);
  localparam int unsigned BITS_W = $clog2(N_DET + 1);

  // One-hot of the lowest set bit, with a log-depth prefix OR
  function automatic logic [N_DET-1:0] lowest_one(input logic [N_DET-1:0] bits);
    logic [N_DET-1:0] below;
    below = bits << 1;
    for (int k = 1; k < N_DET; k = k * 2) begin
      below = below | (below << k);
    end
    return bits & ~below;
  endfunction

  // Set bits of a mask, by a balanced adder tree
  function automatic logic [BITS_W-1:0] count_bits(input logic [N_DET-1:0] bits);
    logic [N_DET-1:0][BITS_W-1:0] level;
    for (int i = 0; i < N_DET; i++) begin
      level[i] = BITS_W'(bits[i]);
    end
    for (int width = N_DET / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [DET_W-1:0] encode_channel(input logic [N_DET-1:0] one_hot);
    logic [DET_W-1:0] index;
    index = '0;
    for (int c = 0; c < N_DET; c++) begin
      if (one_hot[c]) begin
        index = index | DET_W'(c);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Result register file and broadcast
  // ==========================================================================

  result_t [N_DET-1:0][N_RESULT_SLOTS-1:0] results_r;
  logic    [N_DET-1:0]                     bcast_valid_r;
  result_t [N_DET-1:0]                     bcast_r;
  result_t [N_DET-1:0][    HOLD_DEPTH-1:0] hold_r;
  logic    [N_DET-1:0]                     hold_write_r;
  logic    [N_DET-1:0]                     hold_read_r;
  logic    [N_DET-1:0]                     hold_advance;

  // A pending write wins over a decision on the same entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < N_DET; c++) begin
        for (int s = 0; s < N_RESULT_SLOTS; s++) begin
          results_r[c][s] <= '{window: '0, result: RES_NONE};
        end
      end
    end else begin
      for (int c = 0; c < N_DET; c++) begin
        for (int s = 0; s < N_RESULT_SLOTS; s++) begin
          if (i_pend_valid && (i_pend_channel == DET_W'(c)) &&
              (i_pend_window[SLOT_SEL_W-1:0] == SLOT_SEL_W'(s))) begin
            results_r[c][s] <= '{window: i_pend_window, result: RES_PENDING};
          end else if (i_dec_valid[c] &&
                       (i_dec[c].window[SLOT_SEL_W-1:0] == SLOT_SEL_W'(s)) &&
                       (results_r[c][s].window == i_dec[c].window)) begin
            results_r[c][s] <= i_dec[c];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_valid_r <= '0;
    end else begin
      bcast_valid_r <= i_dec_valid;
    end
  end

  // Each channel keeps its records in two entries until they are queued
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_DET; c++) begin
      if (i_dec_valid[c]) begin
        bcast_r[c]                 <= i_dec[c];
        hold_r[c][hold_write_r[c]] <= i_dec[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_write_r <= '0;
      hold_read_r  <= '0;
    end else begin
      hold_write_r <= hold_write_r ^ i_dec_valid;
      hold_read_r  <= hold_read_r ^ hold_advance;
    end
  end

  assign o_results     = results_r;
  assign o_bcast_valid = bcast_valid_r;
  assign o_bcast       = bcast_r;

  // ==========================================================================
  // Decision serializer
  // ==========================================================================

  // Each cycle's decisions enter as one channel mask, oldest mask first.
  // Two records leave per cycle, across the first two masks. With at most two
  // records per channel, every record leaves within 32 cycles.
  logic [  MASK_DEPTH-1:0][ N_DET-1:0] mask_q_r;
  logic [MASK_COUNT_W-1:0]             mask_count_r;
  logic [  MASK_DEPTH+1:0]             count_onehot_r;
  logic [  MASK_DEPTH+1:0]             count_onehot_nxt;
  logic [      BITS_W-1:0]             head_bits_r;
  logic [      BITS_W-1:0]             next_bits_r;
  logic [      BITS_W-1:0]             head_bits_nxt;
  logic [      BITS_W-1:0]             next_bits_nxt;
  logic [      BITS_W-1:0]             push_bits;
  logic [             3:0][BITS_W-1:0] bits_picked;
  logic [       N_DET-1:0]             head_mask;
  logic [       N_DET-1:0]             next_mask;
  logic [       N_DET-1:0]             first_pick;
  logic [       N_DET-1:0]             head_rest;
  logic                                second_in_head;
  logic [       N_DET-1:0]             second_pick;
  logic [       N_DET-1:0]             head_left;
  logic [       N_DET-1:0]             next_left;
  logic                                pick0_valid;
  logic                                pick1_valid;
  logic [             1:0]             mask_shift;
  logic [             2:0]             shift_by;
  logic [MASK_COUNT_W-1:0]             mask_base;
  logic                                mask_push;
  logic [  MASK_DEPTH-1:0]             push_here;
  logic [  MASK_DEPTH+1:0][ N_DET-1:0] mask_picked;
  logic [       N_DET-1:0]             shifted_mask;
  logic                                shifted_count;
  logic [  MASK_DEPTH-1:0][ N_DET-1:0] mask_q_nxt;

  assign head_mask      = mask_q_r[0];
  assign next_mask      = mask_q_r[1];
  assign first_pick     = lowest_one(head_mask);
  assign head_rest      = head_mask & ~first_pick;
  assign second_in_head = (head_bits_r >= BITS_W'(2));
  assign second_pick    = second_in_head ? lowest_one(head_rest) : lowest_one(next_mask);
  assign head_left      = head_rest & ~(second_in_head ? second_pick : '0);
  assign next_left      = next_mask & ~(second_in_head ? '0 : second_pick);
  assign pick0_valid    = (head_bits_r != '0);
  assign pick1_valid    = second_in_head || (next_bits_r != '0);
  assign mask_push      = |i_dec_valid;
  assign push_bits      = count_bits(i_dec_valid);

  // The shift selects every entry, so it comes from registered bit counts
  // of the first two masks rather than from the picks. A head of one bit
  // empties and takes the second pick from the next mask, which empties too
  // if it holds one bit. A head of two bits empties alone. Masks beyond the
  // count are zero, and every mask within it is not.
  always_comb begin
    mask_shift = 2'd0;
    if (head_bits_r == BITS_W'(1)) begin
      mask_shift = (next_bits_r == BITS_W'(1)) ? 2'd2 : 2'd1;
    end else if (head_bits_r == BITS_W'(2)) begin
      mask_shift = 2'd1;
    end
    mask_base = mask_count_r - MASK_COUNT_W'(mask_shift);
    for (int k = 0; k < 3; k++) begin
      shift_by[k] = (mask_shift == 2'(k));
    end

    mask_picked                 = '0;
    mask_picked[MASK_DEPTH-1:0] = mask_q_r;
    mask_picked[0]              = head_left;
    mask_picked[1]              = next_left;

    // The push lands at the count less the shift, read from the one-hot
    // count. One-hot selects with constant indices keep every read in range.
    for (int i = 0; i < MASK_DEPTH; i++) begin
      shifted_mask  = '0;
      shifted_count = 1'b0;
      for (int k = 0; k < 3; k++) begin
        shifted_mask  = shifted_mask | ({N_DET{shift_by[k]}} & mask_picked[i+k]);
        shifted_count = shifted_count | (shift_by[k] && count_onehot_r[i+k]);
      end
      push_here[i]  = mask_push && shifted_count;
      mask_q_nxt[i] = push_here[i] ? i_dec_valid : shifted_mask;
    end

    // Bit counts of the masks that become the first two
    bits_picked[0] = second_in_head ? head_bits_r - BITS_W'(2) : '0;
    bits_picked[1] = next_bits_r;
    if ((head_bits_r == BITS_W'(1)) && (next_bits_r != '0)) begin
      bits_picked[1] = next_bits_r - BITS_W'(1);
    end
    bits_picked[2] = count_bits(mask_q_r[2]);
    bits_picked[3] = count_bits(mask_q_r[3]);
    head_bits_nxt  = '0;
    next_bits_nxt  = '0;
    for (int k = 0; k < 3; k++) begin
      head_bits_nxt = head_bits_nxt | ({BITS_W{shift_by[k]}} & bits_picked[k]);
      next_bits_nxt = next_bits_nxt | ({BITS_W{shift_by[k]}} & bits_picked[k+1]);
    end
    if (push_here[0]) begin
      head_bits_nxt = push_bits;
    end
    if (push_here[1]) begin
      next_bits_nxt = push_bits;
    end

    count_onehot_nxt = count_onehot_r;
    if (mask_shift == 2'd1) begin
      count_onehot_nxt = count_onehot_r >> 1;
    end else if (mask_shift == 2'd2) begin
      count_onehot_nxt = count_onehot_r >> 2;
    end
    if (mask_push) begin
      count_onehot_nxt = count_onehot_nxt << 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_q_r       <= '0;
      mask_count_r   <= '0;
      count_onehot_r <= (MASK_DEPTH + 2)'(1);
      head_bits_r    <= '0;
      next_bits_r    <= '0;
    end else begin
      mask_q_r       <= mask_q_nxt;
      mask_count_r   <= mask_base + MASK_COUNT_W'(mask_push);
      count_onehot_r <= count_onehot_nxt;
      head_bits_r    <= head_bits_nxt;
      next_bits_r    <= next_bits_nxt;
    end
  end

  logic [1:0]            pick_valid_r;
  logic [1:0][DET_W-1:0] pick_channel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= '0;
    end else begin
      pick_valid_r <= {pick1_valid, pick0_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    pick_channel_r[0] <= encode_channel(first_pick);
    pick_channel_r[1] <= encode_channel(second_pick);
  end

  // ==========================================================================
  // Result queue
  // ==========================================================================

  // Two interleaved banks take two records per cycle in order
  result_rec_t [               1:0]                   record;
  logic        [RESULT_COUNT_W-1:0]                   result_count_r;
  logic        [  RESULT_COUNT_W:0]                   result_room;
  logic                                               result_pop;
  logic        [               1:0]                   push_ok;
  logic                                               write_bank_r;
  logic                                               read_bank_r;
  logic        [  RESULT_BANKS-1:0]                   bank_push;
  result_rec_t [  RESULT_BANKS-1:0]                   bank_push_data;
  logic        [  RESULT_BANKS-1:0]                   bank_pop;
  logic        [  RESULT_BANKS-1:0]                   bank_head_valid;
  result_rec_t [  RESULT_BANKS-1:0]                   bank_head;
  logic        [  RESULT_BANKS-1:0][BANK_COUNT_W-1:0] bank_count;
  logic        [ RESULT_DROP_W-1:0]                   result_drops_r;
  logic        [               1:0]                   drop_count;

  logic                                               same_channel;
  logic                                               second_entry;

  // Both picks can name one channel, whose two records then leave together
  assign same_channel = (&pick_valid_r) && (pick_channel_r[0] == pick_channel_r[1]);
  assign second_entry = hold_read_r[pick_channel_r[1]] ^ same_channel;

  always_comb begin
    record[0].channel = pick_channel_r[0];
    record[0].window  = hold_r[pick_channel_r[0]][hold_read_r[pick_channel_r[0]]].window;
    record[0].result  = hold_r[pick_channel_r[0]][hold_read_r[pick_channel_r[0]]].result;
    record[1].channel = pick_channel_r[1];
    record[1].window  = hold_r[pick_channel_r[1]][second_entry].window;
    record[1].result  = hold_r[pick_channel_r[1]][second_entry].result;
    for (int c = 0; c < N_DET; c++) begin
      hold_advance[c] = (pick_valid_r[0] && (pick_channel_r[0] == DET_W'(c))) ^
                        (pick_valid_r[1] && (pick_channel_r[1] == DET_W'(c)));
    end
  end

  assign result_pop = i_result_pop && (result_count_r != '0);
  assign result_room = (RESULT_COUNT_W + 1)'(RESULT_DEPTH) - (RESULT_COUNT_W + 1)'(result_count_r) +
                       (RESULT_COUNT_W + 1)'(result_pop);
  assign push_ok[0] = pick_valid_r[0] && (result_room >= (RESULT_COUNT_W + 1)'(1));
  assign push_ok[1] = pick_valid_r[1] && (result_room >= (RESULT_COUNT_W + 1)'(2));
  assign drop_count = 2'(pick_valid_r[0] && !push_ok[0]) + 2'(pick_valid_r[1] && !push_ok[1]);

  always_comb begin
    bank_push      = '0;
    bank_push_data = record;
    bank_pop       = '0;
    if (write_bank_r) begin
      bank_push[1]      = push_ok[0];
      bank_push[0]      = push_ok[1];
      bank_push_data[1] = record[0];
      bank_push_data[0] = record[1];
    end else begin
      bank_push[0] = push_ok[0];
      bank_push[1] = push_ok[1];
    end
    bank_pop[read_bank_r] = result_pop;
  end

  for (genvar b = 0; b < RESULT_BANKS; b++) begin : g_result_bank
    bcy_fifo #(
        .WIDTH($bits(result_rec_t)),
        .DEPTH(BANK_DEPTH)
    ) u_result_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (bank_push[b]),
        .i_push_data (bank_push_data[b]),
        .i_pop       (bank_pop[b]),
        .o_head_valid(bank_head_valid[b]),
        .o_head      (bank_head[b]),
        .o_count     (bank_count[b])
    );
  end

  // Result count and dropped results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_count_r <= '0;
      write_bank_r   <= 1'b0;
      read_bank_r    <= 1'b0;
      result_drops_r <= '0;
    end else begin
      result_count_r <= result_count_r + RESULT_COUNT_W'(push_ok[0]) +
                        RESULT_COUNT_W'(push_ok[1]) - RESULT_COUNT_W'(result_pop);
      write_bank_r <= write_bank_r ^ (push_ok[0] ^ push_ok[1]);
      read_bank_r <= read_bank_r ^ result_pop;
      if ((RESULT_DROP_W + 1)'(result_drops_r) + (RESULT_DROP_W + 1)'(drop_count) >
          (RESULT_DROP_W + 1)'({RESULT_DROP_W{1'b1}})) begin
        result_drops_r <= '1;
      end else begin
        result_drops_r <= result_drops_r + RESULT_DROP_W'(drop_count);
      end
    end
  end

  assign o_result_head_valid = (result_count_r != '0);
  assign o_result_head       = bank_head[read_bank_r];
  assign o_result_count      = 8'(result_count_r);
  assign o_result_drops      = result_drops_r;

  // ==========================================================================
  // Fault arbiter and queue
  // ==========================================================================

  logic   [N_FAULT_SRC-1:0] fault_above_r;
  logic   [N_FAULT_SRC-1:0] fault_upper;
  logic   [N_FAULT_SRC-1:0] fault_grant;
  logic   [N_FAULT_SRC-1:0] fault_enabled;
  logic                     fault_accept;
  fault_t                   fault_granted;
  logic                     fault_abort_req;

  // Round robin: sources above the last grant come first
  always_comb begin
    fault_upper = i_fault_valid & fault_above_r;
    fault_grant = '0;
    for (int s = N_FAULT_SRC - 1; s >= 0; s--) begin
      if (i_fault_valid[s]) begin
        fault_grant = N_FAULT_SRC'(1) << s;
      end
    end
    for (int s = N_FAULT_SRC - 1; s >= 0; s--) begin
      if (fault_upper[s]) begin
        fault_grant = N_FAULT_SRC'(1) << s;
      end
    end
  end

  always_comb begin
    fault_granted = '0;
    for (int s = 0; s < N_FAULT_SRC; s++) begin
      fault_enabled[s] = i_abort_enable[i_fault[s].code];
      if (fault_grant[s]) begin
        fault_granted = fault_granted | i_fault[s];
      end
    end
  end

  assign fault_accept    = |i_fault_valid;
  assign fault_abort_req = |(fault_grant & fault_enabled);
  assign o_fault_ready   = fault_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_above_r <= '1;
    end else if (fault_accept) begin
      // Sources strictly above the granted one
      fault_above_r <= ~((fault_grant << 1) - N_FAULT_SRC'(1));
    end
  end

  logic                           accepted_valid_r;
  fault_rec_t                     accepted_r;
  logic                           fault_push;
  logic                           fault_pop;
  logic       [FAULT_COUNT_W-1:0] fault_count;
  logic       [ FAULT_DROP_W-1:0] fault_drops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_valid_r <= 1'b0;
    end else begin
      accepted_valid_r <= fault_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fault_accept) begin
      accepted_r.code  <= fault_granted.code;
      accepted_r.index <= fault_granted.index;
      accepted_r.frame <= i_time.tick[FRAME_LSB+:FRAME_TAG_W];
    end
  end

  assign fault_pop  = i_fault_pop && o_fault_head_valid;
  assign fault_push = accepted_valid_r && ((32'(fault_count) < FAULT_DEPTH) || fault_pop);

  bcy_fifo #(
      .WIDTH($bits(fault_rec_t)),
      .DEPTH(FAULT_DEPTH)
  ) u_fault_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (fault_push),
      .i_push_data (accepted_r),
      .i_pop       (fault_pop),
      .o_head_valid(o_fault_head_valid),
      .o_head      (o_fault_head),
      .o_count     (fault_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_drops_r <= '0;
    end else if (accepted_valid_r && !fault_push && (fault_drops_r != '1)) begin
      fault_drops_r <= fault_drops_r + 1'b1;
    end
  end

  assign o_fault_drops = fault_drops_r;
  assign o_fault_count = 8'(fault_count);

  // ==========================================================================
  // Abort controller
  // ==========================================================================

  // The first ramp frame's last slot leaves bcy_post N_SLOTS - 1 + HORNER_LAT
  // + POST_LAT cycles after the abort rises, and its done flag is registered
  // once more. Done is held off until then, so no clear can overtake the
  // abort in any unit whatever the ramp flag shows.
  localparam int unsigned RAMP_AGE = N_SLOTS + HORNER_LAT + POST_LAT;
  localparam int unsigned AGE_W = $clog2(RAMP_AGE + 1);

  logic             abort_req;
  logic             abort_pending_r;
  logic             abort_r;
  logic             abort_clear_r;
  logic [AGE_W-1:0] abort_age_r;
  logic             ramp_ran;
  logic             clear_accept;

  assign abort_req    = i_abort_req_reg || i_abort_req_seq || i_underrun || fault_abort_req;
  assign ramp_ran     = (abort_age_r == AGE_W'(RAMP_AGE));
  assign clear_accept = i_abort_clear_req && o_abort_done;

  // A request made while the abort is high joins that abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_pending_r <= 1'b0;
      abort_r         <= 1'b0;
      abort_clear_r   <= 1'b0;
    end else begin
      abort_clear_r <= clear_accept;
      if (abort_r) begin
        abort_pending_r <= 1'b0;
        if (clear_accept) begin
          abort_r <= 1'b0;
        end
      end else if (abort_pending_r && i_time.sample) begin
        abort_pending_r <= 1'b0;
        abort_r         <= 1'b1;
      end else if (abort_req) begin
        abort_pending_r <= 1'b1;
      end
    end
  end

  // Cycles since the abort rose, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !abort_r) begin
      abort_age_r <= '0;
    end else if (!ramp_ran) begin
      abort_age_r <= abort_age_r + AGE_W'(1);
    end
  end

  assign o_abort       = abort_r;
  assign o_abort_done  = abort_r && ramp_ran && i_ramp_done;
  assign o_abort_clear = abort_clear_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Records held per channel
  logic [N_DET-1:0][1:0] held_r;
  logic [N_DET-1:0][1:0] held_read;

  always_comb begin
    for (int c = 0; c < N_DET; c++) begin
      held_read[c] = 2'(pick_valid_r[0] && (pick_channel_r[0] == DET_W'(c))) +
                     2'(pick_valid_r[1] && (pick_channel_r[1] == DET_W'(c)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int c = 0; c < N_DET; c++) begin
        held_r[c] <= held_r[c] + 2'(i_dec_valid[c]) - held_read[c];
      end
    end
  end

  property p_one_fault_accept;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_fault_ready
    ) && ((o_fault_ready & ~i_fault_valid) == '0);
  endproperty
  a_one_fault_accept :
  assert property (p_one_fault_accept);

  property p_fault_always_accepted;
    @(posedge i_clk) disable iff (!i_rst_n) (|i_fault_valid) |-> (|o_fault_ready);
  endproperty
  a_fault_always_accepted :
  assert property (p_fault_always_accepted);

  property p_abort_rises_at_sample;
    @(posedge i_clk) disable iff (!i_rst_n) !abort_r ##1 abort_r |-> $past(
        i_time.sample
    );
  endproperty
  a_abort_rises_at_sample :
  assert property (p_abort_rises_at_sample);

  property p_clear_after_done;
    @(posedge i_clk) disable iff (!i_rst_n) abort_clear_r |-> !abort_r && $past(
        o_abort_done && i_abort_clear_req
    );
  endproperty
  a_clear_after_done :
  assert property (p_clear_after_done);

  // The abort has been high in each of the RAMP_AGE cycles before a clear
  logic [RAMP_AGE-1:0] abort_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_history_r <= '0;
    end else begin
      abort_history_r <= {abort_history_r[RAMP_AGE-2:0], abort_r};
    end
  end

  // The age counts a run of cycles that the history holds
  logic [RAMP_AGE-1:0] age_mask;

  always_comb begin
    for (int k = 0; k < RAMP_AGE; k++) begin
      age_mask[k] = (32'(abort_age_r) > k);
    end
  end

  property p_age_in_history;
    @(posedge i_clk) disable iff (!i_rst_n) (age_mask & ~abort_history_r) == '0;
  endproperty
  a_age_in_history :
  assert property (p_age_in_history);

  property p_clear_after_ramp_frame;
    @(posedge i_clk) disable iff (!i_rst_n) clear_accept |-> abort_r && (&abort_history_r);
  endproperty
  a_clear_after_ramp_frame :
  assert property (p_clear_after_ramp_frame);

  property p_mask_queue_bound;
    @(posedge i_clk) disable iff (!i_rst_n) mask_push |-> (32'(mask_base) < MASK_DEPTH);
  endproperty
  a_mask_queue_bound :
  assert property (p_mask_queue_bound);

  property p_mask_count_onehot;
    @(posedge i_clk) disable iff (!i_rst_n)
      count_onehot_r == ((MASK_DEPTH + 2)'(1) << mask_count_r);
  endproperty
  a_mask_count_onehot :
  assert property (p_mask_count_onehot);

  property p_mask_bits;
    @(posedge i_clk) disable iff (!i_rst_n) (32'(head_bits_r) == $countones(
        head_mask
    )) && (32'(next_bits_r) == $countones(
        next_mask
    ));
  endproperty
  a_mask_bits :
  assert property (p_mask_bits);

  property p_mask_shift_head;
    @(posedge i_clk) disable iff (!i_rst_n)
      (mask_shift != 2'd0) == ((head_mask != '0) && (head_left == '0));
  endproperty
  a_mask_shift_head :
  assert property (p_mask_shift_head);

  property p_mask_shift_next;
    @(posedge i_clk) disable iff (!i_rst_n)
      (mask_shift == 2'd2) == ((head_mask != '0) && (head_left == '0) && (next_left == '0) &&
                               (mask_count_r >= MASK_COUNT_W'(2)));
  endproperty
  a_mask_shift_next :
  assert property (p_mask_shift_next);

  property p_mask_queue_dense;
    @(posedge i_clk) disable iff (!i_rst_n) (mask_count_r == '0) == (head_mask == '0);
  endproperty
  a_mask_queue_dense :
  assert property (p_mask_queue_dense);

  for (genvar c = 0; c < N_DET; c++) begin : g_hold_checks
    property p_hold_no_overflow;
      @(posedge i_clk) disable iff (!i_rst_n)
        (held_read[c] <= held_r[c]) && (held_r[c] - held_read[c] + 2'(i_dec_valid[c]) <= 2'(HOLD_DEPTH));
    endproperty
    a_hold_no_overflow :
    assert property (p_hold_no_overflow);
  end

  property p_result_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
      (32'(result_count_r) <= RESULT_DEPTH) &&
      (result_count_r == RESULT_COUNT_W'(bank_count[0]) + RESULT_COUNT_W'(bank_count[1]));
  endproperty
  a_result_count_bound :
  assert property (p_result_count_bound);

  property p_result_head_agrees;
    @(posedge i_clk) disable iff (!i_rst_n) o_result_head_valid == bank_head_valid[read_bank_r];
  endproperty
  a_result_head_agrees :
  assert property (p_result_head_agrees);
`endif

endmodule
