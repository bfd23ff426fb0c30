// ============================================================================
// tb_gl_reset.sv : netlist reset check from unknown state
// ============================================================================

`timescale 1ps / 1ps

module tb_gl_reset;

  import bcy_pkg::*;

  localparam int unsigned CLOCK_PS     = 1739;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned IDLE_CYCLES  = 64;

  // ==========================================================================
  // Pins
  // ==========================================================================

  logic                                 clk;
  logic                                 rst_n;

  logic                                 s_awready;
  logic                                 s_wready;
  logic                                 s_bvalid;
  logic [1:0]                           s_bresp;
  logic                                 s_arready;
  logic                                 s_rvalid;
  logic [31:0]                          s_rdata;
  logic [1:0]                           s_rresp;

  logic                                 m_arvalid;
  logic [63:0]                          m_araddr;
  logic [7:0]                           m_arlen;
  logic [2:0]                           m_arsize;
  logic [1:0]                           m_arburst;
  logic [AXI_ID_W-1:0]                  m_arid;
  logic [3:0]                           m_arcache;
  logic [2:0]                           m_arprot;
  logic                                 m_rready;

  logic [N_STREAMS-1:0]                 dac_valid;
  logic [N_STREAMS-1:0][31:0]           dac_data;
  logic [N_STREAMS-1:0][BEAT_W-1:0]     dac_pair;
  logic                                 dac_update;

  logic [N_TTL-1:0]                     ttl;
  logic                                 irq;

  // ==========================================================================
  // Netlist under test
  // ==========================================================================

  // Every input is held idle and known, so any unknown on an output comes
  // from state that reset failed to clear.
  bcy_top u_dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_s_awvalid        (1'b0),
    .o_s_awready        (s_awready),
    .i_s_awaddr         ('0),
    .i_s_awprot         ('0),
    .i_s_wvalid         (1'b0),
    .o_s_wready         (s_wready),
    .i_s_wdata          ('0),
    .i_s_wstrb          ('0),
    .o_s_bvalid         (s_bvalid),
    .i_s_bready         (1'b1),
    .o_s_bresp          (s_bresp),
    .i_s_arvalid        (1'b0),
    .o_s_arready        (s_arready),
    .i_s_araddr         ('0),
    .i_s_arprot         ('0),
    .o_s_rvalid         (s_rvalid),
    .i_s_rready         (1'b1),
    .o_s_rdata          (s_rdata),
    .o_s_rresp          (s_rresp),
    .o_m_arvalid        (m_arvalid),
    .i_m_arready        (1'b1),
    .o_m_araddr         (m_araddr),
    .o_m_arlen          (m_arlen),
    .o_m_arsize         (m_arsize),
    .o_m_arburst        (m_arburst),
    .o_m_arid           (m_arid),
    .o_m_arcache        (m_arcache),
    .o_m_arprot         (m_arprot),
    .i_m_rvalid         (1'b0),
    .o_m_rready         (m_rready),
    .i_m_rdata          ('0),
    .i_m_rresp          ('0),
    .i_m_rlast          (1'b0),
    .i_m_rid            ('0),
    .i_det              ('0),
    .i_trigger          (1'b0),
    .o_dac_valid        (dac_valid),
    .i_dac_ready        ('1),
    .o_dac_data         (dac_data),
    .o_dac_pair         (dac_pair),
    .o_dac_update       (dac_update),
    .o_ttl              (ttl),
    .o_irq              (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Every one of these is low while reset is held
  logic [N_STREAMS+N_TTL+9-1:0] control;

  assign control = {s_awready, s_wready, s_bvalid, s_arready, s_rvalid,
                    m_arvalid, m_rready, dac_update, irq, dac_valid, ttl};

  int unsigned errors;

  function automatic int unsigned count_unknown(input logic [$bits(control)-1:0] value);
    int unsigned count = 0;
    for (int unsigned i = 0; i < $bits(value); i++) begin
      if ($isunknown(value[i])) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(control)) begin
      errors++;
      $error("%s cycle %0d: control outputs unknown: %b", phase, cycle, control);
    end
  endtask

  initial begin
    errors = 0;
    clk    = 1'b0;
    rst_n  = 1'b0;
  end

  always #(CLOCK_PS / 2) clk = ~clk;

  initial begin
    // Power-up state must be unknown, or the check below proves nothing
    #1;
    if (!$isunknown(control)) begin
      errors++;
      $error("control outputs known before the first clock edge: %b", control);
    end else begin
      $display("power-up: %0d of %0d control outputs unknown", count_unknown(control),
               $bits(control));
    end

    // Reset, checked from its first edge on
    @(posedge clk);
    for (int unsigned cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("reset", cycle);
      if (control !== '0) begin
        errors++;
        $error("reset cycle %0d: control outputs not low: %b", cycle, control);
      end
    end

    // Idle after reset
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("idle", cycle);
    end

    if (errors == 0) begin
      $display("PASS: control outputs known through %0d reset and %0d idle cycles",
               RESET_CYCLES, IDLE_CYCLES);
    end else begin
      $error("FAIL: %0d checks", errors);
    end
    $finish;
  end

endmodule
