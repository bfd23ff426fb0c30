// ============================================================================
// bcy_cam_fifo_env.sv : camera FIFO on two free clocks
// ============================================================================

module bcy_cam_fifo_env #(
    parameter  int unsigned WIDTH   = 1,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_cam_clk,
    input logic             i_clk,
    input logic             i_cam_rst_n,
    input logic             i_rst_n,
    input logic             i_cam_valid,
    input logic [WIDTH-1:0] i_cam_data,
    input logic             i_rd_ready,
    input logic             i_watch
);

  // Every input is a register of its own domain, as the synchronous resets
  // and the stream ports are in the block. At power-up neither reset is
  // released before each clock has run three edges after the other clock
  // started, so that neither side reads the other's flags before they hold
  // reset values. After that either reset may begin at any step.
  localparam int unsigned SETTLE_EDGES = 3;

`ifdef BCY_CAM_FIFO_IDLE
  localparam logic [1:0] SETTLE_START = 2'(SETTLE_EDGES);
`else
  localparam logic [1:0] SETTLE_START = '0;
`endif

  logic       cam_started_r = 1'b0;
  logic       core_started_r = 1'b0;
  logic [1:0] cam_settle_r = SETTLE_START;
  logic [1:0] core_settle_r = SETTLE_START;
  logic       settled;

  // A reset may begin at any step, also during the other side's reset or
  // recovery, but not again during its own side's recovery
  logic       cam_recovering_r = 1'b0;
  logic       core_recovering_r = 1'b0;

  assign settled   = (cam_settle_r == 2'(SETTLE_EDGES)) && (core_settle_r == 2'(SETTLE_EDGES));

  logic             cam_rst_n_r;
  logic             cam_valid_r;
  logic [WIDTH-1:0] cam_data_r;
  logic             rst_n_r;
  logic             rd_ready_r;
  logic             cam_ready;

  // A record offered stays until it is taken or the camera side is reset
  always_ff @(posedge i_cam_clk) begin
    cam_started_r <= 1'b1;
    if (core_started_r && (cam_settle_r != 2'(SETTLE_EDGES))) begin
      cam_settle_r <= cam_settle_r + 1'b1;
    end
    cam_rst_n_r <= (i_cam_rst_n || (cam_rst_n_r && cam_recovering_r)) && settled;
    if (!cam_rst_n_r) begin
      cam_recovering_r <= 1'b1;
    end else if (u_fifo.cam_open) begin
      cam_recovering_r <= 1'b0;
    end
    if (!(cam_valid_r && !cam_ready) || !cam_rst_n_r) begin
      cam_valid_r <= i_cam_valid;
      cam_data_r  <= i_cam_data;
    end
  end

  always_ff @(posedge i_clk) begin
    core_started_r <= 1'b1;
    if (cam_started_r && (core_settle_r != 2'(SETTLE_EDGES))) begin
      core_settle_r <= core_settle_r + 1'b1;
    end
    rst_n_r    <= (i_rst_n || (rst_n_r && core_recovering_r)) && settled;
    if (!rst_n_r) begin
      core_recovering_r <= 1'b1;
    end else if (u_fifo.core_open) begin
      core_recovering_r <= 1'b0;
    end
    rd_ready_r <= i_rd_ready;
  end

  bcy_cam_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_cam_clk   (i_cam_clk),
      .i_cam_rst_n (cam_rst_n_r),
      .i_cam_valid (cam_valid_r),
      .o_cam_ready (cam_ready),
      .i_cam_data  (cam_data_r),
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .o_rd_valid  (),
      .i_rd_ready  (rd_ready_r),
      .o_rd_data   (),
      .o_drop_count()
  );

endmodule
