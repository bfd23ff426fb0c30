// ============================================================================
// tb.sv : Boracay-ISS top-level testbench
// ============================================================================

`timescale 1ps / 1ps

module tb;

  import bcy_pkg::*;
  import tb_pkg::*;

  // ==========================================================================
  // Pins
  // ==========================================================================

  logic                                         clk;
  logic                                         rst_n;

  logic                                         s_awvalid;
  logic                                         s_awready;
  logic            [REG_ADDR_W-1:0]             s_awaddr;
  logic            [           2:0]             s_awprot;
  logic                                         s_wvalid;
  logic                                         s_wready;
  logic            [          31:0]             s_wdata;
  logic            [           3:0]             s_wstrb;
  logic                                         s_bvalid;
  logic                                         s_bready;
  logic            [           1:0]             s_bresp;
  logic                                         s_arvalid;
  logic                                         s_arready;
  logic            [REG_ADDR_W-1:0]             s_araddr;
  logic            [           2:0]             s_arprot;
  logic                                         s_rvalid;
  logic                                         s_rready;
  logic            [          31:0]             s_rdata;
  logic            [           1:0]             s_rresp;

  logic                                         m_arvalid;
  logic                                         m_arready;
  logic            [          63:0]             m_araddr;
  logic            [           7:0]             m_arlen;
  logic            [           2:0]             m_arsize;
  logic            [           1:0]             m_arburst;
  logic            [  AXI_ID_W-1:0]             m_arid;
  logic            [           3:0]             m_arcache;
  logic            [           2:0]             m_arprot;
  logic                                         m_rvalid;
  logic                                         m_rready;
  logic            [    WORD_W-1:0]             m_rdata;
  logic            [           1:0]             m_rresp;
  logic                                         m_rlast;
  logic            [  AXI_ID_W-1:0]             m_rid;

  logic            [     N_DET-1:0]             det;
  logic                                         trigger;

  logic            [ N_STREAMS-1:0]             dac_valid;
  logic            [ N_STREAMS-1:0]             dac_ready;
  logic            [ N_STREAMS-1:0][      31:0] dac_data;
  logic            [ N_STREAMS-1:0][BEAT_W-1:0] dac_pair;
  logic                                         dac_update;

  logic            [     N_TTL-1:0]             ttl;
  logic                                         irq;

  logic                                         cam_clk;
  logic                                         cam_rst_n;
  logic                                         cam_valid;
  logic                                         cam_ready;
  cam_rec_t                                     cam_data;

  // ==========================================================================
  // Clock, reset and tick
  // ==========================================================================

  // tick counts cycles from the end of reset, as the block's timebase does.
  // Read at a rising edge it is the tick of the cycle that edge ends.
  logic            [          63:0]             tick;
  longint unsigned                              cycles;
  longint unsigned                              cycle_budget;
  longint unsigned                              start_ps;
  int unsigned                                  reset_count;
  int unsigned                                  reset_edges;
  bit                                           reset_clean;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_LOW_PS) clk = 1'b1;
      #(CLK_HIGH_PS) clk = 1'b0;
    end
  end

  initial begin
    rst_n       = 1'b0;
    tick        = '0;
    cycles      = 0;
    start_ps    = 0;
    reset_count = 0;
    reset_edges = 0;
    reset_clean = 1'b1;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (!rst_n) begin
      tick <= '0;
      start_ps = longint'($time);
    end else begin
      tick <= tick + 1;
    end
  end

  always @(posedge clk) begin
    if (cycles > cycle_budget) begin
      fail($sformatf("watchdog: cycle budget of %0d spent", cycle_budget));
      finish_test();
    end
    if (stop_requested) begin
      $display("too many failures, stopping");
      finish_test();
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  bcy_top u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_s_awvalid (s_awvalid),
      .o_s_awready (s_awready),
      .i_s_awaddr  (s_awaddr),
      .i_s_awprot  (s_awprot),
      .i_s_wvalid  (s_wvalid),
      .o_s_wready  (s_wready),
      .i_s_wdata   (s_wdata),
      .i_s_wstrb   (s_wstrb),
      .o_s_bvalid  (s_bvalid),
      .i_s_bready  (s_bready),
      .o_s_bresp   (s_bresp),
      .i_s_arvalid (s_arvalid),
      .o_s_arready (s_arready),
      .i_s_araddr  (s_araddr),
      .i_s_arprot  (s_arprot),
      .o_s_rvalid  (s_rvalid),
      .i_s_rready  (s_rready),
      .o_s_rdata   (s_rdata),
      .o_s_rresp   (s_rresp),
      .o_m_arvalid (m_arvalid),
      .i_m_arready (m_arready),
      .o_m_araddr  (m_araddr),
      .o_m_arlen   (m_arlen),
      .o_m_arsize  (m_arsize),
      .o_m_arburst (m_arburst),
      .o_m_arid    (m_arid),
      .o_m_arcache (m_arcache),
      .o_m_arprot  (m_arprot),
      .i_m_rvalid  (m_rvalid),
      .o_m_rready  (m_rready),
      .i_m_rdata   (m_rdata),
      .i_m_rresp   (m_rresp),
      .i_m_rlast   (m_rlast),
      .i_m_rid     (m_rid),
      .i_det       (det),
      .i_trigger   (trigger),
      .o_dac_valid (dac_valid),
      .i_dac_ready (dac_ready),
      .o_dac_data  (dac_data),
      .o_dac_pair  (dac_pair),
      .o_dac_update(dac_update),
      .o_ttl       (ttl),
      .o_irq       (irq),
      .i_cam_clk   (cam_clk),
      .i_cam_rst_n (cam_rst_n),
      .i_cam_valid (cam_valid),
      .o_cam_ready (cam_ready),
      .i_cam_data  (cam_data)
  );

  // ==========================================================================
  // Register master and host memory
  // ==========================================================================

  tb_axil_master u_axil (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(s_awvalid),
      .i_awready(s_awready),
      .o_awaddr (s_awaddr),
      .o_awprot (s_awprot),
      .o_wvalid (s_wvalid),
      .i_wready (s_wready),
      .o_wdata  (s_wdata),
      .o_wstrb  (s_wstrb),
      .i_bvalid (s_bvalid),
      .o_bready (s_bready),
      .i_bresp  (s_bresp),
      .o_arvalid(s_arvalid),
      .i_arready(s_arready),
      .o_araddr (s_araddr),
      .o_arprot (s_arprot),
      .i_rvalid (s_rvalid),
      .o_rready (s_rready),
      .i_rdata  (s_rdata),
      .i_rresp  (s_rresp)
  );

  tb_host_mem u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arvalid(m_arvalid),
      .o_arready(m_arready),
      .i_araddr (m_araddr),
      .i_arlen  (m_arlen),
      .i_arsize (m_arsize),
      .i_arburst(m_arburst),
      .i_arid   (m_arid),
      .i_arcache(m_arcache),
      .i_arprot (m_arprot),
      .o_rvalid (m_rvalid),
      .i_rready (m_rready),
      .o_rdata  (m_rdata),
      .o_rresp  (m_rresp),
      .o_rlast  (m_rlast),
      .o_rid    (m_rid)
  );

  // ==========================================================================
  // DAC arrays
  // ==========================================================================

  logic        [N_STREAMS-1:0][N_STREAM_CH-1:0][CODE_W-1:0] dac_code;
  logic        [   N_ELEC-1:0][     CODE_W-1:0]             applied;
  logic        [          1:0][     N_ELEC-1:0][          63:0]       pole1;
  logic        [N_STREAMS-1:0][            1:0][N_STREAM_CH-1:0][63:0] stream_pole1;
  logic        [          1:0][     N_ELEC-1:0][          63:0]       pole2;
  logic        [N_STREAMS-1:0][            1:0][N_STREAM_CH-1:0][63:0] stream_pole2;
  logic        [          1:0][     N_ELEC-1:0]                        poles_known;
  logic        [N_STREAMS-1:0][            1:0][N_STREAM_CH-1:0]       stream_poles_known;
  logic                                                                playing_bank;
  logic                                                     line_check;
  logic        [N_STREAMS-1:0][N_STREAM_CH-1:0][          63:0]       stream_line;
  logic        [N_STREAMS-1:0][N_STREAM_CH-1:0]                       stream_settled;
  logic        [   N_ELEC-1:0][          63:0]                        line_value;
  logic        [   N_ELEC-1:0]                                        line_settled;

  int unsigned                                              dac_mode;
  int unsigned                                              dac_stall_pct;
  longint                                                   dac_ready_tick;
  longint                                                   overrun_frame;
  logic        [N_STREAMS-1:0]                              overrun_streams;

  int unsigned                                              windows_within  [N_STREAMS];
  int unsigned                                              windows_beyond  [N_STREAMS];
  int unsigned                                              stall_max       [N_STREAMS];
  tally_t                                                   line_tally      [N_STREAMS];
  longint unsigned                                          line_coupled    [N_STREAMS];

  for (genvar t = 0; t < N_STREAMS; t++) begin : g_dac
    tb_dac_stream #(
        .STREAM(t)
    ) u_dac (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_tick          (tick),
        .i_valid         (dac_valid[t]),
        .o_ready         (dac_ready[t]),
        .i_data          (dac_data[t]),
        .i_pair          (dac_pair[t]),
        .i_update        (dac_update),
        .o_code          (dac_code[t]),
        .i_mode          (dac_mode),
        .i_stall_pct     (dac_stall_pct),
        .i_overrun_frame (overrun_frame),
        .i_overrun_enable(overrun_streams[t]),
        .i_pole1         (stream_pole1[t]),
        .i_pole2         (stream_pole2[t]),
        .i_poles_known   (stream_poles_known[t]),
        .i_bank          (playing_bank),
        .i_ready_tick    (dac_ready_tick),
        .i_line_check    (line_check),
        .o_line          (stream_line[t]),
        .o_line_settled  (stream_settled[t])
    );

    always @(u_sb.withheld_event) begin
      u_dac.withheld();
    end

    always_comb begin
      windows_within[t] = u_dac.windows_within;
      windows_beyond[t] = u_dac.windows_beyond;
      stall_max[t]      = u_dac.stall_max;
      line_tally[t]     = u_dac.line_tally;
      line_coupled[t]   = u_dac.line_coupled;
    end
  end

  // Electrode e is channel e / 12 of stream e % 12
  for (genvar e = 0; e < N_ELEC; e++) begin : g_applied
    assign applied[e]                            = dac_code[e%N_STREAMS][e/N_STREAMS];
    assign line_value[e]                         = stream_line[e%N_STREAMS][e/N_STREAMS];
    assign line_settled[e]                       = stream_settled[e%N_STREAMS][e/N_STREAMS];
    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign stream_pole1[e%N_STREAMS][b][e/N_STREAMS]       = pole1[b][e];
      assign stream_pole2[e%N_STREAMS][b][e/N_STREAMS]       = pole2[b][e];
      assign stream_poles_known[e%N_STREAMS][b][e/N_STREAMS] = poles_known[b][e];
    end
  end

  // ==========================================================================
  // Detectors
  // ==========================================================================

  tb_det_driver u_det (
      .o_det    (det),
      .o_trigger(trigger)
  );

  // ==========================================================================
  // Probes inside the top level
  // ==========================================================================

  // Used for decision and start times, end positions and coverage only
  logic        [  N_DET-1:0] probe_dec_valid;
  result_t     [  N_DET-1:0] probe_dec;
  logic        [N_LANES-1:0] probe_go;
  pos_t        [N_LANES-1:0] probe_pos;
  pos_t        [N_LANES-1:0] probe_vel;
  loc_t        [N_LANES-1:0] probe_loc;
  lane_ctx_t   [N_LANES-1:0] probe_lane_ctx;
  lane_state_e [N_LANES-1:0] probe_lane_state;
  logic                      probe_abort;
  logic                      probe_bank;
  tbl_wr_t                   probe_tbl_wr;
  logic                      probe_lane_cmd_valid;
  logic                      probe_lane_cmd_ready;
  lane_cmd_t                 probe_lane_cmd;
  logic                      probe_win_cmd_valid;
  logic                      probe_win_cmd_ready;
  win_cmd_t                  probe_win_cmd;
  zone_cfg_t   [  N_DET-1:0] probe_zone_cfg;

`ifndef TB_PORTS_ONLY
  assign probe_dec_valid      = u_dut.dec_valid;
  assign probe_dec            = u_dut.dec;
  assign probe_go             = u_dut.lane_go;
  assign probe_pos            = u_dut.pos;
  assign probe_vel            = u_dut.vel;
  assign probe_loc            = u_dut.loc;
  assign probe_lane_ctx       = u_dut.lane_ctx;
  assign probe_lane_state     = u_dut.lane_state;
  assign probe_abort          = u_dut.abort;
  assign probe_bank           = u_dut.bank;
  assign probe_tbl_wr         = u_dut.tbl_wr;
  assign probe_lane_cmd_valid = u_dut.lane_cmd_valid;
  assign probe_lane_cmd_ready = u_dut.lane_cmd_ready;
  assign probe_lane_cmd       = u_dut.lane_cmd;
  assign probe_win_cmd_valid  = u_dut.win_cmd_valid;
  assign probe_win_cmd_ready  = u_dut.win_cmd_ready;
  assign probe_win_cmd        = u_dut.win_cmd;
  assign probe_zone_cfg       = u_dut.zone_cfg;
