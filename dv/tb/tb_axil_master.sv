// ============================================================================
// tb_axil_master.sv : AXI4-Lite register master with protocol checks
// ============================================================================

`timescale 1ps / 1ps

module tb_axil_master
  import bcy_pkg::*;
  import tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [REG_ADDR_W-1:0] o_awaddr,
    output logic [           2:0] o_awprot,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [          31:0] o_wdata,
    output logic [           3:0] o_wstrb,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    input  logic [           1:0] i_bresp,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [REG_ADDR_W-1:0] o_araddr,
    output logic [           2:0] o_arprot,
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [          31:0] i_rdata,
    input  logic [           1:0] i_rresp
);

  // ==========================================================================
  // Settings and handshake record
  // ==========================================================================

  bit              random_timing = 1'b1;
  bit              write_busy;
  bit              read_busy;
  longint unsigned cycle;

  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned ar_cycle;
  longint unsigned b_cycle;
  longint unsigned b_first_cycle;

  // Count of each AW/W order, for the coverage report
  int unsigned     order_count          [3];

  initial begin
    write_busy  = 1'b0;
    read_busy   = 1'b0;
    cycle       = 0;
    order_count = '{default: 0};
    o_awvalid   = 1'b0;
    o_awaddr    = '0;
    o_awprot    = '0;
    o_wvalid    = 1'b0;
    o_wdata     = '0;
    o_wstrb     = '0;
    o_bready    = 1'b0;
    o_arvalid   = 1'b0;
    o_araddr    = '0;
    o_arprot    = '0;
    o_rready    = 1'b0;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Drop every request; called with reset asserted
  task automatic clear();
    o_awvalid <= 1'b0;
    o_wvalid  <= 1'b0;
    o_bready  <= 1'b0;
    o_arvalid <= 1'b0;
    o_rready  <= 1'b0;
  endtask

  // Offer a write and a read while reset is held, so that a slave that
  // accepts in reset is caught. The same requests stay up into the first
  // cycle after reset and are completed by write() and read().
  task automatic offer(input logic [REG_ADDR_W-1:0] waddr, input logic [31:0] wdata,
                       input logic [REG_ADDR_W-1:0] raddr);
    o_awvalid <= 1'b1;
    o_awaddr  <= waddr;
    o_wvalid  <= 1'b1;
    o_wdata   <= wdata;
    o_wstrb   <= 4'hf;
    o_bready  <= 1'b1;
    o_arvalid <= 1'b1;
    o_araddr  <= raddr;
    o_rready  <= 1'b1;
  endtask

  // ==========================================================================
  // Requests
  // ==========================================================================

  // One driver process per channel holds every nonblocking assignment, so
  // write() and read() stay small where they are called
  logic [REG_ADDR_W-1:0] write_addr;
  logic [          31:0] write_data;
  bit                    write_immediate;
  bit                    write_go;
  logic [           1:0] write_resp;
  bit                    write_done;

  logic [REG_ADDR_W-1:0] read_addr;
  bit                    read_immediate;
  bit                    read_go;
  logic [          31:0] read_data;
  logic [           1:0] read_resp;
  bit                    read_done;

  // Write one register. done is clear when a reset ended the transfer.
  task automatic write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                       output logic [1:0] resp, output bit done, input bit immediate = 1'b0);
    while (write_busy) begin
      @(posedge i_clk);
    end
    write_busy      = 1'b1;
    write_addr      = addr;
    write_data      = data;
    write_immediate = immediate;
    write_go        = 1'b1;
    wait (!write_go);
    resp       = write_resp;
    done       = write_done;
    write_busy = 1'b0;
  endtask

  task automatic read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp, output bit done, input bit immediate = 1'b0);
    while (read_busy) begin
      @(posedge i_clk);
    end
    read_busy      = 1'b1;
    read_addr      = addr;
    read_immediate = immediate;
    read_go        = 1'b1;
    wait (!read_go);
    data      = read_data;
    resp      = read_resp;
    done      = read_done;
    read_busy = 1'b0;
  endtask

  // ==========================================================================
  // Write driver
  // ==========================================================================

  // AW and W go together, AW first or W first, at random. Byte strobes are
  // random because the slave ignores them.
  task automatic drive_write();
    int unsigned order;
    int unsigned aw_wait;
    int unsigned w_wait;
    int unsigned b_wait;
    bit          aw_done;
    bit          w_done;
    bit          b_seen;
    bit          jitter;

    jitter     = random_timing && !write_immediate;
    b_seen     = 1'b0;
    write_done = 1'b0;
    write_resp = RESP_SLVERR;
    order      = jitter ? rnd(3) : 0;
    aw_wait    = 0;
    w_wait     = 0;
    if (order == 1) begin
      w_wait = 1 + rnd(3);
    end else if (order == 2) begin
      aw_wait = 1 + rnd(3);
    end
    order_count[order]++;

    aw_done = 1'b0;
    w_done  = 1'b0;
    o_wstrb  <= jitter ? 4'(rnd(16)) : 4'hf;
    o_bready <= 1'b0;
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_wait == 0) begin
        o_awvalid <= 1'b1;
        o_awaddr  <= write_addr;
        o_awprot  <= 3'b000;
      end
      if (!w_done && w_wait == 0) begin
        o_wvalid <= 1'b1;
        o_wdata  <= write_data;
      end
      @(posedge i_clk);
      if (!i_rst_n) begin
        clear();
        return;
      end
      if (i_bvalid && !b_seen) begin
        b_seen        = 1'b1;
        b_first_cycle = cycle;
      end
      if (o_awvalid && i_awready) begin
        aw_done  = 1'b1;
        aw_cycle = cycle;
        o_awvalid <= 1'b0;
      end
      if (o_wvalid && i_wready) begin
        w_done  = 1'b1;
        w_cycle = cycle;
        o_wvalid <= 1'b0;
      end
      if (aw_wait > 0) begin
        aw_wait--;
      end
      if (w_wait > 0) begin
        w_wait--;
      end
    end

    b_wait = jitter ? rnd(3) : 0;
    forever begin
      o_bready <= (b_wait == 0);
      @(posedge i_clk);
      if (!i_rst_n) begin
        clear();
        return;
      end
      if (i_bvalid && !b_seen) begin
        b_seen        = 1'b1;
        b_first_cycle = cycle;
      end
      if (o_bready && i_bvalid) begin
        break;
      end
      if (b_wait > 0) begin
        b_wait--;
      end
    end
    o_bready <= 1'b0;
    b_cycle    = cycle;
    write_resp = i_bresp;
    write_done = 1'b1;
  endtask

  initial begin
    write_go = 1'b0;
    forever begin
      wait (write_go);
      drive_write();
      write_go = 1'b0;
    end
  end

  // ==========================================================================
  // Read driver
  // ==========================================================================

  task automatic drive_read();
    int unsigned ar_wait;
    int unsigned r_wait;
    bit          jitter;

    jitter = random_timing && !read_immediate;
    read_done = 1'b0;
    read_resp = RESP_SLVERR;
    read_data = '0;
    ar_wait = jitter ? rnd(2) : 0;
    o_rready <= 1'b0;
    forever begin
      if (ar_wait == 0) begin
        o_arvalid <= 1'b1;
        o_araddr  <= read_addr;
        o_arprot  <= 3'b000;
      end
      @(posedge i_clk);
      if (!i_rst_n) begin
        clear();
        return;
      end
      if (o_arvalid && i_arready) begin
        break;
      end
      if (ar_wait > 0) begin
        ar_wait--;
      end
    end
    o_arvalid <= 1'b0;
    ar_cycle = cycle;

    r_wait   = jitter ? rnd(3) : 0;
    forever begin
      o_rready <= (r_wait == 0);
      @(posedge i_clk);
      if (!i_rst_n) begin
        clear();
        return;
      end
      if (o_rready && i_rvalid) begin
        break;
      end
      if (r_wait > 0) begin
        r_wait--;
      end
    end
    o_rready <= 1'b0;
    read_data = i_rdata;
    read_resp = i_rresp;
    read_done = 1'b1;
  endtask

  initial begin
    read_go = 1'b0;
    forever begin
      wait (read_go);
      drive_read();
      read_go = 1'b0;
    end
  end

  // ==========================================================================
  // Response checks
  // ==========================================================================

  // A response must answer a request that was accepted
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_count = 0;
      w_count  = 0;
      b_count  = 0;
      ar_count = 0;
      r_count  = 0;
    end else begin
      if (i_bvalid && (aw_count <= b_count || w_count <= b_count)) begin
        fail("AXI4-Lite bvalid with no write accepted");
      end
      if (i_rvalid && ar_count <= r_count) begin
        fail("AXI4-Lite rvalid with no read accepted");
      end
      if (o_awvalid && i_awready) begin
        aw_count++;
      end
      if (o_wvalid && i_wready) begin
        w_count++;
      end
      if (i_bvalid && o_bready) begin
        b_count++;
      end
      if (o_arvalid && i_arready) begin
        ar_count++;
      end
      if (i_rvalid && o_rready) begin
        r_count++;
      end
    end
  end

`ifndef SYNTHESIS

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_bvalid && !o_bready |=> i_bvalid && $stable(
      i_bresp
  ))
  else fail("AXI4-Lite bvalid dropped or bresp changed before bready");

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_rvalid && !o_rready |=> i_rvalid && $stable(
      i_rdata
  ) && $stable(
      i_rresp
  ))
  else fail("AXI4-Lite rvalid dropped or rdata changed before rready");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ))
  else fail("testbench dropped awvalid");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ))
  else fail("testbench dropped arvalid");

`endif

endmodule
