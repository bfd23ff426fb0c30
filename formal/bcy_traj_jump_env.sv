// ============================================================================
// bcy_traj_jump_env.sv : jump engine at reduced width
// ============================================================================

module bcy_traj_jump_env #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CHUNK_W = 4,
    parameter int unsigned COUNT_W = 7,
    parameter int unsigned LEMMA_FIRST = 0,
    parameter int unsigned LEMMA_LAST = 64,
    localparam int unsigned N_JOBS = 2
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [ N_JOBS-1:0]              i_start,
    input logic [ N_JOBS-1:0][  WIDTH-1:0] i_x,
    input logic [ N_JOBS-1:0][  WIDTH-1:0] i_d1_old,
    input logic [ N_JOBS-1:0][  WIDTH-1:0] i_d2_old,
    input logic [ N_JOBS-1:0][  WIDTH-1:0] i_d3_old,
    input logic [ N_JOBS-1:0][COUNT_W-1:0] i_steps_old,
    input logic [ N_JOBS-1:0][  WIDTH-1:0] i_d1,
    input logic [ N_JOBS-1:0][  WIDTH-1:0] i_d2,
    input logic [ N_JOBS-1:0][  WIDTH-1:0] i_d3,
    input logic [ N_JOBS-1:0][COUNT_W-1:0] i_steps,
    // free state of the formula lemma
    input logic [4*WIDTH-1:0]              i_lemma_state
);

  logic [N_JOBS-1:0] busy;

  bcy_traj_jump #(
      .WIDTH  (WIDTH),
      .COUNT_W(COUNT_W),
      .CHUNK_W(CHUNK_W)
  ) u_traj_jump (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_start),
      .i_x        (i_x),
      .i_d1_old   (i_d1_old),
      .i_d2_old   (i_d2_old),
      .i_d3_old   (i_d3_old),
      .i_steps_old(i_steps_old),
      .i_d1       (i_d1),
      .i_d2       (i_d2),
      .i_d3       (i_d3),
      .i_steps    (i_steps),
      .o_busy     (busy),
      .o_done     (),
      .o_x        (),
      .o_dx       (),
      .o_d1       (),
      .o_d2       (),
      .o_d3       ()
  );

  // ==========================================================================
  // Reset and request protocol
  // ==========================================================================

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Reset is applied once, at the start. A job is started only while its
  // slot is idle.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
      assume ((i_start & busy) == '0);
    end
  end

endmodule