`else
  // A netlist has none of these nets, so the checks and cover points that
  // read them are left out and the probes rest at zero
  assign probe_dec_valid      = '0;
  assign probe_dec            = '0;
  assign probe_go             = '0;
  assign probe_pos            = '0;
  assign probe_vel            = '0;
  assign probe_loc            = '0;
  assign probe_lane_ctx       = '0;
  assign probe_lane_state     = '0;
  assign probe_abort          = '0;
  assign probe_bank           = '0;
  assign probe_tbl_wr         = '0;
  assign probe_lane_cmd_valid = '0;
  assign probe_lane_cmd_ready = '0;
  assign probe_lane_cmd       = '0;
  assign probe_win_cmd_valid  = '0;
  assign probe_win_cmd_ready  = '0;
  assign probe_win_cmd        = '0;
  assign probe_zone_cfg       = '0;
`endif

  // ==========================================================================
  // Scoreboard and coverage
  // ==========================================================================

  tb_scoreboard u_sb (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tick       (tick),
      .i_update     (dac_update),
      .i_applied    (applied),
      .i_ttl        (ttl),
      .i_dec_valid  (probe_dec_valid),
      .i_dec        (probe_dec),
      .i_go         (probe_go),
      .i_pos        (probe_pos),
      .i_abort      (probe_abort),
      .i_bank       (probe_bank),
      .i_tbl_wr     (probe_tbl_wr),
      .o_pole1      (pole1),
      .o_pole2      (pole2),
      .o_poles_known(poles_known),
      .o_bank       (playing_bank)
  );

  // Filtered outputs coupled through the board
  tb_board u_board (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_tick   (tick),
      .i_update (dac_update),
      .i_line   (line_value),
      .i_settled(line_settled),
      .i_bank   (probe_bank),
      .i_tbl_wr (probe_tbl_wr),
      .i_enable (line_check),
      .i_stop   (u_sb.withheld_seen)
  );

  tb_cover u_cover (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tick          (tick),
      .i_lane_state    (probe_lane_state),
      .i_lane_ctx      (probe_lane_ctx),
      .i_loc           (probe_loc),
      .i_pos           (probe_pos),
      .i_vel           (probe_vel),
      .i_go            (probe_go),
      .i_lane_cmd_valid(probe_lane_cmd_valid),
      .i_lane_cmd_ready(probe_lane_cmd_ready),
      .i_lane_cmd      (probe_lane_cmd),
      .i_win_cmd_valid (probe_win_cmd_valid),
      .i_win_cmd_ready (probe_win_cmd_ready),
      .i_win_cmd       (probe_win_cmd),
      .i_zone_cfg      (probe_zone_cfg),
      .i_dec_valid     (probe_dec_valid),
      .i_dec           (probe_dec),
      .i_bank          (probe_bank),
      .i_abort         (probe_abort),
      .i_tbl_wr        (probe_tbl_wr)
  );

  // ==========================================================================
  // Outputs in reset
  // ==========================================================================

  // From the second reset edge on, nothing may be accepted or offered
  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges = 0;
    end else begin
      if (reset_edges > 0) begin
        logic [15:0] bad;
        bad = {
          s_awready,
          s_wready,
          s_arready,
          s_bvalid,
          s_rvalid,
          m_arvalid,
          m_rready,
          |dac_valid,
          dac_update,
          |ttl,
          irq,
          5'b0
        };
        if (bad != '0 && reset_clean) begin
          reset_clean = 1'b0;
          fail($sformatf(
               {
                 "outputs not quiet in reset, awready wready arready bvalid rvalid ",
                 "m_arvalid m_rready dac_valid update ttl irq = %b"
               },
               bad[15:5]
               ));
        end
      end
      reset_edges++;
    end
  end

  // ==========================================================================
  // Register map
  // ==========================================================================

  // Addresses and reset values are taken from the software header over
  // DPI-C. These names hide the RTL package's constants in this module and
  // in the tests it includes, so a header that disagrees with the RTL fails
  // the run.
  logic [REG_ADDR_W-1:0] REG_ID;
  logic [REG_ADDR_W-1:0] REG_CTRL;
  logic [REG_ADDR_W-1:0] REG_STATUS;
  logic [REG_ADDR_W-1:0] REG_IRQ_STATUS;
  logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE;
  logic [REG_ADDR_W-1:0] REG_SEQ_START;
  logic [REG_ADDR_W-1:0] REG_SEQ_PC;
  logic [REG_ADDR_W-1:0] REG_TICK_LO;
  logic [REG_ADDR_W-1:0] REG_TICK_HI;
  logic [REG_ADDR_W-1:0] REG_TICK_LOAD_LO;
  logic [REG_ADDR_W-1:0] REG_TICK_LOAD_HI;
  logic [REG_ADDR_W-1:0] REG_DMA_ADDR_LO;
  logic [REG_ADDR_W-1:0] REG_DMA_ADDR_HI;
  logic [REG_ADDR_W-1:0] REG_DMA_LENGTH;
  logic [REG_ADDR_W-1:0] REG_DMA_DEST;
  logic [REG_ADDR_W-1:0] REG_DMA_PUSH;
  logic [REG_ADDR_W-1:0] REG_DMA_STATUS;
  logic [REG_ADDR_W-1:0] REG_FAULT_POP;
  logic [REG_ADDR_W-1:0] REG_FAULT_INFO;
  logic [REG_ADDR_W-1:0] REG_RESULT_POP;
  logic [REG_ADDR_W-1:0] REG_RESULT_INFO;
  logic [REG_ADDR_W-1:0] REG_ABORT_ENABLE;
  logic [REG_ADDR_W-1:0] REG_CLAMP_COUNT;
  logic [REG_ADDR_W-1:0] REG_LATE_COUNT;
  logic [REG_ADDR_W-1:0] REG_RESULT_WMARK;
  logic [REG_ADDR_W-1:0] REG_ACQ_TIMEOUT;
  logic [REG_ADDR_W-1:0] REG_LATE_START;
  logic [REG_ADDR_W-1:0] REG_LATE_START_ENABLE;
  logic [REG_ADDR_W-1:0] REG_LANE_STATE;
  logic [REG_ADDR_W-1:0] REG_CLAMP_STICKY;
  logic [REG_ADDR_W-1:0] REG_ZONE_BASE;
  logic [REG_ADDR_W-1:0] REG_TTL_BASE;
  logic [          31:0] ID_VALUE;
  logic [          31:0] STATUS_RESET;

  function automatic void load_register_map();
    REG_ID                = REG_ADDR_W'(header("BCY_REG_ID"));
    REG_CTRL              = REG_ADDR_W'(header("BCY_REG_CTRL"));
    REG_STATUS            = REG_ADDR_W'(header("BCY_REG_STATUS"));
    REG_IRQ_STATUS        = REG_ADDR_W'(header("BCY_REG_IRQ_STATUS"));
    REG_IRQ_ENABLE        = REG_ADDR_W'(header("BCY_REG_IRQ_ENABLE"));
    REG_SEQ_START         = REG_ADDR_W'(header("BCY_REG_SEQ_START"));
    REG_SEQ_PC            = REG_ADDR_W'(header("BCY_REG_SEQ_PC"));
    REG_TICK_LO           = REG_ADDR_W'(header("BCY_REG_TICK_LO"));
    REG_TICK_HI           = REG_ADDR_W'(header("BCY_REG_TICK_HI"));
    REG_TICK_LOAD_LO      = REG_ADDR_W'(header("BCY_REG_TICK_LOAD_LO"));
    REG_TICK_LOAD_HI      = REG_ADDR_W'(header("BCY_REG_TICK_LOAD_HI"));
    REG_DMA_ADDR_LO       = REG_ADDR_W'(header("BCY_REG_DMA_ADDR_LO"));
    REG_DMA_ADDR_HI       = REG_ADDR_W'(header("BCY_REG_DMA_ADDR_HI"));
    REG_DMA_LENGTH        = REG_ADDR_W'(header("BCY_REG_DMA_LENGTH"));
    REG_DMA_DEST          = REG_ADDR_W'(header("BCY_REG_DMA_DEST"));
    REG_DMA_PUSH          = REG_ADDR_W'(header("BCY_REG_DMA_PUSH"));
    REG_DMA_STATUS        = REG_ADDR_W'(header("BCY_REG_DMA_STATUS"));
    REG_FAULT_POP         = REG_ADDR_W'(header("BCY_REG_FAULT_POP"));
    REG_FAULT_INFO        = REG_ADDR_W'(header("BCY_REG_FAULT_INFO"));
    REG_RESULT_POP        = REG_ADDR_W'(header("BCY_REG_RESULT_POP"));
    REG_RESULT_INFO       = REG_ADDR_W'(header("BCY_REG_RESULT_INFO"));
    REG_ABORT_ENABLE      = REG_ADDR_W'(header("BCY_REG_ABORT_ENABLE"));
    REG_CLAMP_COUNT       = REG_ADDR_W'(header("BCY_REG_CLAMP_COUNT"));
    REG_LATE_COUNT        = REG_ADDR_W'(header("BCY_REG_LATE_COUNT"));
    REG_RESULT_WMARK      = REG_ADDR_W'(header("BCY_REG_RESULT_WMARK"));
    REG_ACQ_TIMEOUT       = REG_ADDR_W'(header("BCY_REG_ACQUIRE_TIMEOUT"));
    REG_LATE_START        = REG_ADDR_W'(header("BCY_REG_LATE_START"));
    REG_LATE_START_ENABLE = REG_ADDR_W'(header("BCY_REG_LATE_START_ENABLE"));
    REG_LANE_STATE        = REG_ADDR_W'(header("BCY_REG_LANE_STATE_BASE"));
    REG_CLAMP_STICKY      = REG_ADDR_W'(header("BCY_REG_CLAMP_STICKY_BASE"));
    REG_ZONE_BASE         = REG_ADDR_W'(header("BCY_REG_ZONE_BASE"));
    REG_TTL_BASE          = REG_ADDR_W'(header("BCY_REG_TTL_BASE"));
    ID_VALUE              = 32'(header("BCY_ID_VALUE"));
    STATUS_RESET          = 32'(header("BCY_STATUS_RESET"));
  endfunction

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [1:0] expected = RESP_OKAY);
    logic [1:0] resp;
    bit         done;
    u_axil.write(addr, data, resp, done);
    if (done) begin
      check(resp == expected, $sformatf(
            "write 0x%04h: response %0d, expected %0d", addr, resp, expected));
    end
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                          input logic [1:0] expected = RESP_OKAY);
    logic [1:0] resp;
    bit         done;
    u_axil.read(addr, data, resp, done);
    if (done) begin
      check(resp == expected, $sformatf(
            "read 0x%04h: response %0d, expected %0d", addr, resp, expected));
    end
  endtask

  task automatic reg_expect(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] mask,
                            input logic [31:0] expected, input string what);
    logic [31:0] data;
    int unsigned epoch;
    epoch = reset_count;
    reg_read(addr, data);
    if (reset_count != epoch) begin
      return;
    end
    check((data & mask) == (expected & mask), $sformatf(
          "%s: 0x%04h reads %s, expected %s under mask %s",
          what,
          addr,
          hex32(
              data
          ),
          hex32(
              expected
          ),
          hex32(
              mask
          )
          ));
  endtask

  // Next rising edge that starts cycle `value`; the caller sits at an edge
  task automatic wait_cycle_of(input longint unsigned value, input int unsigned epoch);
    while (longint'(tick) + 1 < longint'(value) && reset_count == epoch) begin
      @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Reset for hold cycles with a write and a read offered throughout, then
  // complete both in the first cycle after reset
  // Hold the reset for length edges. With phase set, the first of them
  // samples that frame phase of tick.
  task automatic apply_reset(input int unsigned length, input int phase = -1);
    logic [31:0] id;
    logic [ 1:0] rresp;
    logic [ 1:0] wresp;
    bit          rdone;
    bit          wdone;
    logic [31:0] start_value;

    @(posedge clk);
    if (phase >= 0) begin
      while (tick[3:0] != 4'(phase - 1)) begin
        @(posedge clk);
      end
    end
    rst_n <= 1'b0;
    reset_count++;
    reset_clean = 1'b1;
    u_sb.disarm();
    u_det.stop();

    // A reset of one or two edges is too short to hold a bus request
    if (length > 2) begin
      repeat (2) @(posedge clk);
      start_value = 32'(1 + rnd(16383));
      u_axil.offer(REG_SEQ_START, start_value, REG_ID);
      repeat (length - 2) @(posedge clk);
    end else begin
      start_value = 32'(1 + rnd(16383));
      repeat (length) @(posedge clk);
    end
    rst_n <= 1'b1;

    fork
      u_axil.read(REG_ID, id, rresp, rdone, 1'b1);
      u_axil.write(REG_SEQ_START, start_value, wresp, wdone, 1'b1);
    join
    check(reset_clean, "outputs quiet and nothing accepted in reset");
    check(rdone && rresp == RESP_OKAY && id == ID_VALUE, $sformatf(
          "ID offered in the first cycle after reset reads %s resp %0d", hex32(id), rresp));
    check(wdone && wresp == RESP_OKAY, $sformatf(
          "write offered in the first cycle after reset answered %0d", wresp));
    reg_expect(REG_SEQ_START, 32'h3fff, start_value, "SEQ_START written in the first cycle");
    reg_write(REG_SEQ_START, 32'h0);
    reg_expect(REG_STATUS, 32'hff, STATUS_RESET, "STATUS after reset");
  endtask

  // ==========================================================================
  // Case
  // ==========================================================================

  string                  case_dir;
  longint unsigned        run_ticks;
  bit                     case_running;
  bit                     test_done;

  logic            [31:0] dma_addr_lo;
  logic            [31:0] dma_addr_hi;
  logic            [31:0] dma_length;
  logic            [31:0] dma_dest;
  longint unsigned        dma_words_pushed;
  longint                 run_by;
  longint                 dma_hold_addr    [$];
  longint                 dma_hold_tick    [$];
  longint                 dma_hold_seen    [$];
  longint                 dma_fast_addr;
  longint                 dma_fast_seen;
  longint                 cal_margin;
  longint                 cal_margin_seen;
  longint                 cal_read_last    [N_TABLE_BANKS];

  popped_result_t         popped_results   [$];
  fault_rec_t             popped_faults    [$];
  int                     clamp_refaults;
  longint                 zone_reads;
  longint                 zone_ranged;
  longint                 zone_at_seen;
  longint                 zone_after_seen;
  longint                 zone_by_decision;
  int                     zone_settled     [int];

  // Optional keys of the case; plusargs given on the command line win
  function automatic void read_case_keys();
    longint value;
    value = bcy_model_param("latency_ttl");
    if (value >= 0 && u_sb.latency_ttl < 0) begin
      u_sb.latency_ttl = int'(value);
    end
    value = bcy_model_param("latency_lane");
    if (value >= 0 && u_sb.latency_lane < 0) begin
      u_sb.latency_lane = int'(value);
    end
    value = bcy_model_param("branch_lanes");
    if (value > 0) begin
      u_sb.branch_lanes = int'(value);
    end
    value = bcy_model_param("branch_rate");
    if (value > 1) begin
      u_sb.branch_limit = u_sb.BRANCH_START_LIMIT_RATE;
    end
    u_sb.start_check = bcy_model_param("start_check") > 0;
    value = bcy_model_param("dma_err_addr");
    if (value >= 0) begin
      u_host.err_addr = value;
      u_host.err_resp = RESP_SLVERR;
    end
    value = bcy_model_param("dac_ready_tick");
    if (value >= 0) begin
      dac_ready_tick = value;
    end
    run_by = bcy_model_param("run_by");
    line_check = bcy_model_param("line_check") > 0;
    dma_hold_addr.delete();
    dma_hold_tick.delete();
    for (int i = 0; bcy_model_param($sformatf("dma_hold_addr_%0d", i)) >= 0; i++) begin
      dma_hold_addr.push_back(bcy_model_param($sformatf("dma_hold_addr_%0d", i)));
      dma_hold_tick.push_back(bcy_model_param($sformatf("dma_hold_tick_%0d", i)));
    end
    dma_fast_addr = bcy_model_param("dma_fast_addr");
    cal_margin = bcy_model_param("cal_margin");
  endfunction

  // First read request at each held load's address, two ticks after its start
  always @(posedge clk) begin
    if (rst_n && case_running && m_arvalid) begin
      foreach (dma_hold_addr[i]) begin
        if (dma_hold_seen[i] < 0 && m_araddr == 64'(dma_hold_addr[i])) begin
          dma_hold_seen[i] = longint'(tick);
          check(dma_hold_seen[i] == dma_hold_tick[i] + 2, $sformatf(
                "load at 0x%016h requested at tick %0d, not two ticks after its start at %0d",
                dma_hold_addr[i], dma_hold_seen[i], dma_hold_tick[i]));
        end
      end
    end
  end

  // The fast burst's first beat, accepted in the tick after its address
  always @(posedge clk) begin
    if (rst_n && case_running && dma_fast_seen < 0 && u_host.fast_accept_cycle >= 0 &&
        m_rvalid && m_rready) begin
      dma_fast_seen = longint'(tick);
      foreach (dma_hold_addr[i]) begin
        if (dma_hold_addr[i] == dma_fast_addr) begin
          check(dma_fast_seen == dma_hold_tick[i] + 3, $sformatf(
                "first beat at 0x%016h accepted in tick %0d, not three ticks after its start at %0d",
                dma_fast_addr, dma_fast_seen, dma_hold_tick[i]));
        end
      end
    end
  end

`ifndef TB_PORTS_ONLY
  // Calibration read to write margin
  always @(posedge clk) begin
    if (rst_n && case_running) begin
      if (u_dut.u_post.cal_wr_valid_r && cal_read_last[u_dut.u_post.cal_wr_bank_r] >= 0) begin
        longint gap;
        gap = longint'(tick) - cal_read_last[u_dut.u_post.cal_wr_bank_r];
        if (cal_margin_seen < 0 || gap < cal_margin_seen) begin
          cal_margin_seen = gap;
        end
      end
      for (int b = 0; b < N_TABLE_BANKS; b++) begin
        if (u_dut.u_post.bank_in_flight[b]) begin
          cal_read_last[b] = longint'(tick);
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Abort done and evaluate flags against the model
  // ==========================================================================

  // Both checks read probes, so a run checked at the ports only leaves them
  // out. They are armed in a plain case run only, because the directed tests
  // make aborts and resets that the model does not know.
  bit          state_check;
  int unsigned done_ticks;
  int unsigned eval_flags;

`ifndef TB_PORTS_ONLY
  logic                      probe_abort_done;
  logic [31:0]               status_done_mask = '0;
  bit                        done_ok_prev;
  bit                        eval_abort_prev;
  bit          [N_LANES-1:0] eval_bad_prev;

  assign probe_abort_done = u_dut.abort_done;

  // STATUS.ABORT_DONE in every tick in which the model knows it
  always @(posedge clk) begin
    int known;
    int value;
    bit ok;

    if (!rst_n || !state_check || !case_running) begin
      done_ok_prev = 1'b1;
    end else begin
      if (status_done_mask == '0) begin
        status_done_mask = 32'(header("BCY_STATUS_ABORT_DONE_MASK"));
      end
      value = bcy_model_reg_read(int'(REG_STATUS), longint'(tick) - 1, known);
      if ((32'(known) & status_done_mask) != 0) begin
        done_ticks++;
        ok = probe_abort_done == ((32'(value) & status_done_mask) != 0);
        if (!ok && done_ok_prev) begin
          fail($sformatf("STATUS.ABORT_DONE %0d in tick %0d, model %0d", probe_abort_done, tick,
                         !probe_abort_done));
        end
        done_ok_prev = ok;
      end
    end
  end

  // A lane's evaluate flag at every fan-out, against the model's evaluated
  // electrodes of that frame. The first ramp frame of an abort is left out,
  // because the flag was set at the sample point at which the abort rose and
  // the ramp overrides it.
  always @(posedge clk) begin
    int frame;

    if (!rst_n || !state_check || !case_running) begin
      eval_abort_prev = 1'b0;
      eval_bad_prev   = '0;
    end else if (tick[3:0] == PHASE_W'(PH_FANOUT)) begin
      frame = int'(tick >> 4);
      if (frame < bcy_model_frames() && !(probe_abort && !eval_abort_prev)) begin
        for (int l = 0; l < N_LANES; l++) begin
          if (!probe_lane_ctx[l].eval) begin
            eval_bad_prev[l] = 1'b0;
            continue;
          end
          eval_flags++;
          if (bcy_model_evaluated(frame, int'(probe_lane_ctx[l].win_lo)) != 0) begin
            eval_bad_prev[l] = 1'b0;
          end else if (!eval_bad_prev[l]) begin
            eval_bad_prev[l] = 1'b1;
            fail($sformatf("lane %0d evaluates in frame %0d, model does not evaluate electrode %0d",
                           l, frame, probe_lane_ctx[l].win_lo));
          end
        end
      end
      eval_abort_prev = probe_abort;
    end
  end
`endif

  function automatic void report_state_checks();
    if (state_check) begin
      $display("state: %0d ticks of ABORT_DONE compared, %0d lane evaluate flags compared",
               done_ticks, eval_flags);
    end
  endfunction

  // Planned endpoints from the generator's plan, independent of the model
  function automatic void read_plan();
    int fd;
    u_sb.endpoints.delete();
    u_sb.clear_plan();
    fd = $fopen({case_dir, "/plan.txt"}, "r");
    if (fd == 0) begin
      return;
    end
    while (!$feof(
        fd
    )) begin
      string  line;
      string  op;
      int     lane;
      int     desc;
      longint frame;
      longint steps;
      longint settle;
      pos_t   first;
      pos_t   last;
      string  shape;
      int     rate;
      int     crossings;
      int     landings;
      int     short_frames;
      if ($fgets(line, fd) == 0) begin
        break;
      end
      if ($sscanf(
              line,
              "start lane %d desc %d op %s frame %d steps %d settle %d start %h end %h",
              lane,
              desc,
              op,
              frame,
              steps,
              settle,
              first,
              last
          ) == 8) begin
        u_sb.add_endpoint(lane, frame + steps, last);
        u_sb.add_planned_start(lane, frame);

        // Starts above one step a frame name their rate and frame kinds
        rate = 1;
        if ($sscanf(
                line,
                "start lane %d desc %d op %s frame %d steps %d settle %d start %h end %h shape %s rate %d crossings %d landings %d short %d",
                lane,
                desc,
                op,
                frame,
                steps,
                settle,
                first,
                last,
                shape,
                rate,
                crossings,
                landings,
                short_frames
            ) == 13) begin
          u_cover.plan_frames(crossings, landings, short_frames);
        end
        u_sb.add_rate_span(frame, settle, rate);
        note($sformatf(
             "plan: lane %0d %s desc %0d frame %0d from 0x%016h to 0x%016h, settle %0d",
             lane,
             op,
             desc,
             frame,
             first,
             last,
             settle
             ));
      end
    end
    $fclose(fd);
  endfunction

  function automatic void load_pulses();
    int count;
    count = bcy_model_pulse_count();
    if (count > 0) begin
      check(bcy_model_param("clock_ps") == longint'(CLK_PERIOD_PS) &&
              bcy_model_param("edge_margin_ps") == EDGE_MARGIN_PS, $sformatf(
            "case pulses placed for a %0d ps clock and %0d ps edge margin",
            bcy_model_param("clock_ps"),
            bcy_model_param("edge_margin_ps")
            ));
    end
    for (int i = 0; i < count; i++) begin
      int     channel;
      longint rise_ps;
      longint fall_ps;
      void'(bcy_model_pulse(i, channel, rise_ps, fall_ps));
      u_det.add(channel, rise_ps, fall_ps, start_ps);
    end
    u_det.prepare();
  endfunction

  // Filtered DAC outputs against the planned electrode voltage
  function automatic void report_line();
    tally_t          line;
    longint unsigned coupled;
    tally_clear(line);
    coupled = 0;
    for (int t = 0; t < N_STREAMS; t++) begin
      tally_merge(line, line_tally[t]);
      coupled += line_coupled[t];
    end
    $display("line filter: %0d samples compared, %0d beyond %0.2f LSB, worst %0.4f LSB",
             line.compared, line.over, LINE_TOLERANCE_LSB, line.worst);
    if (coupled > 0) begin
      $display("line filter: %0d samples of coupled electrodes left to the board check", coupled);
    end
    check(line.compared > 0 || u_board.samples.compared > 0,
          "line check asked for and no sample compared");
    check(line.over == 0, $sformatf(
          "%0d filtered samples more than %0.2f LSB from the plan", line.over, LINE_TOLERANCE_LSB));
  endfunction

  // Track DMA descriptors, so the host memory can check every read address
  function automatic void snoop_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data);
    int words;
    case (addr)
      REG_DMA_ADDR_LO: dma_addr_lo = data;
      REG_DMA_ADDR_HI: dma_addr_hi = data;
      REG_DMA_LENGTH: dma_length = data;
      REG_DMA_DEST: dma_dest = data;
      REG_DMA_PUSH: begin
        if (field(data, "BCY_DMA_PUSH_SWAP") == 0) begin
          words = int'(field(dma_length, "BCY_DMA_LENGTH_WORDS"));
          u_host.add_range({dma_addr_hi, dma_addr_lo}, words);
          dma_words_pushed += longint'(words);
        end
      end
      default: ;
    endcase
  endfunction

  // Cycles from the start of a write to the tick in which it is performed
  localparam longint WRITE_AT_LEAD = 1;

  // A write is performed in the tick before its response is first offered
  function automatic longint write_performed_tick();
    return longint'(u_axil.b_first_cycle) - (longint'(cycles) - longint'(tick)) - 1;
  endfunction

  // A write performed in exactly one tick, for rules that count cycles
  // from the write. Address and data are offered together without random
  // delays, and a write that the slave performs in another tick fails the
  // case, because the model's timing would no longer hold.
  task automatic write_at(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                          input longint at, input int line, input int unsigned epoch);
    logic [1:0] resp;
    bit         done;
    check(longint'(tick) + WRITE_AT_LEAD < at, $sformatf(
          "script line %0d: set-up still running at tick %0d, write due in tick %0d", line, tick,
          at));
    wait_cycle_of(at - WRITE_AT_LEAD, epoch);
    snoop_write(addr, data);
    u_axil.write(addr, data, resp, done, 1'b1);
    if (!done || reset_count != epoch) begin
      return;
    end
    check(resp == RESP_OKAY, $sformatf("write 0x%04h: response %0d", addr, resp));
    check(write_performed_tick() == at, $sformatf(
          "script line %0d: write 0x%04h performed in tick %0d, due in tick %0d", line, addr,
          write_performed_tick(), at));
  endtask

  // Hold the last beat of a load that a later L or D line waits for,
  // before the push can start the load
  function automatic void hold_for_load_end(input int line, input logic [31:0] push);
    int     words;
    int     kind;
    int     addr;
    int     data;
    int     mask;
    longint value;
    if (field(push, "BCY_DMA_PUSH_SWAP") != 0) begin
      return;
    end
    for (int j = line + 1; j < bcy_model_reg_count(); j++) begin
      void'(bcy_model_reg_op(j, kind, addr, data, mask, value));
      if (kind == BCY_OP_LOAD_END || kind == BCY_OP_BEAT_AT) begin
        words = int'(field(dma_length, "BCY_DMA_LENGTH_WORDS"));
        check(words > 0, $sformatf("script line %0d: an L line waits for a load of no word", j));
        u_host.hold_addr = longint'({dma_addr_hi, dma_addr_lo} & ~64'h1f) + 32 * longint'(words - 1);
        u_host.hold_release = 1'b0;
        u_host.hold_at = -1;
        u_host.hold_waiting = 1'b0;
        u_host.hold_accept_cycle = -1;
        return;
      end
      if (kind == BCY_OP_WRITE && REG_ADDR_W'(addr) == REG_DMA_PUSH &&
          field(data, "BCY_DMA_PUSH_SWAP") == 0) begin
        return;
      end
    end
  endfunction

  // D line: the held last beat is offered so that it is accepted in tick at
  task automatic beat_at(input int line, input longint at, input int unsigned epoch);
    longint          held;
    longint          accept;
    longint unsigned limit;

    held = u_host.hold_addr;
    if (held < 0) begin
      fail($sformatf("script line %0d: no load is held for it", line));
      return;
    end
    check(longint'(tick) + 1 < at, $sformatf(
          "script line %0d: last beat due in tick %0d, script at tick %0d", line, at, tick));
    u_host.hold_at = at + (longint'(cycles) - longint'(tick));
    limit = cycles + POLL_LIMIT;
    while (u_host.hold_accept_cycle < 0 && reset_count == epoch && cycles <= limit) begin
      @(posedge clk);
    end
    if (reset_count != epoch) begin
      return;
    end
    if (u_host.hold_accept_cycle < 0) begin
      fail($sformatf("script line %0d: the last beat at 0x%016h was never accepted", line, held));
      return;
    end
    accept = u_host.hold_accept_cycle - (longint'(cycles) - longint'(tick));
    check(accept == at, $sformatf(
          "script line %0d: last beat at 0x%016h accepted in tick %0d, due in tick %0d", line,
          held, accept, at));
    $display("load end: script line %0d, last beat accepted in tick %0d", line, accept);
  endtask

  // L line: releases the held last beat of the load and writes so that the
  // write is performed in tick C + offset, where C is 5 cycles after that
  // beat is accepted
  task automatic load_end_write(input int line, input logic [REG_ADDR_W-1:0] addr,
                                input logic [31:0] data, input longint offset,
                                input int unsigned epoch);
    longint unsigned limit;
    longint          accept;

    if (u_host.hold_addr < 0) begin
      fail($sformatf("script line %0d: no load is held for it", line));
      return;
    end
    limit = cycles + POLL_LIMIT;
    while (!u_host.hold_waiting && reset_count == epoch && cycles <= limit) begin
      @(posedge clk);
    end
    if (!u_host.hold_waiting) begin
      fail($sformatf("script line %0d: the last beat at 0x%016h was never requested", line,
                     u_host.hold_addr));
      return;
    end

    // Completion tick
    @(posedge clk);
    u_host.hold_release = 1'b1;
    while (u_host.hold_accept_cycle < 0 && reset_count == epoch) begin
      @(posedge clk);
    end
    if (reset_count != epoch) begin
      return;
    end
    accept = u_host.hold_accept_cycle - (longint'(cycles) - longint'(tick));
    write_at(addr, data, accept + 5 + offset, line, epoch);
    $display("load end: script line %0d, last beat accepted in tick %0d, write performed in tick %0d",
             line, accept, write_performed_tick());
  endtask

  task automatic run_script(input int unsigned epoch);
    int count;
    bit timed;
    count = bcy_model_reg_count();
    timed = 1'b0;
    for (int i = 0; i < count && reset_count == epoch; i++) begin
      int            kind;
      int            addr;
      int            data;
      int            mask;
      longint        value;
      logic   [31:0] rdata;
      void'(bcy_model_reg_op(i, kind, addr, data, mask, value));
      case (kind)
        BCY_OP_WRITE: begin
          snoop_write(REG_ADDR_W'(addr), data);
          if (REG_ADDR_W'(addr) == REG_DMA_PUSH) begin
            hold_for_load_end(i, data);
          end
          reg_write(REG_ADDR_W'(addr), data);
          // The model's start frames hold only if the set-up starts the
          // sequencer in time
          if (!timed && REG_ADDR_W'(addr) == REG_CTRL && field(data, "BCY_CTRL_RUN") != 0 &&
              run_by >= 0 &&
              reset_count == epoch) begin
            check(longint'(tick) <= run_by, $sformatf(
                  "set-up wrote CTRL.RUN at tick %0d, after run_by %0d", tick, run_by));
          end
        end
        BCY_OP_READ: begin
          reg_expect(REG_ADDR_W'(addr), mask, data, $sformatf("script line %0d", i));
        end
        BCY_OP_POLL: begin
          longint unsigned limit;
          limit = cycles + POLL_LIMIT;
          forever begin
            reg_read(REG_ADDR_W'(addr), rdata);
            if ((rdata & mask) == (data & mask) || reset_count != epoch) begin
              break;
            end
            if (cycles > limit) begin
              fail($sformatf(
                   "script line %0d: 0x%04h still %s after %0d cycles",
                   i,
                   addr,
                   hex32(
                       rdata
                   ),
                   POLL_LIMIT
                   ));
              break;
            end
          end
        end
        BCY_OP_RANGE: begin
          reg_read(REG_ADDR_W'(addr), rdata);
          $display("script line %0d: 0x%04h reads %s, range %s to %s", i, addr, hex32(rdata),
                   hex32(data), hex32(32'(value)));
          check((rdata & mask) >= 32'(data) && (rdata & mask) <= 32'(value), $sformatf(
                "script line %0d: 0x%04h reads %s, expected %s to %s under mask %s",
                i,
                addr,
                hex32(
                    rdata
                ),
                hex32(
                    data
                ),
                hex32(
                    32'(value)
                ),
                hex32(
                    mask
                )
                ));
        end
        BCY_OP_LOAD_END: begin
          load_end_write(i, REG_ADDR_W'(addr), data, value, epoch);
        end
        BCY_OP_BEAT_AT: begin
          timed = 1'b1;
          beat_at(i, value, epoch);
        end
        BCY_OP_IDLE: begin
          repeat (int'(value)) @(posedge clk);
        end
        BCY_OP_POP_RESULTS: begin
          pop_results();
        end
        BCY_OP_WRITE_AT: begin
          timed = 1'b1;
          write_at(REG_ADDR_W'(addr), data, value, i, epoch);
        end
        BCY_OP_TIME: begin
          timed = 1'b1;
          check(longint'(tick) + 1 <= value, $sformatf(
                "script line %0d: set-up still running at tick %0d, due by %0d", i, tick, value));
          wait_cycle_of(value, epoch);
        end
        BCY_OP_READ_AT: begin
          timed = 1'b1;
          read_at(i, value, REG_ADDR_W'(addr), mask, epoch);
        end
        default: fail($sformatf("script line %0d: unknown operation %0d", i, kind));
      endcase
    end
  endtask

  // A read accepted in tick at, compared under mask with the value that
  // the model gives for that tick. Every bit of the mask must be one the
  // model knows there.
  task automatic read_at(input int line, input longint at, input logic [REG_ADDR_W-1:0] addr,
                         input logic [31:0] mask, input int unsigned epoch);
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          done;
    int          expected;
    int          known;
    longint      accepted;
    check(longint'(tick) + 1 <= at, $sformatf(
          "script line %0d: read due in tick %0d, still busy at tick %0d", line, at, tick));
    wait_cycle_of(at, epoch);
    u_axil.read(addr, data, resp, done, 1'b1);
    if (!done || reset_count != epoch) begin
      return;
    end
    accepted = read_accept_tick();
    check(resp == RESP_OKAY && accepted == at, $sformatf(
          "script line %0d: read 0x%04h accepted in tick %0d, due in %0d, answered %0d",
          line,
          addr,
          accepted,
          at,
          resp
          ));
    expected = bcy_model_reg_read(int'(addr), accepted, known);
    check((mask & ~32'(known)) == 0, $sformatf(
          "script line %0d: model knows bits %s of 0x%04h in tick %0d, asked for %s",
          line,
          hex32(
              32'(known)
          ),
          addr,
          accepted,
          hex32(
              mask
          )
          ));
    check((data & mask) == (32'(expected) & mask), $sformatf(
          "script line %0d: 0x%04h reads %s in tick %0d, model %s under mask %s",
          line,
          addr,
          hex32(
              data
          ),
          accepted,
          hex32(
              32'(expected)
          ),
          hex32(
              mask
          )
          ));
  endtask

  // Pop both queues dry
  // Results popped by the script stay in the list ahead of those popped
  // at the end
  task automatic pop_results();
    logic [31:0] data;
    for (int i = 0; i < 4096; i++) begin
      popped_result_t record;
      reg_read(REG_RESULT_POP, data);
      if (field(data, "BCY_RESULT_POP_VALID") == 0) begin
        break;
      end
      record.window = int'(field(data, "BCY_RESULT_POP_WINDOW"));
      record.result = int'(field(data, "BCY_RESULT_POP_RESULT"));
      if (u_cam.active && field(data, "BCY_RESULT_POP_SOURCE") != 0) begin
        record.channel = CAM_SOURCE + int'(field(data, "BCY_RESULT_POP_LANE"));
      end else begin
        record.channel = int'(field(data, "BCY_RESULT_POP_CHANNEL"));
        u_cover.sample_result(record.result);
      end
      popped_results.push_back(record);
    end
  endtask

  task automatic drain_queues();
    logic [31:0] data;
    popped_faults.delete();
    pop_results();
    for (int i = 0; i < 4096; i++) begin
      fault_rec_t record;
      reg_read(REG_FAULT_POP, data);
      if (field(data, "BCY_FAULT_POP_VALID") == 0) begin
        break;
      end
      record.code  = fault_e'(field(data, "BCY_FAULT_POP_CODE"));
      record.index = 8'(field(data, "BCY_FAULT_POP_INDEX"));
      record.frame = FRAME_TAG_W'(field(data, "BCY_FAULT_POP_FRAME"));
      popped_faults.push_back(record);
      u_cover.sample_fault(int'(record.code));
    end
  endtask

  task automatic end_of_case();
    logic [31:0] data;
    logic [31:0] fault_info;
    int          queued;
    int          dropped;
    bit          dma_faults;

    u_sb.disarm();
    reg_read(REG_FAULT_INFO, fault_info);
    drain_queues();

    u_sb.check_results(popped_results);
    u_cam.report();
    u_sb.check_faults(popped_faults);
    u_sb.check_ttl();
    u_sb.check_lanes();
    u_sb.check_latency();
    u_sb.report_frames();
    report_state_checks();
    if (line_check) begin
      report_line();
      u_board.report();
    end else begin
      $display("board: the case plans no filtered voltage, so no board sample compared");
    end

    reg_read(REG_STATUS, data);
    if (u_sb.withheld_seen) begin
      check(field(data, "BCY_STATUS_ABORT") != 0, "STATUS.ABORT clear after an underrun");
    end else begin
      check(int'(field(data, "BCY_STATUS_ABORT")) == bcy_model_aborted(), $sformatf(
            "STATUS.ABORT %0d, model %0d", field(data, "BCY_STATUS_ABORT"), bcy_model_aborted()));
      reg_expect(REG_CLAMP_COUNT, 32'hffff, 32'(bcy_model_clamp_count()), "CLAMP_COUNT");
      for (int i = 0; i < N_ELEC / 32; i++) begin
        reg_expect(REG_CLAMP_STICKY + REG_ADDR_W'(header("BCY_REG_CLAMP_STICKY_STRIDE") * i),
                   32'hffff_ffff, 32'(bcy_model_clamp_sticky(i)), $sformatf("CLAMP_STICKY %0d", i));
      end
      reg_expect(REG_LATE_COUNT, 32'hffff_ffff, 32'(bcy_model_late_count()), "LATE_COUNT");
      reg_expect(REG_LATE_START, 32'(header("BCY_LATE_START_COUNT_MASK")),
                 32'(bcy_model_late_start_count()) << header("BCY_LATE_START_COUNT_SHIFT"),
                 "LATE_START");
      for (int l = 0; l < N_LANES; l++) begin
        reg_expect(REG_LANE_STATE + REG_ADDR_W'(header("BCY_REG_LANE_STATE_STRIDE") * l), 32'hf,
                   32'(bcy_model_end_state(l)), $sformatf("LANE_STATE %0d", l));
      end
    end

    // Nothing pops before the end, so the queue holds the first faults and
    // counts the rest as dropped
    if (u_sb.withheld_seen) begin
      queued  = popped_faults.size();
      dropped = 0;
    end else begin
      queued  = bcy_model_fault_kept();
      dropped = bcy_model_fault_dropped() + clamp_refaults;
    end
    check(int'(field(fault_info, "BCY_FAULT_INFO_COUNT")) == queued &&
            int'(field(fault_info, "BCY_FAULT_INFO_DROPPED")) == dropped, $sformatf(
          "FAULT_INFO %s, expected %0d queued and %0d dropped", hex32(fault_info), queued, dropped
          ));
    reg_read(REG_FAULT_INFO, data);
    check(field(data, "BCY_FAULT_INFO_COUNT") == 0 &&
            field(data, "BCY_FAULT_INFO_DROPPED") == field(fault_info, "BCY_FAULT_INFO_DROPPED"),
          $sformatf(
          "FAULT_INFO %s after the queue was popped dry", hex32(data)));

    dma_faults = 1'b0;
    for (int i = 0; i < bcy_model_fault_count(); i++) begin
      int code;
      int index;
      int frame_lo;
      int frame_hi;
      void'(bcy_model_fault(i, code, index, frame_lo, frame_hi));
      if (code == int'(FLT_DMA_ERROR) || code == int'(FLT_DMA_REFUSED)) begin
        dma_faults = 1'b1;
        note($sformatf(
             "model fault %0d index %0d in frames %0d to %0d", code, index, frame_lo, frame_hi));
      end
    end
    if (!dma_faults) begin
      check(u_host.beats == dma_words_pushed, $sformatf(
            "DMA read %0d words, descriptors pushed %0d", u_host.beats, dma_words_pushed));
    end
    $display("dma: %0d bursts, %0d beats, at most %0d outstanding", u_host.bursts, u_host.beats,
             u_host.max_outstanding);

    foreach (dma_hold_addr[i]) begin
      check(dma_hold_seen[i] >= 0, $sformatf("load at 0x%016h never requested", dma_hold_addr[i]));
    end
    if (dma_hold_addr.size() > 0) begin
      $display("dma: %0d loads started in the tick their bank reference allows",
               dma_hold_addr.size());
    end
`ifndef TB_PORTS_ONLY
    if (cal_margin_seen >= 0) begin
      $display("cal margin: a calibration write at least %0d cycles after a read of its bank",
               cal_margin_seen);
    end
    if (cal_margin >= 0) begin
      check(cal_margin_seen >= cal_margin, $sformatf(
            "calibration written %0d cycles after a read of its bank, %0d at the least",
            cal_margin_seen, cal_margin));
    end
`endif
    if (dma_fast_addr >= 0) begin
      bit timed_start;
      timed_start = 1'b0;
      foreach (dma_hold_addr[i]) begin
        timed_start |= dma_hold_addr[i] == dma_fast_addr;
      end
      check(timed_start, $sformatf(
            "burst at 0x%016h answered at once is not a load with a start tick", dma_fast_addr));
      check(dma_fast_seen >= 0, $sformatf("first beat at 0x%016h never accepted", dma_fast_addr));
      $display("dma: first beat at 0x%016h accepted in tick %0d", dma_fast_addr, dma_fast_seen);
    end
    if (u_cam.active) begin
      check_camera_registers();
    end
    check_zone_counts(reset_count, "end of case");
    $write("zone counts: %0d reads, %0d in the tick a pulse is seen, %0d in the tick after, ",
           zone_reads, zone_at_seen, zone_after_seen);
    $display("%0d after a pulse that counts by its decision's cycle, %0d within a range",
             zone_by_decision, zone_ranged);
`ifndef TB_PORTS_ONLY
    report_zone_decisions();
`endif
  endtask

  // ==========================================================================
  // Camera registers
  // ==========================================================================

  // With cam_ion_tol, the ion of every lane with a stray offset must sit at
  // x + T + s within the tolerance of x, with T as read at the end. With
  // cam_ion_frame as well, the model's T of that frame must meet the first
  // tolerance; the per-frame code checks tie that T to the design's.
  task automatic check_ion(input int lane, input longint trim);
    longint offset;
    longint tolerance;
    longint frame;
    longint error;
    longint early;
    longint target;
    tolerance = bcy_model_param("cam_ion_tol");
    offset    = bcy_model_param($sformatf("cam_stray_%0d", lane));
    if (tolerance <= 0 || offset == -1) begin
      return;
    end
    error = trim + offset;
    $display("camera ion %0d: %.3e um from its planned position at the end, limit %.3e um",
             lane, real'(error) / 2.0 ** 48, real'(tolerance) / 2.0 ** 48);
    check(error <= tolerance && error >= -tolerance, $sformatf(
          "ion of lane %0d at %0d / 2^48 um from x, limit %0d", lane, error, tolerance));
    frame = bcy_model_param("cam_ion_frame");
    if (frame < 0) begin
      return;
    end
    tolerance = bcy_model_param("cam_ion_first_tol");
    void'(bcy_model_cam_trim(lane, int'(frame), early, target));
    error = early + offset;
    $display("camera ion %0d: %.3e um from its planned position in frame %0d, limit %.3e um",
             lane, real'(error) / 2.0 ** 48, frame, real'(tolerance) / 2.0 ** 48);
    check(error <= tolerance && error >= -tolerance, $sformatf(
          "ion of lane %0d at %0d / 2^48 um from x in frame %0d, limit %0d", lane, error, frame,
          tolerance));
  endtask

  // The model keeps trims up to its last frame, after which they hold
  function automatic int trim_frame(input longint at);
    return int'((at - 1) / 16) < bcy_model_frames() ? int'((at - 1) / 16) :
        bcy_model_frames() - 1;
  endfunction

  // CAM_COUNT, and every lane's trim and target as they show in the tick of
  // the read
  task automatic check_camera_registers();
    logic [31:0] low;
    logic [31:0] high;
    longint      at;
    longint      trim;
    longint      target;
    int          base;
    int          stride;

    reg_expect(REG_ADDR_W'(header("BCY_REG_CAM_COUNT")), 32'hffff_ffff,
               32'(bcy_model_cam_count()), "CAM_COUNT");
    base   = int'(header("BCY_REG_CAM_LANE_BASE"));
    stride = int'(header("BCY_REG_CAM_LANE_STRIDE"));
    for (int l = 0; l < N_LANES; l++) begin
      reg_read(REG_ADDR_W'(base + stride * l + int'(header("BCY_CAM_TRIM_LO_OFFSET"))), low);
      at = read_accept_tick();
      reg_read(REG_ADDR_W'(base + stride * l + int'(header("BCY_CAM_TRIM_HI_OFFSET"))), high);
      void'(bcy_model_cam_trim(l, trim_frame(at), trim, target));
      check({high, low} == 64'(trim), $sformatf(
            "CAM_TRIM %0d reads 0x%08h%08h, model 0x%016h", l, high, low, trim));
      check_ion(l, longint'({high, low}));
      reg_read(REG_ADDR_W'(base + stride * l + int'(header("BCY_CAM_TARGET_LO_OFFSET"))), low);
      at = read_accept_tick();
      reg_read(REG_ADDR_W'(base + stride * l + int'(header("BCY_CAM_TARGET_HI_OFFSET"))), high);
      void'(bcy_model_cam_trim(l, trim_frame(at), trim, target));
      check({high, low} == 64'(target), $sformatf(
            "CAM_TARGET %0d reads 0x%08h%08h, model 0x%016h", l, high, low, target));
    end
    $display("camera registers: CAM_COUNT, and CAM_TRIM and CAM_TARGET of %0d lanes compared",
             N_LANES);
  endtask

  // ==========================================================================
  // Photon counts
  // ==========================================================================

  // Spacing of the reads of every channel while a case with detector pulses
  // runs
  localparam longint ZONE_READ_STRIDE = 32 * 16;
  localparam longint ZONE_STRIDE_TIME = 256;
  localparam longint ZONE_AIM_SPACING = 8;
  localparam int unsigned ZONE_READ_GAP = 2;

  typedef struct {
    longint tick;
    int     channel;
    bit     counted;
  } zone_aim_t;

  function automatic logic [REG_ADDR_W-1:0] zone_count_addr(input int ch);
    return REG_ZONE_BASE + REG_ADDR_W'(header("BCY_REG_ZONE_STRIDE") * ch)
        + REG_ADDR_W'(header("BCY_ZONE_COUNT_OFFSET"));
  endfunction

  function automatic void clear_zone_counts();
    zone_reads       = 0;
    zone_ranged      = 0;
    zone_at_seen     = 0;
    zone_after_seen  = 0;
    zone_by_decision = 0;
    zone_settled.delete();
  endfunction

  // Tick of the cycle in which the last read address was accepted
  function automatic longint read_accept_tick();
    return longint'(u_axil.ar_cycle) - (longint'(cycles) - longint'(tick));
  endfunction

  // Tick of a window's decision on the probe, -1 while none is seen
  function automatic longint decision_tick(input int ch, input int window, input longint lo,
                                           input longint hi);
    foreach (u_sb.decisions[i]) begin
      if (u_sb.decisions[i].channel == ch && u_sb.decisions[i].window == (window & 'hff) &&
          u_sb.decisions[i].tick >= lo && u_sb.decisions[i].tick <= hi) begin
        return u_sb.decisions[i].tick;
      end
    end
    return -1;
  endfunction

  // Count of channel ch in a read accepted in tick at, as base up to
  // base + spread. A pulse of the interval in progress at an early decision
  // counts when it is seen before the decision's cycle, which only the probe
  // shows. A ports-only run leaves such a pulse open (listed in open) until
  // a read settles it, and every later read must agree.
  function automatic void zone_expect(input int ch, input longint at, output logic [31:0] base,
                                      output int unsigned spread, output bit decided,
                                      output int open[$]);
    base    = 32'(bcy_model_zone_count(ch, at));
    spread  = 0;
    decided = 1'b0;
    open.delete();
    for (int i = 0; i < bcy_model_zone_cond_count(); i++) begin
      int     channel;
      int     window;
      longint seen;
      longint post_lo;
      longint post_hi;
      longint posted;
      void'(bcy_model_zone_cond(i, channel, window, seen, post_lo, post_hi));
      if (channel != ch || seen >= at) begin
        continue;
      end
      decided = 1'b1;
`ifdef TB_PORTS_ONLY
      if (zone_settled.exists(i)) begin
        base += zone_settled[i];
      end else begin
        spread++;
        open.push_back(i);
      end
`else
      posted = decision_tick(ch, window, post_lo, post_hi);
      if (posted < 0 || seen < posted) begin
        base++;
      end
`endif
    end
  endfunction

  // Pulses seen in the interval in progress at an early decision, and how
  // many of them came before the decision's cycle and count
  function automatic void report_zone_decisions();
    int early;
    int total;
    total = bcy_model_zone_cond_count();
    early = 0;
    for (int i = 0; i < total; i++) begin
      int     channel;
      int     window;
      longint seen;
      longint post_lo;
      longint post_hi;
      longint posted;
      void'(bcy_model_zone_cond(i, channel, window, seen, post_lo, post_hi));
      posted = decision_tick(channel, window, post_lo, post_hi);
      early += int'(posted >= 0 && seen < posted);
      note($sformatf(
           "channel %0d window %0d: pulse seen at %0d, decision at %0d",
           channel,
           window,
           seen,
           posted
           ));
    end
    if (total > 0) begin
      $display(
          "zone counts: %0d pulses seen after an early decision's interval, %0d before its cycle",
          total, early);
    end
  endfunction

  // Read ZONE_COUNT of one channel and compare it with the model at the tick
  // in which the address was accepted. After an underrun the abort at the
  // third sample point after the withheld strobe stops every count.
  task automatic check_zone_count(input int ch, input int unsigned epoch, input string what,
                                  input bit immediate = 1'b0);
    logic        [31:0] data;
    logic        [31:0] base;
    logic        [ 1:0] resp;
    bit                 done;
    int unsigned        spread;
    bit                 decided;
    int                 open    [$];
    longint             at;
    longint             stop;
    u_axil.read(zone_count_addr(ch), data, resp, done, immediate);
    if (!done || reset_count != epoch) begin
      return;
    end
    at = read_accept_tick();
    check(resp == RESP_OKAY, $sformatf("%s: ZONE_COUNT %0d answered %0d", what, ch, resp));
    if (u_sb.withheld_seen) begin
      stop = 16 * (u_sb.withheld_frame + 3) + 2;
      if (at > stop) begin
        at = stop;
      end
    end
    zone_expect(ch, at, base, spread, decided, open);
    if (data == base || data == base + spread) begin
      foreach (open[i]) begin
        zone_settled[open[i]] = int'(data != base);
      end
    end
    zone_reads++;
    zone_ranged += longint'(spread > 0);
    zone_by_decision += longint'(decided);
    zone_at_seen += longint'(bcy_model_zone_count(ch, at + 1) != bcy_model_zone_count(ch, at));
    zone_after_seen += longint'(bcy_model_zone_count(ch, at) != bcy_model_zone_count(ch, at - 1));
    check(data - base <= spread, $sformatf(
          "%s: ZONE_COUNT %0d reads %0d accepted at tick %0d, model %0d to %0d",
          what,
          ch,
          data,
          at,
          base,
          base + spread
          ));
  endtask

  task automatic check_zone_counts(input int unsigned epoch, input string what);
    for (int ch = 0; ch < N_DET && reset_count == epoch; ch++) begin
      check_zone_count(ch, epoch, what);
    end
  endtask

  // While the case runs, read every channel at a stride of 32 frames, and
  // read a pulse's channel in the tick it is seen or the tick after. Pulses
  // that the model counts go first: a stride waits while one is due within
  // the time the stride takes, and other pulses that close are not read.
  // Two idle cycles after each read let the script's next read in first.
  task automatic watch_zone_counts(input int unsigned epoch);
    zone_aim_t pulses     [$];
    zone_aim_t aims       [$];
    longint    stride_at;
    longint    now;
    longint    aim_at;
    longint    counted_at;
    int        next_aim;

    for (int i = 0; i < bcy_model_pulse_count(); i++) begin
      int        channel;
      longint    rise_ps;
      longint    fall_ps;
      longint    seen;
      zone_aim_t aim;
      void'(bcy_model_pulse(i, channel, rise_ps, fall_ps));
      if (channel < N_DET) begin
        seen = rise_ps / longint'(CLK_PERIOD_PS) + 3;
        aim.tick = seen + longint'(rnd(2));
        aim.channel = channel;
        aim.counted = bcy_model_zone_count(channel, seen + 1) !=
            bcy_model_zone_count(channel, seen);
        pulses.push_back(aim);
      end
    end
    if (pulses.size() == 0) begin
      return;
    end
    pulses.sort() with (item.tick);
    foreach (pulses[i]) begin
      bit near;
      near = 1'b0;
      foreach (pulses[j]) begin
        if (pulses[j].counted && j != i && pulses[j].tick > pulses[i].tick - ZONE_AIM_SPACING &&
            pulses[j].tick < pulses[i].tick + ZONE_AIM_SPACING) begin
          near = 1'b1;
        end
      end
      if (pulses[i].counted || !near) begin
        aims.push_back(pulses[i]);
      end
    end

    stride_at = (run_by > 0 ? run_by : 0) + ZONE_READ_STRIDE;
    next_aim  = 0;
    while (reset_count == epoch) begin
      now = longint'(tick) + 1;
      while (next_aim < aims.size() && aims[next_aim].tick <= now) begin
        next_aim++;
      end
      aim_at     = next_aim < aims.size() ? aims[next_aim].tick : longint'(run_ticks);
      counted_at = longint'(run_ticks) + ZONE_STRIDE_TIME;
      for (int i = next_aim; i < aims.size(); i++) begin
        if (aims[i].counted) begin
          counted_at = aims[i].tick;
          break;
        end
      end

      if (stride_at <= aim_at &&
          counted_at >= (stride_at > now ? stride_at : now) + ZONE_STRIDE_TIME) begin
        if (stride_at >= longint'(run_ticks)) begin
          break;
        end
        wait_cycle_of(stride_at, epoch);
        for (int ch = 0; ch < N_DET && reset_count == epoch; ch++) begin
          check_zone_count(ch, epoch, "stride");
          repeat (ZONE_READ_GAP) @(posedge clk);
        end
        stride_at += ZONE_READ_STRIDE;
      end else begin
        if (aim_at >= longint'(run_ticks)) begin
          break;
        end
        wait_cycle_of(aim_at, epoch);
        check_zone_count(aims[next_aim].channel, epoch, "at a pulse", 1'b1);
        next_aim++;
      end
      repeat (ZONE_READ_GAP) @(posedge clk);
    end
  endtask

  // One run of the case from tick zero; returns early on a reset
  task automatic run_case(output bit completed);
    int unsigned epoch;
    epoch            = reset_count;
    completed        = 1'b0;
    case_running     = 1'b1;
    dma_words_pushed = 0;
    dma_hold_seen.delete();
    foreach (dma_hold_addr[i]) begin
      dma_hold_seen.push_back(-1);
    end
    dma_fast_seen = -1;
    cal_margin_seen = -1;
    foreach (cal_read_last[b]) begin
      cal_read_last[b] = -1;
    end
    popped_results.delete();
    u_host.restart();
    u_host.fast_addr = dma_fast_addr;
    u_sb.arm(1'b1);
    read_plan();
    load_pulses();
    u_det.start();
    u_cam.start();
    clamp_refaults = 0;
    clear_zone_counts();
    fork
      watch_clamp_clear(epoch);
      watch_zone_counts(epoch);
    join_none

    run_script(epoch);
    wait_cycle_of(run_ticks, epoch);
    u_cam.stop();
    if (reset_count == epoch) begin
      end_of_case();
      completed = 1'b1;
    end
    case_running = 1'b0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "tb_tests.svh"

  // ==========================================================================
  // Main
  // ==========================================================================

  task automatic finish_test();
    int unsigned worst_stall;

    if (test_done) begin
      return;
    end
    test_done   = 1'b1;
    worst_stall = 0;
    for (int t = 0; t < N_STREAMS; t++) begin
      if (windows_within[t] > 0) begin
        u_cover.hit(u_cover.HIT_STALL_WITHIN_SLACK);
      end
      if (windows_beyond[t] > 0) begin
        u_cover.hit(u_cover.HIT_STALL_BEYOND_SLACK);
      end
      if (stall_max[t] > worst_stall) begin
        worst_stall = stall_max[t];
      end
    end
    $display("dac: longest backpressure %0d cycles", worst_stall);
    u_cover.report();
    if (n_pass == 0 && n_fail == 0) begin
      fail("no check ran");
    end
    $display("run: %0d cycles", cycles);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail > 0) begin
      $fatal(1, "test failed");
    end
    $finish;
  endtask

  initial begin
    string       test_name;
    int unsigned seed;
    int unsigned reset_mid;
    longint      budget;
    bit          completed;
    int unsigned flag;

    counters_init();
    load_register_map();
    test_done       = 1'b0;
    case_running    = 1'b0;
    dac_mode        = 0;
    dac_stall_pct   = 30;
    overrun_frame   = -1;
    overrun_streams = '0;
    run_ticks       = 0;
    dma_addr_lo     = '0;
    dma_addr_hi     = '0;
    dma_length      = '0;
    dma_dest        = '0;
    dac_ready_tick  = -1;
    line_check      = 1'b0;
    run_by          = -1;
    dma_fast_addr   = -1;
    dma_fast_seen   = -1;
    cal_margin      = -1;
    cal_margin_seen = -1;
    cycle_budget    = 2_000_000;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom();
    end
    rng_seed(seed);
    if ($value$plusargs("verbose=%d", flag)) begin
      verbose = flag != 0;
    end
    void'($value$plusargs("max_fail=%d", max_fail));
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "case";
    end
    if (!$value$plusargs("reset_mid=%d", reset_mid)) begin
      reset_mid = 0;
    end
    void'($value$plusargs("dac_stress=%d", dac_mode));
    void'($value$plusargs("stall_pct=%d", dac_stall_pct));
    if ($value$plusargs("axi_fixed=%d", flag)) begin
      u_axil.random_timing = flag == 0;
    end
    void'($value$plusargs("lat_ttl=%d", u_sb.latency_ttl));
    void'($value$plusargs("lat_lane=%d", u_sb.latency_lane));

`ifdef TB_PORTS_ONLY
    $display("ports only: decisions, lane starts, positions and cover points are not checked");
    if (dac_mode == 2) begin
      fail("the underrun test reads the abort and bank probes, which a ports-only run lacks");
      finish_test();
    end
`endif
    if ($value$plusargs("case=%s", case_dir)) begin
      if (bcy_model_open(case_dir) != 0) begin
        fail($sformatf("model cannot open case %s: %s", case_dir, bcy_model_error()));
        finish_test();
      end
      bcy_model_summary();
      check(bcy_model_ambiguities() == 0, $sformatf(
            "model: %0d timing ambiguities that no read of the case closes",
            bcy_model_ambiguities()));
      run_ticks        = longint'(bcy_model_run_ticks());
      u_host.use_model = 1'b1;
      u_cam.configure();
      read_case_keys();
`ifdef TB_PORTS_ONLY
      if (line_check) begin
        fail("the line filter check takes its taps from the table write probe");
      end
`endif
      cycle_budget = (reset_mid != 0 ? 3 : 1) * run_ticks + 4 * POLL_LIMIT;
    end else if (test_name == "case") begin
      fail("no +case=DIR and no +test=NAME given");
      finish_test();
    end
    if ($value$plusargs("cycles=%d", budget)) begin
      cycle_budget = budget;
    end
    $display("test %s, seed %0d, dac_stress %0d, reset_mid %0d, budget %0d cycles", test_name,
             seed, dac_mode, reset_mid, cycle_budget);

    apply_reset(10 + rnd(8));

    case (test_name)
      "regs":      test_regs();
      "dma_error": test_dma_error();
      default: begin
        if (dac_mode == 2) begin
          test_underrun();
        end else if (reset_mid != 0) begin
          test_reset_mid();
        end else begin
          state_check = 1'b1;
          run_case(completed);
          check(completed, "case did not complete");
        end
      end
    endcase
    finish_test();
  end

  // ==========================================================================
  // Camera port
  // ==========================================================================

  // Placed last so that every process above keeps its random seed
  tb_cam u_cam (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_cam_clk  (cam_clk),
      .o_cam_rst_n(cam_rst_n),
      .o_cam_valid(cam_valid),
      .i_cam_ready(cam_ready),
      .o_cam_data (cam_data)
  );

endmodule
