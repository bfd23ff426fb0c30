// ============================================================================
// tb_bcy_cam_fifo.sv : camera FIFO unit testbench
// ============================================================================

module tb_bcy_cam_fifo;

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned WIDTH = 64;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CORE_PERIOD = 1739;
  localparam int unsigned RECORDS_PER_RUN = 600;
  localparam int unsigned RESETS_PER_RUN = 6;
  localparam int unsigned RECOVERY_TIMEOUT = 400;

  // Camera clocks of 250 MHz and 700 MHz against the 575 MHz core clock
  localparam int unsigned CAM_PERIODS[2] = '{4000, 1429};

  // ==========================================================================
  // Clocks and device
  // ==========================================================================

  logic                      cam_clk = 1'b0;
  logic                      clk = 1'b0;
  int unsigned               cam_period = CAM_PERIODS[0];
  logic                      cam_rst_n;
  logic                      rst_n;
  logic                      cam_valid;
  logic                      cam_ready;
  logic        [  WIDTH-1:0] cam_data;
  logic                      rd_valid;
  logic                      rd_ready;
  logic        [  WIDTH-1:0] rd_data;
  logic        [COUNT_W-1:0] drop_count;

  always #(CORE_PERIOD / 2) clk = !clk;

  initial begin
    #($urandom_range(cam_period - 1));
    forever begin
      #(cam_period / 2) cam_clk = !cam_clk;
    end
  end

  bcy_cam_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_cam_clk   (cam_clk),
      .i_cam_rst_n (cam_rst_n),
      .i_cam_valid (cam_valid),
      .o_cam_ready (cam_ready),
      .i_cam_data  (cam_data),
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .o_rd_valid  (rd_valid),
      .i_rd_ready  (rd_ready),
      .o_rd_data   (rd_data),
      .o_drop_count(drop_count)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // Records carry their own number. Reads must come in rising order, and
  // a gap is allowed only across a reset, where it must match the counted
  // drops when the core side was not reset.
  longint unsigned next_number = 0;
  longint unsigned last_read = '1;
  longint unsigned delivered = 0;
  longint unsigned counted = 0;
  longint unsigned gap_allowed = 0;
  logic            core_reset_seen = 1'b0;

  // The ports are sampled at the falling edge, where every output of the
  // device is settled for the coming rising edge
  always @(negedge clk) begin
    if (rst_n && (drop_count != '0)) begin
      counted += drop_count;
      gap_allowed += drop_count;
    end
    if (rst_n && rd_valid && rd_ready) begin
      delivered++;
      if (last_read != '1) begin
        check(rd_data > last_read, $sformatf("record %0d read after %0d", rd_data, last_read));
        if (!core_reset_seen) begin
          check(rd_data - last_read - 1 == gap_allowed, $sformatf(
                "record %0d after %0d with %0d counted drops", rd_data, last_read, gap_allowed));
        end
      end
      last_read       = rd_data;
      gap_allowed     = 0;
      core_reset_seen = 1'b0;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned valid_percent = 70;
  int unsigned ready_percent = 80;

  logic cam_taken;

  always @(negedge cam_clk) begin
    cam_taken = cam_rst_n && cam_valid && cam_ready;
  end

  always @(posedge cam_clk) begin
    if (!cam_rst_n) begin
      cam_valid <= 1'b0;
    end else if (!cam_valid || cam_taken) begin
      if (cam_taken) begin
        next_number = next_number + 1;
      end
      cam_valid <= ($urandom_range(99) < valid_percent);
      cam_data  <= next_number;
    end
  end

  always @(posedge clk) begin
    rd_ready <= ($urandom_range(99) < ready_percent);
  end

  task automatic wait_records(input int unsigned count);
    longint unsigned target;
    int unsigned     waited;
    target = delivered + count;
    waited = 0;
    while (delivered < target && waited < RECOVERY_TIMEOUT * count) begin
      @(posedge clk);
      waited++;
    end
    check(delivered >= target, $sformatf("only %0d of %0d records delivered", delivered, target));
  endtask

  // A reset starts only once the last one has fully recovered, which is
  // the case the hand-off is proved for
  task automatic cam_reset(input int unsigned cycles);
    @(posedge cam_clk);
    cam_rst_n <= 1'b0;
    repeat (cycles) @(posedge cam_clk);
    cam_rst_n <= 1'b1;
  endtask

  task automatic core_reset(input int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n           <= 1'b1;
    core_reset_seen <= 1'b1;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    cam_rst_n = 1'b0;
    rst_n     = 1'b0;
    cam_valid = 1'b0;
    cam_data  = '0;
    rd_ready  = 1'b0;

    foreach (CAM_PERIODS[p]) begin
      cam_period = CAM_PERIODS[p];
      cam_rst_n <= 1'b0;
      rst_n     <= 1'b0;
      repeat (8) @(posedge cam_clk);
      repeat (8) @(posedge clk);
      fork
        cam_rst_n <= 1'b1;
        rst_n     <= 1'b1;
      join
      core_reset_seen = 1'b1;

      for (int r = 0; r < RESETS_PER_RUN; r++) begin
        valid_percent = $urandom_range(100, 20);
        ready_percent = $urandom_range(100, 20);
        wait_records(RECORDS_PER_RUN / RESETS_PER_RUN);
        case (r % 3)
          0: cam_reset($urandom_range(6, 1));
          1: core_reset($urandom_range(6, 1));
          default: begin
            fork
              cam_reset($urandom_range(4, 1));
              core_reset($urandom_range(4, 1));
            join
          end
        endcase
      end
      wait_records(RECORDS_PER_RUN / RESETS_PER_RUN);
      $display("tb_bcy_cam_fifo: camera period %0d ps, %0d records read, %0d counted drops",
               cam_period, delivered, counted);
    end

    $display("tb_bcy_cam_fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_bcy_cam_fifo: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
