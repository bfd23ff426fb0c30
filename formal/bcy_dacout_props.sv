// ============================================================================
// bcy_dacout_props.sv : every strobe applies codes of one frame
// ============================================================================

module bcy_dacout_props
  import bcy_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input frame_time_t                             i_time,
    input pslot_t      [  N_PIPES-1:0]             i_pslot,
    input logic        [N_STREAMS-1:0]             i_dac_valid,
    input logic        [N_STREAMS-1:0]             i_dac_ready,
    input logic        [N_STREAMS-1:0][      31:0] i_dac_data,
    input logic        [N_STREAMS-1:0][BEAT_W-1:0] i_dac_pair,
    input logic                                    i_dac_update
);

  // Slot s of frame F arrives at tick 16F + ARRIVE_TICK + s, and the strobe
  // of frame F is at tick 16F + STROBE_TICK
  localparam int unsigned ARRIVE_TICK = PH_FANOUT + HORNER_LAT + POST_LAT;
  localparam int unsigned STROBE_TICK = PH_FANOUT + STROBE_OFFSET;
  localparam int unsigned BEAT_ELEC = 2 * N_STREAMS;
  localparam int unsigned TICK_W = PHASE_W + 1;

  // ==========================================================================
  // Codes of the last two frames
  // ==========================================================================

  // Frames alternate between two copies by the low bit of the frame number
  code_t [        1:0][N_ELEC-1:0] frame_code_r;
  logic  [N_PIPES-1:0]             arrive_parity;

  always_comb begin
    for (int p = 0; p < N_PIPES; p++) begin
      logic [TICK_W-1:0] base;
      base = i_time.tick[TICK_W-1:0] - TICK_W'(ARRIVE_TICK) - TICK_W'(i_pslot[p].slot);
      arrive_parity[p] = base[PHASE_W];
    end
  end

  for (genvar e = 0; e < N_ELEC; e++) begin : g_frame_code
    for (genvar q = 0; q < 2; q++) begin : g_parity
      always_ff @(posedge i_clk) begin
        if (i_pslot[e%N_PIPES].valid && (i_pslot[e%N_PIPES].slot == SLOT_W'(e / N_PIPES))
            && (arrive_parity[e%N_PIPES] == 1'(q))) begin
          frame_code_r[q][e] <= i_pslot[e%N_PIPES].code;
        end
      end
    end
  end

  // ==========================================================================
  // Input registers of the DAC arrays
  // ==========================================================================

  logic [N_STREAMS-1:0][N_BEATS-1:0][31:0] dac_reg_r;
  logic [N_STREAMS-1:0]                    accept;

  assign accept = i_dac_valid & i_dac_ready;

  for (genvar t = 0; t < N_STREAMS; t++) begin : g_dac
    for (genvar b = 0; b < N_BEATS; b++) begin : g_pair
      always_ff @(posedge i_clk) begin
        if (accept[t] && (i_dac_pair[t] == BEAT_W'(b))) begin
          dac_reg_r[t][b] <= i_dac_data[t];
        end
      end
    end
  end

  // ==========================================================================
  // Strobe check
  // ==========================================================================

  logic [TICK_W-1:0] strobe_base;
  logic              strobe_parity;
  logic              mixed;

  assign strobe_base   = i_time.tick[TICK_W-1:0] - TICK_W'(STROBE_TICK);
  assign strobe_parity = strobe_base[PHASE_W];

  always_comb begin
    mixed = 1'b0;
    for (int t = 0; t < N_STREAMS; t++) begin
      for (int b = 0; b < N_BEATS; b++) begin
        if (dac_reg_r[t][b] != {frame_code_r[strobe_parity][BEAT_ELEC*b+N_STREAMS+t],
                                frame_code_r[strobe_parity][BEAT_ELEC*b+t]}) begin
          mixed = 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  a_strobe_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dac_update || !mixed);

  a_no_beat_at_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dac_update || (accept == '0));
`else
  a_strobe_one_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dac_update |-> !mixed);

  a_no_beat_at_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dac_update |-> accept == '0);
`endif

endmodule

bind bcy_dacout bcy_dacout_props u_dacout_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_time      (i_time),
    .i_pslot     (i_pslot),
    .i_dac_valid (o_dac_valid),
    .i_dac_ready (i_dac_ready),
    .i_dac_data  (o_dac_data),
    .i_dac_pair  (o_dac_pair),
    .i_dac_update(o_dac_update)
);
