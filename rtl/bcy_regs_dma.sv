// ============================================================================
// bcy_regs_dma.sv : DMA descriptor queue, read master and bank pointer
// ============================================================================

module bcy_regs_dma
  import bcy_pkg::*;
#(
    parameter  int unsigned LEN_W    = 14,
    localparam int unsigned BEAT_LSB = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sample,

    // Descriptor push
    input  logic                    i_push_valid,
    input  logic                    i_push_swap,
    input  logic   [   63:BEAT_LSB] i_push_addr,
    input  logic   [     LEN_W-1:0] i_push_length,
    input  table_e                  i_push_table,
    input  logic                    i_push_bank,
    input  logic   [TBL_ADDR_W-1:0] i_push_first,
    output logic                    o_full,

    // Status
    output logic [2:0] o_count,
    output logic       o_busy,
    output logic       o_discard,
    output logic [7:0] o_done_count,
    output logic [7:0] o_fail_count,
    output logic       o_swap,

    // AXI4 read master
    output logic                o_m_arvalid,
    input  logic                i_m_arready,
    output logic [        63:0] o_m_araddr,
    output logic [         7:0] o_m_arlen,
    output logic [         2:0] o_m_arsize,
    output logic [         1:0] o_m_arburst,
    output logic [AXI_ID_W-1:0] o_m_arid,
    output logic [         3:0] o_m_arcache,
    output logic [         2:0] o_m_arprot,
    input  logic                i_m_rvalid,
    output logic                o_m_rready,
    input  logic [  WORD_W-1:0] i_m_rdata,
    input  logic [         1:0] i_m_rresp,
    input  logic                i_m_rlast,
    input  logic [AXI_ID_W-1:0] i_m_rid,

    // Tables and banks
    output tbl_wr_t       o_tbl_wr,
    output logic          o_bank,
    output logic          o_stage_bank,
    input  logic    [1:0] i_bank_ref,
    output logic          o_cal_valid,
    input  logic          i_seq_halted,

    // Faults
    output logic   o_fault_valid,
    output fault_t o_fault,
    input  logic   i_fault_ready
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned Q_COUNT_W = 3;
  localparam int unsigned PAGE_LSB = 12;
  localparam int unsigned PAGE_W = 64 - PAGE_LSB;
  localparam int unsigned PAGE_HALF = PAGE_W / 2;
  localparam int unsigned OFF_W = PAGE_LSB - BEAT_LSB;
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned MAX_BURSTS = 4;
  localparam int unsigned BURST_W = 5;
  localparam int unsigned STAT_W = 8;

  localparam logic [2:0] AXSIZE_32B = 3'd5;
  localparam logic [1:0] AXBURST_INCR = 2'b01;

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================

  logic   [    DEPTH-1:0]                 q_swap_r;
  logic   [    DEPTH-1:0][ 63-BEAT_LSB:0] q_addr_r;
  logic   [    DEPTH-1:0][     LEN_W-1:0] q_length_r;
  table_e [    DEPTH-1:0]                 q_table_r;
  logic   [    DEPTH-1:0]                 q_bank_r;
  logic   [    DEPTH-1:0][TBL_ADDR_W-1:0] q_first_r;
  logic   [    PTR_W-1:0]                 q_head_r;
  logic   [    PTR_W-1:0]                 q_tail_r;
  logic   [Q_COUNT_W-1:0]                 q_count_r;
  logic                                   pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_head_r  <= '0;
      q_tail_r  <= '0;
      q_count_r <= '0;
    end else begin
      if (i_push_valid) begin
        q_tail_r <= q_tail_r + PTR_W'(1);
      end
      if (pop) begin
        q_head_r <= q_head_r + PTR_W'(1);
      end
      q_count_r <= q_count_r + Q_COUNT_W'(i_push_valid) - Q_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_valid) begin
      q_swap_r[q_tail_r]   <= i_push_swap;
      q_addr_r[q_tail_r]   <= i_push_addr;
      q_length_r[q_tail_r] <= i_push_length;
      q_table_r[q_tail_r]  <= i_push_table;
      q_bank_r[q_tail_r]   <= i_push_bank;
      q_first_r[q_tail_r]  <= i_push_first;
    end
  end

  assign o_full  = (q_count_r == Q_COUNT_W'(DEPTH));
  assign o_count = q_count_r;
  assign o_busy  = (q_count_r != '0);

  // Head fields
  logic                    head_valid;
  logic                    head_swap;
  logic   [ 63-BEAT_LSB:0] head_addr;
  logic   [     LEN_W-1:0] head_length;
  table_e                  head_table;
  logic                    head_bank;
  logic   [TBL_ADDR_W-1:0] head_first;

  assign head_valid  = (q_count_r != '0);
  assign head_swap   = q_swap_r[q_head_r];
  assign head_addr   = q_addr_r[q_head_r];
  assign head_length = q_length_r[q_head_r];
  assign head_table  = q_table_r[q_head_r];
  assign head_bank   = q_bank_r[q_head_r];
  assign head_first  = q_first_r[q_head_r];

  // ==========================================================================
  // Head of the queue
  // ==========================================================================

  typedef enum logic {
    HEAD_CHECK,
    HEAD_LOAD
  } head_state_e;

  head_state_e              head_state_r;
  head_state_e              head_state_nxt;
  logic                     bank_r;
  logic                     bank_nxt;
  logic                     discard_r;
  logic                     discard_nxt;
  logic        [       1:0] cal_loaded_r;
  logic        [       1:0] cal_loaded_nxt;
  logic                     cal_valid_r;
  logic                     cal_valid_nxt;
  logic                     swap_r;
  logic                     swap_nxt;
  logic                     swap_armed_r;
  logic                     swap_apply;
  logic        [       1:0] ref_hold_r;
  logic        [STAT_W-1:0] done_count_r;
  logic        [STAT_W-1:0] done_count_nxt;
  logic        [STAT_W-1:0] fail_count_r;
  logic        [STAT_W-1:0] fail_count_nxt;

  logic                     fault_valid_r;
  logic                     fault_valid_nxt;
  fault_t                   fault_r;
  fault_t                   fault_nxt;
  logic                     fault_slot;

  logic                     start_load;
  logic                     load_failed_r;
  logic                     load_drained;
  logic                     wr_in_flight;
  logic                     refused;
  logic                     fill_busy;

  assign fault_slot = !fault_valid_r || i_fault_ready;

  // The instruction memory has one bank and ignores the bank bit
  assign refused = (head_table == TBL_IMEM) ? !i_seq_halted : (head_bank == bank_r);
  assign fill_busy = (head_table != TBL_IMEM) && (i_bank_ref[head_bank] || ref_hold_r[head_bank]);

  // Swap check split over the sample point and the fan-out cycle. References
  // are taken in the fan-out cycle, after a settle frame that ended at the
  // sample point has dropped its own. A lane that takes its command in the
  // fan-out cycle started staging at the sample point and gets the old bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_armed_r <= 1'b0;
    end else begin
      swap_armed_r <= i_sample && (head_state_r == HEAD_CHECK) && head_valid && head_swap
                   && !discard_r && !wr_in_flight;
    end
  end

  assign swap_apply = swap_armed_r && !i_bank_ref[!bank_r];

  // A bank stays busy for loads until the first sample point without a
  // reference, because the last frame of a lane is still in the post
  // pipelines for most of the next frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_hold_r <= '0;
    end else begin
      ref_hold_r <= i_bank_ref | (ref_hold_r & {2{!i_sample}});
    end
  end

  always_comb begin
    head_state_nxt  = head_state_r;
    bank_nxt        = bank_r;
    discard_nxt     = discard_r;
    cal_loaded_nxt  = cal_loaded_r;
    cal_valid_nxt   = cal_valid_r;
    swap_nxt        = 1'b0;
    done_count_nxt  = done_count_r;
    fail_count_nxt  = fail_count_r;
    fault_valid_nxt = fault_valid_r && !i_fault_ready;
    fault_nxt       = fault_r;
    start_load      = 1'b0;
    pop             = 1'b0;

    unique case (head_state_r)
      HEAD_CHECK: begin
        if (head_valid) begin
          if (head_swap) begin
            if (discard_r) begin
              // Cancelled swap, so a partly loaded bank never plays
              if (fault_slot) begin
                fault_valid_nxt = 1'b1;
                fault_nxt       = '{code: FLT_SWAP_CANCELLED, index: '0};
                discard_nxt     = 1'b0;
                pop             = 1'b1;
              end
            end else if (swap_apply) begin
              bank_nxt = !bank_r;
              swap_nxt = 1'b1;
              pop      = 1'b1;
              if (cal_loaded_r[!bank_r]) begin
                cal_valid_nxt = 1'b1;
              end
            end
          end else if (discard_r) begin
            pop = 1'b1;
          end else if (refused) begin
            if (fault_slot) begin
              fault_valid_nxt = 1'b1;
              fault_nxt       = '{code: FLT_DMA_REFUSED, index: 8'(head_table)};
              discard_nxt     = 1'b1;
              fail_count_nxt  = fail_count_r + STAT_W'(1);
              pop             = 1'b1;
            end
          end else if (!fill_busy) begin
            start_load     = 1'b1;
            head_state_nxt = HEAD_LOAD;
          end
        end
      end

      HEAD_LOAD: begin
        if (load_drained && !wr_in_flight) begin
          if (load_failed_r) begin
            if (fault_slot) begin
              fault_valid_nxt = 1'b1;
              fault_nxt       = '{code: FLT_DMA_ERROR, index: 8'(head_table)};
              discard_nxt     = 1'b1;
              fail_count_nxt  = fail_count_r + STAT_W'(1);
              if (head_table == TBL_CAL) begin
                cal_loaded_nxt[head_bank] = 1'b0;
              end
              pop            = 1'b1;
              head_state_nxt = HEAD_CHECK;
            end
          end else begin
            done_count_nxt = done_count_r + STAT_W'(1);
            if (head_table == TBL_CAL) begin
              cal_loaded_nxt[head_bank] = 1'b1;
            end
            pop            = 1'b1;
            head_state_nxt = HEAD_CHECK;
          end
        end
      end

      default: begin
        head_state_nxt = HEAD_CHECK;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_state_r  <= HEAD_CHECK;
      bank_r        <= 1'b0;
      discard_r     <= 1'b0;
      cal_loaded_r  <= '0;
      cal_valid_r   <= 1'b0;
      swap_r        <= 1'b0;
      done_count_r  <= '0;
      fail_count_r  <= '0;
      fault_valid_r <= 1'b0;
      fault_r       <= '{code: FLT_DMA_ERROR, index: '0};
    end else begin
      head_state_r  <= head_state_nxt;
      bank_r        <= bank_nxt;
      discard_r     <= discard_nxt;
      cal_loaded_r  <= cal_loaded_nxt;
      cal_valid_r   <= cal_valid_nxt;
      swap_r        <= swap_nxt;
      done_count_r  <= done_count_nxt;
      fail_count_r  <= fail_count_nxt;
      fault_valid_r <= fault_valid_nxt;
      fault_r       <= fault_nxt;
    end
  end

  // Units that take the bank and the calibration-valid flag at the fan-out
  // cycle see a swap applied in that cycle
  assign o_bank        = bank_nxt;
  assign o_stage_bank  = bank_r;
  assign o_cal_valid   = cal_valid_nxt;
  assign o_discard     = discard_r;
  assign o_swap        = swap_r;
  assign o_done_count  = done_count_r;
  assign o_fail_count  = fail_count_r;
  assign o_fault_valid = fault_valid_r;
  assign o_fault       = fault_r;

  // ==========================================================================
  // Burst generator
  // ==========================================================================

  // One burst is computed per pass. Crossing into the next 4 KB page takes
  // two more cycles, one per half of the 52-bit page increment.
  typedef enum logic [1:0] {
    GEN_IDLE,
    GEN_CALC,
    GEN_PAGE_LO,
    GEN_PAGE_HI
  } gen_state_e;

  gen_state_e               gen_state_r;
  logic       [ PAGE_W-1:0] page_r;
  logic       [  OFF_W-1:0] off_r;
  logic                     page_carry_r;
  logic       [  LEN_W-1:0] remain_r;
  logic       [        2:0] outstanding_r;
  logic                     ar_valid_r;
  logic       [       63:0] ar_addr_r;
  logic       [        3:0] ar_len_r;
  logic                     ar_take;
  logic                     r_take;
  logic                     burst_end;
  logic                     issue;
  logic       [BURST_W-1:0] room;
  logic       [BURST_W-1:0] take_max;
  logic       [BURST_W-1:0] burst_beats;
  logic       [    OFF_W:0] off_sum;

  assign ar_take   = ar_valid_r && i_m_arready;
  assign r_take    = i_m_rvalid && o_m_rready;
  assign burst_end = r_take && i_m_rlast;

  // Beats left in the page, capped at one burst
  always_comb begin
    if (off_r >= OFF_W'(128 - MAX_BEATS)) begin
      room = BURST_W'(8'd128 - {1'b0, off_r});
    end else begin
      room = BURST_W'(MAX_BEATS);
    end
    if (remain_r < LEN_W'(MAX_BEATS)) begin
      take_max = BURST_W'(remain_r);
    end else begin
      take_max = BURST_W'(MAX_BEATS);
    end
    burst_beats = (take_max < room) ? take_max : room;
  end

  assign off_sum = {1'b0, off_r} + (OFF_W + 1)'(burst_beats);
  assign issue   = (gen_state_r == GEN_CALC) && !load_failed_r && (remain_r != '0) &&
                   !ar_valid_r && (outstanding_r < 3'(MAX_BURSTS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_state_r <= GEN_IDLE;
    end else begin
      unique case (gen_state_r)
        GEN_IDLE: begin
          if (start_load) begin
            gen_state_r <= GEN_CALC;
          end
        end
        GEN_CALC: begin
          if (load_failed_r || (remain_r == '0)) begin
            gen_state_r <= GEN_IDLE;
          end else if (issue && off_sum[OFF_W]) begin
            gen_state_r <= GEN_PAGE_LO;
          end
        end
        GEN_PAGE_LO: begin
          gen_state_r <= GEN_PAGE_HI;
        end
        GEN_PAGE_HI: begin
          gen_state_r <= GEN_CALC;
        end
        default: begin
          gen_state_r <= GEN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_load) begin
      page_r   <= head_addr[63-BEAT_LSB:OFF_W];
      off_r    <= head_addr[OFF_W-1:0];
      remain_r <= head_length;
    end else begin
      if (issue) begin
        off_r    <= off_sum[OFF_W-1:0];
        remain_r <= remain_r - LEN_W'(burst_beats);
      end
      if (gen_state_r == GEN_PAGE_LO) begin
        {page_carry_r, page_r[PAGE_HALF-1:0]} <= {1'b0, page_r[PAGE_HALF-1:0]} +
                                                 (PAGE_HALF + 1)'(1);
      end
      if (gen_state_r == GEN_PAGE_HI) begin
        page_r[PAGE_W-1:PAGE_HALF] <= page_r[PAGE_W-1:PAGE_HALF] +
                                      (PAGE_W - PAGE_HALF)'(page_carry_r);
      end
    end
  end

  // ==========================================================================
  // Read address channel
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r    <= 1'b0;
      outstanding_r <= '0;
    end else begin
      if (issue) begin
        ar_valid_r <= 1'b1;
      end else if (i_m_arready) begin
        ar_valid_r <= 1'b0;
      end
      outstanding_r <= outstanding_r + 3'(ar_take) - 3'(burst_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_addr_r <= '0;
      ar_len_r  <= '0;
    end else if (issue) begin
      ar_addr_r <= {page_r, off_r, BEAT_LSB'(0)};
      ar_len_r  <= 4'(burst_beats - BURST_W'(1));
    end
  end

  assign o_m_arvalid = ar_valid_r;
  assign o_m_araddr = ar_addr_r;
  assign o_m_arlen = {4'd0, ar_len_r};
  assign o_m_arsize = AXSIZE_32B;
  assign o_m_arburst = AXBURST_INCR;
  assign o_m_arid = '0;
  assign o_m_arcache = '0;
  assign o_m_arprot = '0;

  // The table write bus has no backpressure, so every beat is taken
  assign o_m_rready = i_rst_n;

  assign load_drained = (head_state_r == HEAD_LOAD) && (gen_state_r == GEN_IDLE) &&
                        !ar_valid_r && (outstanding_r == '0);

  // ==========================================================================
  // Read data to the table write bus
  // ==========================================================================

  logic    [TBL_ADDR_W-1:0] wr_addr_r;
  logic                     beat_ok;
  logic                     beat_error;
  tbl_wr_t                  tbl_wr_r;

  // Bit 0 of a response only tells EXOKAY from OKAY and DECERR from SLVERR
  logic                     unused_rresp;
  assign unused_rresp = i_m_rresp[0];

  assign beat_error = r_take && (head_state_r == HEAD_LOAD) && i_m_rresp[1];
  assign beat_ok    = r_take && (head_state_r == HEAD_LOAD) && !i_m_rresp[1] && !load_failed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_failed_r <= 1'b0;
    end else if (start_load) begin
      load_failed_r <= 1'b0;
    end else if (beat_error) begin
      load_failed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_load) begin
      wr_addr_r <= head_first;
    end else if (beat_ok) begin
      wr_addr_r <= wr_addr_r + TBL_ADDR_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_wr_r.valid <= 1'b0;
    end else begin
      tbl_wr_r.valid <= beat_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_ok) begin
      tbl_wr_r.table_id <= head_table;
      tbl_wr_r.bank     <= head_bank;
      tbl_wr_r.addr     <= wr_addr_r;
      tbl_wr_r.data     <= i_m_rdata;
    end
  end

  // Output stage where the bus leaves the register unit
  bcy_tbl_stage u_bus_out (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_tbl_wr(tbl_wr_r),
      .i_take  (1'b1),
      .o_tbl_wr(o_tbl_wr)
  );

  // ==========================================================================
  // Writes in flight
  // ==========================================================================

  // One valid bit per stage between the bus register and the deepest table
  // memory. A load ends, and a swap applies, only once all of them are clear.
  logic [TBL_WR_STAGES-1:0] flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= {flight_r[TBL_WR_STAGES-2:0], tbl_wr_r.valid};
    end
  end

  assign wr_in_flight = tbl_wr_r.valid || (flight_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_ar_held;
    @(posedge i_clk) i_rst_n && o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
        o_m_araddr
    ) && $stable(
        o_m_arlen
    );
  endproperty
  a_ar_held :
  assert property (p_ar_held);

  property p_arlen_max;
    @(posedge i_clk) i_rst_n && o_m_arvalid |-> (o_m_arlen < 8'(MAX_BEATS));
  endproperty
  a_arlen_max :
  assert property (p_arlen_max);

  property p_no_4k_cross;
    @(posedge i_clk) i_rst_n && o_m_arvalid |->
      ({1'b0, o_m_araddr[PAGE_LSB-1:BEAT_LSB]} + (OFF_W + 1)'(o_m_arlen[3:0])) < (OFF_W + 1)'(128);
  endproperty
  a_no_4k_cross :
  assert property (p_no_4k_cross);

  property p_ar_aligned;
    @(posedge i_clk) i_rst_n && o_m_arvalid |-> (o_m_araddr[BEAT_LSB-1:0] == '0);
  endproperty
  a_ar_aligned :
  assert property (p_ar_aligned);

  property p_outstanding_max;
    @(posedge i_clk) i_rst_n |-> (outstanding_r <= 3'(MAX_BURSTS));
  endproperty
  a_outstanding_max :
  assert property (p_outstanding_max);

  property p_no_stray_beat;
    @(posedge i_clk) i_rst_n && i_m_rvalid |-> (outstanding_r != '0);
  endproperty
  a_no_stray_beat :
  assert property (p_no_stray_beat);

  property p_rid_zero;
    @(posedge i_clk) i_rst_n && i_m_rvalid |-> (i_m_rid == '0);
  endproperty
  a_rid_zero :
  assert property (p_rid_zero);

  property p_queue_bound;
    @(posedge i_clk) i_rst_n |-> (q_count_r <= Q_COUNT_W'(DEPTH));
  endproperty
  a_queue_bound :
  assert property (p_queue_bound);

  property p_no_push_full;
    @(posedge i_clk) i_rst_n && i_push_valid |-> !o_full;
  endproperty
  a_no_push_full :
  assert property (p_no_push_full);

  property p_fault_held;
    @(posedge i_clk) i_rst_n && o_fault_valid && !i_fault_ready |=> o_fault_valid && $stable(
        o_fault
    );
  endproperty
  a_fault_held :
  assert property (p_fault_held);

  property p_cal_valid_sticks;
    @(posedge i_clk) i_rst_n && o_cal_valid |=> o_cal_valid;
  endproperty
  a_cal_valid_sticks :
  assert property (p_cal_valid_sticks);

  property p_bank_on_fanout;
    @(posedge i_clk) disable iff (!i_rst_n) (bank_nxt != bank_r) |-> $past(
        i_sample
    );
  endproperty
  a_bank_on_fanout :
  assert property (p_bank_on_fanout);

  // A swap that is ready at a sample point is applied there, unless a lane
  // still references the fill bank after it
  property p_swap_on_time;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_sample && (head_state_r == HEAD_CHECK) && head_valid && head_swap && !discard_r
        && !wr_in_flight
    ) && !i_bank_ref[!bank_r] |-> (bank_nxt != bank_r);
  endproperty
  a_swap_on_time :
  assert property (p_swap_on_time);

  // Lanes that take a command at the sample point or in the fan-out cycle
  // latch the bank from before the sample point's swap
  property p_stage_bank_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_sample || $past(
        i_sample
    ) |-> (o_stage_bank == $past(
        o_stage_bank
    ));
  endproperty
  a_stage_bank_stable :
  assert property (p_stage_bank_stable);

  // Banked writes in flight, the bus register first
  logic [TBL_WR_STAGES:0] flight_banked;
  logic [TBL_WR_STAGES:0] flight_bank;
  logic [TBL_WR_STAGES:0] flight_valid;

  always_ff @(posedge i_clk) begin
    flight_banked[TBL_WR_STAGES:1] <= flight_banked[TBL_WR_STAGES-1:0];
    flight_bank[TBL_WR_STAGES:1]   <= flight_bank[TBL_WR_STAGES-1:0];
  end

  assign flight_banked[0] = (tbl_wr_r.table_id != TBL_IMEM);
  assign flight_bank[0]   = tbl_wr_r.bank;
  assign flight_valid     = {flight_r, tbl_wr_r.valid};

  // Every write in flight goes to the fill bank, which no lane references
  for (genvar k = 0; k <= TBL_WR_STAGES; k++) begin : g_flight
    property p_flight_fill_bank;
      @(posedge i_clk) disable iff (!i_rst_n) flight_valid[k] && flight_banked[k] |->
        (flight_bank[k] != bank_r) && !i_bank_ref[flight_bank[k]];
    endproperty
    a_flight_fill_bank :
    assert property (p_flight_fill_bank);
  end

  property p_swap_drained;
    @(posedge i_clk) disable iff (!i_rst_n) (bank_nxt != bank_r) |-> !wr_in_flight;
  endproperty
  a_swap_drained :
  assert property (p_swap_drained);

  property p_flight_follows_bus;
    @(posedge i_clk) disable iff (!i_rst_n) flight_r[0] == o_tbl_wr.valid;
  endproperty
  a_flight_follows_bus :
  assert property (p_flight_follows_bus);

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_m_arvalid && !o_tbl_wr.valid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset);
`endif

endmodule
