// ============================================================================
// tb_host_mem.sv : AXI4 host memory slave with master checks
// ============================================================================

`timescale 1ps / 1ps

module tb_host_mem
  import bcy_pkg::*;
  import tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                i_arvalid,
    output logic                o_arready,
    input  logic [        63:0] i_araddr,
    input  logic [         7:0] i_arlen,
    input  logic [         2:0] i_arsize,
    input  logic [         1:0] i_arburst,
    input  logic [AXI_ID_W-1:0] i_arid,
    input  logic [         3:0] i_arcache,
    input  logic [         2:0] i_arprot,
    output logic                o_rvalid,
    input  logic                i_rready,
    output logic [  WORD_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rlast,
    output logic [AXI_ID_W-1:0] o_rid
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned MAX_BEATS = 16;
  localparam longint BEAT_BYTES = longint'(WORD_W) / 8;
  localparam longint PAGE_BYTES = 4096;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned ready_cycle;
  } burst_t;

  // Settings are set in their declarations, so the testbench can change
  // them at time zero without racing this module's initial block
  int unsigned                  ar_ready_pct = 70;
  int unsigned                  r_gap_pct = 20;
  int unsigned                  r_latency_max = 6;
  bit                           use_model = 1'b0;

  // Error injection: beat err_beat (counted from reset, from 0) answers
  // err_resp; a negative index disables it
  longint                       err_beat = -1;
  // First beat read from err_addr answers err_resp as well
  longint                       err_addr = -1;
  logic            [       1:0] err_resp = RESP_SLVERR;

  // The beat at hold_addr is offered only after hold_release, or from
  // cycle hold_at on, with no gap, so the testbench can place the end of a
  // load on a tick of its choice
  longint                       hold_addr = -1;
  bit                           hold_release = 1'b0;
  longint                       hold_at = -1;
  bit                           hold_waiting = 1'b0;
  longint                       hold_accept_cycle = -1;

  // The burst at fast_addr finds arready high and has its first beat
  // offered in the cycle after its address is accepted
  longint                       fast_addr = -1;
  longint                       fast_accept_cycle = -1;

  // Statistics
  int unsigned                  bursts;
  longint unsigned              beats;
  int unsigned                  error_beats;
  int unsigned                  max_outstanding;
  int unsigned                  outside_beats;

  // Host ranges that descriptors were pushed for
  longint unsigned              range_lo               [$];
  longint unsigned              range_hi               [$];

  logic            [WORD_W-1:0] mem                    [longint unsigned];

  burst_t                       pending                [$];
  int unsigned                  outstanding;
  int unsigned                  beat_index;
  longint unsigned              cycle;
  longint                       offered_addr;

  initial begin
    bursts          = 0;
    beats           = 0;
    error_beats     = 0;
    max_outstanding = 0;
    outside_beats   = 0;
    outstanding     = 0;
    beat_index      = 0;
    cycle           = 0;
    offered_addr    = -1;
    o_arready       = 1'b0;
    o_rvalid        = 1'b0;
    o_rdata         = '0;
    o_rresp         = RESP_OKAY;
    o_rlast         = 1'b0;
    o_rid           = '0;
  end

  // ==========================================================================
  // Memory
  // ==========================================================================

  function automatic logic [WORD_W-1:0] pattern(input longint unsigned addr);
    logic [WORD_W-1:0] word;
    for (int part = 0; part < WORD_W / 32; part++) begin
      word[32*part+:32] = addr[36:5] * 32'h9e37_79b1 + 32'(part) * 32'h85eb_ca6b;
    end
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] word_at(input longint unsigned addr);
    longint unsigned key;
    logic [WORD_W-1:0] word;
    key = addr >> 5;
    if (mem.exists(key)) begin
      return mem[key];
    end
    if (use_model) begin
      for (int part = 0; part < WORD_W / 32; part++) begin
        word[32*part+:32] = 32'(bcy_model_host_word(longint'(addr), part));
      end
    end else begin
      word = pattern(addr);
    end
    mem[key] = word;
    return word;
  endfunction

  function automatic void put_word(input longint unsigned addr, input logic [WORD_W-1:0] word);
    mem[addr>>5] = word;
  endfunction

  function automatic void add_range(input longint unsigned addr, input int unsigned words);
    range_lo.push_back(addr & ~longint'(BEAT_BYTES - 1));
    range_hi.push_back((addr & ~longint'(BEAT_BYTES - 1)) + longint'(words) * BEAT_BYTES);
  endfunction

  function automatic bit inside_range(input longint unsigned addr);
    foreach (range_lo[i]) begin
      if (addr >= range_lo[i] && addr < range_hi[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Forget the bookkeeping of a run, keep the memory
  function automatic void restart();
    range_lo.delete();
    range_hi.delete();
    hold_addr         = -1;
    hold_release      = 1'b0;
    hold_at           = -1;
    hold_waiting      = 1'b0;
    hold_accept_cycle = -1;
    fast_addr         = -1;
    fast_accept_cycle = -1;
    bursts          = 0;
    beats           = 0;
    error_beats     = 0;
    max_outstanding = 0;
    outside_beats   = 0;
  endfunction

  // ==========================================================================
  // Address channel
  // ==========================================================================

  task automatic take_address();
    burst_t          burst;
    longint unsigned first;
    longint unsigned last;

    check(i_arsize == 3'd5, $sformatf("DMA arsize %0d, expected 5", i_arsize));
    check(i_arburst == 2'b01, $sformatf("DMA arburst %0d, expected INCR", i_arburst));
    check(int'(i_arlen) < MAX_BEATS, $sformatf("DMA arlen %0d above 15", i_arlen));
    check(i_arid == '0, $sformatf("DMA arid %0d, expected 0", i_arid));
    check(i_arcache == 4'd0 && i_arprot == 3'd0, $sformatf(
          "DMA arcache %0d arprot %0d, expected 0", i_arcache, i_arprot));
    check(i_araddr[4:0] == 5'd0, $sformatf("DMA araddr 0x%016h not 32-byte aligned", i_araddr));
    first = i_araddr;
    last  = i_araddr + (longint'(i_arlen) + 1) * BEAT_BYTES - 1;
    check(first / PAGE_BYTES == last / PAGE_BYTES, $sformatf(
          "DMA burst 0x%016h len %0d crosses 4 KB", i_araddr, i_arlen));
    check(outstanding < MAX_OUTSTANDING, $sformatf(
          "DMA burst accepted with %0d already outstanding", outstanding));

    burst.addr        = i_araddr;
    burst.beats       = int'(i_arlen) + 1;
    burst.ready_cycle = cycle + 1 + longint'(rnd(r_latency_max + 1));

    // A fast burst skips the data channel's own turn, so it must find the
    // channel idle
    if (fast_addr >= 0 && longint'(i_araddr) == fast_addr) begin
      fast_addr = -1;
      burst.ready_cycle = cycle;
      if (pending.size() == 0) begin
        pending.push_back(burst);
        beat_index = 0;
        offer_beat(burst.addr);
        fast_accept_cycle = longint'(cycle) + 1;
      end else begin
        fail($sformatf("DMA burst 0x%016h meant to be answered at once waits behind another",
                       i_araddr));
        pending.push_back(burst);
      end
    end else begin
      pending.push_back(burst);
    end
    outstanding++;
    bursts++;
    if (outstanding > max_outstanding) begin
      max_outstanding = outstanding;
    end
  endtask

  // ==========================================================================
  // Data channel
  // ==========================================================================

  task automatic next_beat();
    bit taken;
    bit due;
    bit held;

    taken = o_rvalid && i_rready;
    if (taken) begin
      if (hold_addr >= 0 && offered_addr == hold_addr) begin
        hold_accept_cycle = longint'(cycle);
        hold_addr         = -1;
      end
      if (o_rlast) begin
        void'(pending.pop_front());
        outstanding--;
        beat_index = 0;
      end else begin
        beat_index++;
      end
    end

    if (o_rvalid && !taken) begin
      return;
    end
    due  = pending.size() > 0 && pending[0].ready_cycle <= cycle;
    held = due && longint'(pending[0].addr + longint'(beat_index) * BEAT_BYTES) == hold_addr;
    if (held && !hold_release && !(hold_at >= 0 && longint'(cycle) + 1 >= hold_at)) begin
      hold_waiting = 1'b1;
      o_rvalid <= 1'b0;
      o_rlast  <= 1'b0;
    end else if (due && (held || !chance(r_gap_pct))) begin
      offer_beat(pending[0].addr + longint'(beat_index) * BEAT_BYTES);
    end else begin
      o_rvalid <= 1'b0;
      o_rlast  <= 1'b0;
    end
  endtask

  // Beat beat_index of the burst at the head, offered in the next cycle
  task automatic offer_beat(input longint unsigned addr);
    offered_addr = longint'(addr);
    o_rvalid <= 1'b1;
    o_rdata  <= word_at(addr);
    o_rlast  <= (beat_index == pending[0].beats - 1);
    o_rid    <= '0;
    if ((err_beat >= 0 && beats == longint'(err_beat)) ||
        (err_addr >= 0 && addr == longint'(err_addr))) begin
      err_addr = -1;
      o_rresp <= err_resp;
      error_beats++;
    end else begin
      o_rresp <= RESP_OKAY;
    end
    if (range_lo.size() > 0 && !inside_range(addr)) begin
      outside_beats++;
      fail($sformatf("DMA read 0x%016h outside every pushed descriptor", addr));
    end
    beats++;
  endtask

  // Data first, so a burst that ends in this cycle frees its slot before
  // the address check counts it
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      pending.delete();
      outstanding = 0;
      beat_index  = 0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_rlast   <= 1'b0;
      o_rresp   <= RESP_OKAY;
      o_rid     <= '0;
    end else begin
      if (o_rvalid && !i_rready) begin
        fail("DMA rready low while rvalid is high");
      end
      next_beat();
      if (i_arvalid && o_arready) begin
        take_address();
      end
      o_arready <= fast_addr >= 0 || chance(ar_ready_pct);
    end
  end

`ifndef SYNTHESIS

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_arvalid && !o_arready |=> i_arvalid && $stable(
      i_araddr
  ) && $stable(
      i_arlen
  ))
  else fail("DMA arvalid dropped or address changed before arready");

`endif

endmodule
