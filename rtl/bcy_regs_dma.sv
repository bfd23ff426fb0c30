// ============================================================================
// bcy_regs_dma.sv : DMA descriptor queue, bank pointer and swaps
// ============================================================================

module bcy_regs_dma
  import bcy_pkg::*;
  import bcy_regs_pkg::*;
#(
    parameter  int unsigned LEN_W    = DMA_LEN_W,
    localparam int unsigned BEAT_LSB = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sample,

    // Descriptor push
    input  logic                           i_push_valid,
    input  logic                           i_push_swap,
    input  logic   [AXI_ADDR_W-1:BEAT_LSB] i_push_addr,
    input  logic   [            LEN_W-1:0] i_push_length,
    input  table_e                         i_push_table,
    input  logic                           i_push_bank,
    input  logic   [       TBL_ADDR_W-1:0] i_push_first,
    output logic                           o_full,

    // Status
    output logic [DMA_COUNT_W-1:0] o_count,
    output logic                   o_busy,
    output logic                   o_discard,
    output logic [ DMA_STAT_W-1:0] o_done_count,
    output logic [ DMA_STAT_W-1:0] o_fail_count,
    output logic                   o_swap,
    output logic                   o_imem_busy,

    // AXI4 read master
    output logic                   o_m_arvalid,
    input  logic                   i_m_arready,
    output logic [ AXI_ADDR_W-1:0] o_m_araddr,
    output logic [  AXI_LEN_W-1:0] o_m_arlen,
    output logic [ AXI_SIZE_W-1:0] o_m_arsize,
    output logic [AXI_BURST_W-1:0] o_m_arburst,
    output logic [   AXI_ID_W-1:0] o_m_arid,
    output logic [AXI_CACHE_W-1:0] o_m_arcache,
    output logic [ AXI_PROT_W-1:0] o_m_arprot,
    input  logic                   i_m_rvalid,
    output logic                   o_m_rready,
    input  logic [     WORD_W-1:0] i_m_rdata,
    input  logic [ AXI_RESP_W-1:0] i_m_rresp,
    input  logic                   i_m_rlast,
    input  logic [   AXI_ID_W-1:0] i_m_rid,

    // Tables and banks
    output tbl_wr_t                     o_tbl_wr,
    output logic                        o_bank,
    output logic                        o_stage_bank,
    input  logic    [N_TABLE_BANKS-1:0] i_bank_ref,
    output logic                        o_cal_valid,
    input  logic                        i_seq_halted,

    // Faults
    output logic   o_fault_valid,
    output fault_t o_fault,
    input  logic   i_fault_ready
);

  localparam int unsigned DEPTH = DMA_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned Q_COUNT_W = DMA_COUNT_W;
  localparam int unsigned STAT_W = DMA_STAT_W;
  localparam int unsigned ADDR_MSB = AXI_ADDR_W - 1 - BEAT_LSB;

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================

  logic   [    DEPTH-1:0]                 q_swap_r;
  logic   [    DEPTH-1:0][    ADDR_MSB:0] q_addr_r;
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
  logic   [    ADDR_MSB:0] head_addr;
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
  // Instruction loads in the queue
  // ==========================================================================

  // An instruction load leaves the queue only after its last word is in the
  // memory, so the count covers the whole write pipeline
  logic [Q_COUNT_W-1:0] imem_count_r;
  logic                 imem_push;
  logic                 imem_pop;

  assign imem_push = i_push_valid && !i_push_swap && (i_push_table == TBL_IMEM);
  assign imem_pop  = pop && !head_swap && (head_table == TBL_IMEM);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      imem_count_r <= '0;
    end else begin
      imem_count_r <= imem_count_r + Q_COUNT_W'(imem_push) - Q_COUNT_W'(imem_pop);
    end
  end

  assign o_imem_busy = (imem_count_r != '0);

  // ==========================================================================
  // Head of the queue
  // ==========================================================================

  typedef enum logic {
    HEAD_CHECK,
    HEAD_LOAD
  } head_state_e;

  head_state_e                     head_state_r;
  head_state_e                     head_state_nxt;
  logic                            bank_r;
  logic                            bank_nxt;
  logic                            discard_r;
  logic                            discard_nxt;
  logic        [N_TABLE_BANKS-1:0] cal_loaded_r;
  logic        [N_TABLE_BANKS-1:0] cal_loaded_nxt;
  logic                            cal_valid_r;
  logic                            cal_valid_nxt;
  logic                            swap_r;
  logic                            swap_nxt;
  logic                            swap_armed_r;
  logic                            swap_apply;
  logic        [N_TABLE_BANKS-1:0] ref_hold_r;
  logic        [       STAT_W-1:0] done_count_r;
  logic        [       STAT_W-1:0] done_count_nxt;
  logic        [       STAT_W-1:0] fail_count_r;
  logic        [       STAT_W-1:0] fail_count_nxt;

  logic                            fault_valid_r;
  logic                            fault_valid_nxt;
  fault_t                          fault_r;
  fault_t                          fault_nxt;
  logic                            fault_slot;

  logic                            start_load;
  logic                            load_failed;
  logic                            load_drained;
  logic                            wr_in_flight;
  logic                            refused;
  logic                            fill_busy;

  assign fault_slot = !fault_valid_r || i_fault_ready;

  // The instruction memory has one bank and ignores the bank bit
  assign refused = (head_table == TBL_IMEM) ? !i_seq_halted : (head_bank == bank_r);
  assign fill_busy = (head_table != TBL_IMEM) && (i_bank_ref[head_bank] || ref_hold_r[head_bank]);

  // Swap check split over the sample point and the fan-out cycle. References
  // are taken in the fan-out cycle, after a last settle frame that ended at
  // the sample point has dropped its own. A lane that takes its command in the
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
      ref_hold_r <= i_bank_ref | (ref_hold_r & {N_TABLE_BANKS{!i_sample}});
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
              fault_nxt       = '{code: FLT_DMA_REFUSED, index: FAULT_INDEX_W'(head_table)};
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
          if (load_failed) begin
            if (fault_slot) begin
              fault_valid_nxt = 1'b1;
              fault_nxt       = '{code: FLT_DMA_ERROR, index: FAULT_INDEX_W'(head_table)};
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
  // Read master
  // ==========================================================================

  logic   rd_idle;
  logic   bus_valid;
  table_e bus_table;
  logic   bus_bank;

  bcy_regs_dma_rd #(
      .LEN_W(LEN_W)
  ) u_rd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (start_load),
      .i_loading  (head_state_r == HEAD_LOAD),
      .i_addr     (head_addr),
      .i_length   (head_length),
      .i_table    (head_table),
      .i_bank     (head_bank),
      .i_first    (head_first),
      .o_idle     (rd_idle),
      .o_failed   (load_failed),
      .o_m_arvalid(o_m_arvalid),
      .i_m_arready(i_m_arready),
      .o_m_araddr (o_m_araddr),
      .o_m_arlen  (o_m_arlen),
      .o_m_arsize (o_m_arsize),
      .o_m_arburst(o_m_arburst),
      .o_m_arid   (o_m_arid),
      .o_m_arcache(o_m_arcache),
      .o_m_arprot (o_m_arprot),
      .i_m_rvalid (i_m_rvalid),
      .o_m_rready (o_m_rready),
      .i_m_rdata  (i_m_rdata),
      .i_m_rresp  (i_m_rresp),
      .i_m_rlast  (i_m_rlast),
      .i_m_rid    (i_m_rid),
      .o_bus_valid(bus_valid),
      .o_bus_table(bus_table),
      .o_bus_bank (bus_bank),
      .o_tbl_wr   (o_tbl_wr)
  );

  assign load_drained = (head_state_r == HEAD_LOAD) && rd_idle;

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
      flight_r <= {flight_r[TBL_WR_STAGES-2:0], bus_valid};
    end
  end

  assign wr_in_flight = bus_valid || (flight_r != '0);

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
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && (bank_nxt != bank_r) |-> $past(
        i_sample
    );
  endproperty
  a_bank_on_fanout :
  assert property (p_bank_on_fanout);

  // A swap that is ready at a sample point is applied there, unless a lane
  // still references the fill bank after it
  property p_swap_on_time;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && $past(
        i_sample && (head_state_r == HEAD_CHECK) && head_valid && head_swap && !discard_r
        && !wr_in_flight
    ) && !i_bank_ref[!bank_r] |-> (bank_nxt != bank_r);
  endproperty
  a_swap_on_time :
  assert property (p_swap_on_time);

  // Lanes that take a command at the sample point or in the fan-out cycle
  // latch the bank from before the sample point's swap
  property p_stage_bank_stable;
    @(posedge i_clk) disable iff (!i_rst_n) !reset_began_r && (i_sample || $past(
        i_sample
    )) |-> (o_stage_bank == $past(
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

  assign flight_banked[0] = (bus_table != TBL_IMEM);
  assign flight_bank[0]   = bus_bank;
  assign flight_valid     = {flight_r, bus_valid};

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

  property p_imem_count_bound;
    @(posedge i_clk) i_rst_n |-> (imem_count_r <= q_count_r);
  endproperty
  a_imem_count_bound :
  assert property (p_imem_count_bound);

  // No instruction word is read or written while the sequencer runs
  property p_imem_load_halted;
    @(posedge i_clk) disable iff (!i_rst_n) (head_state_r == HEAD_LOAD) && !head_swap
      && (head_table == TBL_IMEM) |-> i_seq_halted;
  endproperty
  a_imem_load_halted :
  assert property (p_imem_load_halted);

  for (genvar k = 0; k <= TBL_WR_STAGES; k++) begin : g_imem_flight
    property p_imem_write_halted;
      @(posedge i_clk) disable iff (!i_rst_n) flight_valid[k] && !flight_banked[k] |-> i_seq_halted;
    endproperty
    a_imem_write_halted :
    assert property (p_imem_write_halted);
  end

  property p_flight_follows_bus;
    @(posedge i_clk) disable iff (!i_rst_n) flight_r[0] == o_tbl_wr.valid;
  endproperty
  a_flight_follows_bus :
  assert property (p_flight_follows_bus);
`endif

endmodule
