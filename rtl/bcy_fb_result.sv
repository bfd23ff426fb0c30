// ============================================================================
// bcy_fb_result.sv : decision serializer and result queue
// ============================================================================

module bcy_fb_result
  import bcy_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic        [        N_DET-1:0] i_dec_valid,
    input  result_t     [        N_DET-1:0] i_dec,
    input  logic                            i_cam_valid,
    input  cam_result_t                     i_cam,
    input  logic                            i_pop,
    output logic                            o_head_valid,
    output result_rec_t                     o_head,
    output logic                            o_head_source,
    output logic        [QUEUE_COUNT_W-1:0] o_count,
    output logic        [QUEUE_COUNT_W-1:0] o_drops
);

  // Channels first, then one source per lane
  localparam int unsigned N_SRC = N_DET + N_LANES;
  localparam int unsigned SRC_W = $clog2(N_SRC);
  localparam int unsigned SRC_POW = 2 ** SRC_W;
  localparam int unsigned RESULT_CODE_W = $bits(result_e);

  typedef struct packed {
    win_num_t                 window;
    logic [RESULT_CODE_W-1:0] code;
  } src_rec_t;

  typedef struct packed {
    logic        source;
    result_rec_t record;
  } queue_rec_t;

  localparam int unsigned RESULT_DEPTH = 32;
  localparam int unsigned RESULT_BANKS = 2;
  localparam int unsigned BANK_DEPTH = RESULT_DEPTH / RESULT_BANKS;
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned RESULT_DROP_W = QUEUE_COUNT_W;
  // An abort ends a channel's open and waiting windows in consecutive cycles,
  // so a channel can have two records waiting to be queued. A lane posts at
  // most one record per frame.
  localparam int unsigned HOLD_DEPTH = 2;
  // Two records leave per cycle, so every waiting record arrived in the last
  // HOLD_DEPTH * N_SRC / N_PICKS cycles, one mask per cycle
  localparam int unsigned N_PICKS = 2;
  localparam int unsigned MASK_DEPTH = HOLD_DEPTH * N_SRC / N_PICKS;
  localparam int unsigned MASK_COUNT_W = $clog2(MASK_DEPTH + 1);
  localparam int unsigned BITS_W = $clog2(N_SRC + 1);
  // Picks per cycle and mask shifts
  localparam int unsigned PICK_COUNT_W = $clog2(N_PICKS + 1);
  localparam int unsigned N_SHIFTS = N_PICKS + 1;
  localparam int unsigned MASK_SHIFT_W = $clog2(N_SHIFTS);

  // One-hot of the lowest set bit, with a log-depth prefix OR
  function automatic logic [N_SRC-1:0] lowest_one(input logic [N_SRC-1:0] bits);
    logic [N_SRC-1:0] below;
    below = bits << 1;
    for (int k = 1; k < N_SRC; k = k * 2) begin
      below = below | (below << k);
    end
    return bits & ~below;
  endfunction

  // Set bits of a mask, by a balanced adder tree padded to a power of two
  function automatic logic [BITS_W-1:0] count_bits(input logic [N_SRC-1:0] bits);
    logic [SRC_POW-1:0][BITS_W-1:0] level;
    level = '0;
    for (int i = 0; i < N_SRC; i++) begin
      level[i] = BITS_W'(bits[i]);
    end
    for (int width = SRC_POW / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [SRC_W-1:0] encode_source(input logic [N_SRC-1:0] one_hot);
    logic [SRC_W-1:0] index;
    index = '0;
    for (int c = 0; c < N_SRC; c++) begin
      if (one_hot[c]) begin
        index = index | SRC_W'(c);
      end
    end
    return index;
  endfunction

  // ==========================================================================
  // Sources
  // ==========================================================================

  logic     [N_SRC-1:0] src_valid;
  src_rec_t [N_SRC-1:0] src_rec;

  always_comb begin
    for (int c = 0; c < N_DET; c++) begin
      src_valid[c] = i_dec_valid[c];
      src_rec[c]   = '{window: i_dec[c].window, code: i_dec[c].result};
    end
    for (int l = 0; l < N_LANES; l++) begin
      src_valid[N_DET+l] = i_cam_valid && (i_cam.lane == LANE_W'(l));
      src_rec[N_DET+l]   = '{window: i_cam.window, code: i_cam.outcome};
    end
  end

  // ==========================================================================
  // Held records
  // ==========================================================================

  // Each source keeps its records in two entries until they are queued
  src_rec_t [N_SRC-1:0][HOLD_DEPTH-1:0] hold_r;
  logic     [N_SRC-1:0]                 hold_write_r;
  logic     [N_SRC-1:0]                 hold_read_r;
  logic     [N_SRC-1:0]                 hold_advance;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_SRC; c++) begin
      if (src_valid[c]) begin
        hold_r[c][hold_write_r[c]] <= src_rec[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_write_r <= '0;
      hold_read_r  <= '0;
    end else begin
      hold_write_r <= hold_write_r ^ src_valid;
      hold_read_r  <= hold_read_r ^ hold_advance;
    end
  end

  // ==========================================================================
  // Decision serializer
  // ==========================================================================

  // Each cycle's decisions enter as one source mask, oldest mask first.
  // Two records leave per cycle, across the first two masks. With at most two
  // records per source, every record leaves within MASK_DEPTH cycles.
  logic [  MASK_DEPTH-1:0][ N_SRC-1:0] mask_q_r;
  logic [MASK_COUNT_W-1:0]             mask_count_r;
  logic [  MASK_DEPTH+1:0]             count_onehot_r;
  logic [  MASK_DEPTH+1:0]             count_onehot_nxt;
  logic [      BITS_W-1:0]             head_bits_r;
  logic [      BITS_W-1:0]             next_bits_r;
  logic [      BITS_W-1:0]             head_bits_nxt;
  logic [      BITS_W-1:0]             next_bits_nxt;
  logic [      BITS_W-1:0]             push_bits;
  logic [      N_SHIFTS:0][BITS_W-1:0] bits_picked;
  logic [       N_SRC-1:0]             head_mask;
  logic [       N_SRC-1:0]             next_mask;
  logic [       N_SRC-1:0]             first_pick;
  logic [       N_SRC-1:0]             head_rest;
  logic                                second_in_head;
  logic [       N_SRC-1:0]             second_pick;
  logic [       N_SRC-1:0]             head_left;
  logic [       N_SRC-1:0]             next_left;
  logic                                pick0_valid;
  logic                                pick1_valid;
  logic [MASK_SHIFT_W-1:0]             mask_shift;
  logic [    N_SHIFTS-1:0]             shift_by;
  logic [MASK_COUNT_W-1:0]             mask_base;
  logic                                mask_push;
  logic [  MASK_DEPTH-1:0]             push_here;
  logic [  MASK_DEPTH+1:0][ N_SRC-1:0] mask_picked;
  logic [       N_SRC-1:0]             shifted_mask;
  logic                                shifted_count;
  logic [  MASK_DEPTH-1:0][ N_SRC-1:0] mask_q_nxt;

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
  assign mask_push      = |src_valid;
  assign push_bits      = count_bits(src_valid);

  // The shift selects every entry, so it comes from registered bit counts
  // of the first two masks rather than from the picks. A head of one bit
  // empties and takes the second pick from the next mask, which empties too
  // if it holds one bit. A head of two bits empties alone. Masks beyond the
  // count are zero, and every mask within it is not.
  always_comb begin
    mask_shift = MASK_SHIFT_W'(0);
    if (head_bits_r == BITS_W'(1)) begin
      mask_shift = (next_bits_r == BITS_W'(1)) ? MASK_SHIFT_W'(2) : MASK_SHIFT_W'(1);
    end else if (head_bits_r == BITS_W'(2)) begin
      mask_shift = MASK_SHIFT_W'(1);
    end
    mask_base = mask_count_r - MASK_COUNT_W'(mask_shift);
    for (int k = 0; k < N_SHIFTS; k++) begin
      shift_by[k] = (mask_shift == MASK_SHIFT_W'(k));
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
      for (int k = 0; k < N_SHIFTS; k++) begin
        shifted_mask  = shifted_mask | ({N_SRC{shift_by[k]}} & mask_picked[i+k]);
        shifted_count = shifted_count | (shift_by[k] && count_onehot_r[i+k]);
      end
      push_here[i]  = mask_push && shifted_count;
      mask_q_nxt[i] = push_here[i] ? src_valid : shifted_mask;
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
    for (int k = 0; k < N_SHIFTS; k++) begin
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
    if (mask_shift == MASK_SHIFT_W'(1)) begin
      count_onehot_nxt = count_onehot_r >> 1;
    end else if (mask_shift == MASK_SHIFT_W'(2)) begin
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

  logic [N_PICKS-1:0]            pick_valid_r;
  logic [N_PICKS-1:0][SRC_W-1:0] pick_source_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= '0;
    end else begin
      pick_valid_r <= {pick1_valid, pick0_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    pick_source_r[0] <= encode_source(first_pick);
    pick_source_r[1] <= encode_source(second_pick);
  end

  // ==========================================================================
  // Result queue
  // ==========================================================================

  // Two interleaved banks take two records per cycle in order
  queue_rec_t [       N_PICKS-1:0]                   record;
  src_rec_t   [       N_PICKS-1:0]                   picked;
  logic       [RESULT_COUNT_W-1:0]                   result_count_r;
  logic       [  RESULT_COUNT_W:0]                   result_room;
  logic                                              result_pop;
  logic       [       N_PICKS-1:0]                   push_ok;
  logic                                              write_bank_r;
  logic                                              read_bank_r;
  logic       [  RESULT_BANKS-1:0]                   bank_push;
  queue_rec_t [  RESULT_BANKS-1:0]                   bank_push_data;
  logic       [  RESULT_BANKS-1:0]                   bank_pop;
  logic       [  RESULT_BANKS-1:0]                   bank_head_valid;
  queue_rec_t [  RESULT_BANKS-1:0]                   bank_head;
  logic       [  RESULT_BANKS-1:0][BANK_COUNT_W-1:0] bank_count;
  logic       [ RESULT_DROP_W-1:0]                   result_drops_r;
  logic       [  PICK_COUNT_W-1:0]                   drop_count;

  logic                                              same_channel;
  logic                                              second_entry;

  // Both picks can name one source, whose two records then leave together
  assign same_channel = (&pick_valid_r) && (pick_source_r[0] == pick_source_r[1]);

  // The source count is not a power of two, so the entries are selected by
  // compare rather than by index to keep every read in range. A lane's
  // record keeps the lane in the low channel bits.
  always_comb begin
    picked       = '0;
    second_entry = same_channel;
    for (int c = 0; c < N_SRC; c++) begin
      if (pick_source_r[0] == SRC_W'(c)) begin
        picked[0] = hold_r[c][hold_read_r[c]];
      end
      if (pick_source_r[1] == SRC_W'(c)) begin
        second_entry = hold_read_r[c] ^ same_channel;
      end
    end
    for (int c = 0; c < N_SRC; c++) begin
      if (pick_source_r[1] == SRC_W'(c)) begin
        picked[1] = hold_r[c][second_entry];
      end
    end
    for (int k = 0; k < N_PICKS; k++) begin
      record[k].source = (pick_source_r[k] >= SRC_W'(N_DET));
      record[k].record.channel = record[k].source ? DET_W'(pick_source_r[k] - SRC_W'(N_DET))
                                                  : DET_W'(pick_source_r[k]);
      record[k].record.window = picked[k].window;
      record[k].record.result = result_e'(picked[k].code);
    end
    for (int c = 0; c < N_SRC; c++) begin
      hold_advance[c] = (pick_valid_r[0] && (pick_source_r[0] == SRC_W'(c))) ^
                        (pick_valid_r[1] && (pick_source_r[1] == SRC_W'(c)));
    end
  end

  assign result_pop = i_pop && (result_count_r != '0);
  assign result_room = (RESULT_COUNT_W + 1)'(RESULT_DEPTH) - (RESULT_COUNT_W + 1)'(result_count_r) +
                       (RESULT_COUNT_W + 1)'(result_pop);
  assign push_ok[0] = pick_valid_r[0] && (result_room >= (RESULT_COUNT_W + 1)'(1));
  assign push_ok[1] = pick_valid_r[1] && (result_room >= (RESULT_COUNT_W + 1)'(2));
  assign drop_count = PICK_COUNT_W'(pick_valid_r[0] && !push_ok[0])
                    + PICK_COUNT_W'(pick_valid_r[1] && !push_ok[1]);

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
        .WIDTH($bits(queue_rec_t)),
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

  assign o_head_valid  = (result_count_r != '0);
  assign o_head        = bank_head[read_bank_r].record;
  assign o_head_source = bank_head[read_bank_r].source;
  assign o_count       = QUEUE_COUNT_W'(result_count_r);
  assign o_drops       = result_drops_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Records held per source
  logic [N_SRC-1:0][1:0] held_r;
  logic [N_SRC-1:0][1:0] held_read;

  always_comb begin
    for (int c = 0; c < N_SRC; c++) begin
      held_read[c] = 2'(pick_valid_r[0] && (pick_source_r[0] == SRC_W'(c))) +
                     2'(pick_valid_r[1] && (pick_source_r[1] == SRC_W'(c)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int c = 0; c < N_SRC; c++) begin
        held_r[c] <= held_r[c] + 2'(src_valid[c]) - held_read[c];
      end
    end
  end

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
      (mask_shift != MASK_SHIFT_W'(0)) == ((head_mask != '0) && (head_left == '0));
  endproperty
  a_mask_shift_head :
  assert property (p_mask_shift_head);

  property p_mask_shift_next;
    @(posedge i_clk) disable iff (!i_rst_n)
      (mask_shift == MASK_SHIFT_W'(2)) == ((head_mask != '0) && (head_left == '0) && (next_left == '0) &&
                               (mask_count_r >= MASK_COUNT_W'(2)));
  endproperty
  a_mask_shift_next :
  assert property (p_mask_shift_next);

  property p_mask_queue_dense;
    @(posedge i_clk) disable iff (!i_rst_n) (mask_count_r == '0) == (head_mask == '0);
  endproperty
  a_mask_queue_dense :
  assert property (p_mask_queue_dense);

  for (genvar c = 0; c < N_SRC; c++) begin : g_hold_checks
    property p_hold_no_overflow;
      @(posedge i_clk) disable iff (!i_rst_n)
        (held_read[c] <= held_r[c]) && (held_r[c] - held_read[c] + 2'(src_valid[c]) <= 2'(HOLD_DEPTH));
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
    @(posedge i_clk) disable iff (!i_rst_n) o_head_valid == bank_head_valid[read_bank_r];
  endproperty
  a_result_head_agrees :
  assert property (p_result_head_agrees);
`endif

endmodule
