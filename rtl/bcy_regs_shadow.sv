// ============================================================================
// bcy_regs_shadow.sv : shadowed zone, TTL and abort-enable registers
// ============================================================================

module bcy_regs_shadow
  import bcy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sample,
    input logic i_pre_sample,

    // Register access
    input  logic                  i_wr_valid,
    input  logic [REG_ADDR_W-1:0] i_wr_addr,
    input  logic [          31:0] i_wr_data,
    input  logic                  i_commit,
    output logic                  o_commit_pending,
    output logic                  o_commit_copy,
    input  logic                  i_rd_valid,
    input  logic [REG_ADDR_W-1:0] i_rd_addr,
    output logic [          31:0] o_rd_data,
    output logic                  o_wr_hit,
    output logic                  o_rd_hit,

    // Active copies
    output zone_cfg_t [N_DET-1:0] o_zone_cfg,
    output ttl_cfg_t  [N_TTL-1:0] o_ttl_cfg,
    output logic      [     31:0] o_abort_enable
);

  localparam int unsigned WORD_LSB = 2;

  // Zone register words, 64 bytes per channel
  localparam int unsigned FLD_W = 4;
  localparam int unsigned ZONE_LANE = 0;
  localparam int unsigned ZONE_XLO_LO = 1;
  localparam int unsigned ZONE_XLO_HI = 2;
  localparam int unsigned ZONE_XHI_LO = 3;
  localparam int unsigned ZONE_XHI_HI = 4;
  localparam int unsigned ZONE_VMAX_LO = 5;
  localparam int unsigned ZONE_VMAX_HI = 6;
  localparam int unsigned ZONE_W1 = 7;
  localparam int unsigned ZONE_W0 = 8;
  localparam int unsigned ZONE_THR_BRIGHT = 9;
  localparam int unsigned ZONE_THR_DARK = 10;
  localparam int unsigned ZONE_GATE_DELAY = 11;
  localparam int unsigned ZONE_FIELDS = 12;

  // Channel fields of the zone and TTL windows
  localparam int unsigned ZONE_CH_LSB = 6;
  localparam int unsigned ZONE_SPAN_LSB = ZONE_CH_LSB + DET_W;
  localparam int unsigned TTL_CH_LSB = 3;
  localparam int unsigned TTL_SPAN_LSB = TTL_CH_LSB + TTL_W;
  localparam int unsigned TTL_SAFE_BIT = 2;

  // ==========================================================================
  // Decode
  // ==========================================================================

  // Each decoder looks at part of the address only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_zone(logic [REG_ADDR_W-1:0] addr);
    return (addr[REG_ADDR_W-1:ZONE_SPAN_LSB] == REG_ZONE_BASE[REG_ADDR_W-1:ZONE_SPAN_LSB]) &&
           (addr[ZONE_CH_LSB-1:WORD_LSB] < FLD_W'(ZONE_FIELDS));
  endfunction

  function automatic logic is_ttl(logic [REG_ADDR_W-1:0] addr);
    return addr[REG_ADDR_W-1:TTL_SPAN_LSB] == REG_TTL_BASE[REG_ADDR_W-1:TTL_SPAN_LSB];
  endfunction

  function automatic logic is_abort_enable(logic [REG_ADDR_W-1:0] addr);
    return addr[REG_ADDR_W-1:WORD_LSB] == REG_ABORT_ENABLE[REG_ADDR_W-1:WORD_LSB];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Zone register views
  // ==========================================================================

  function automatic logic [31:0] zone_word(zone_cfg_t zone, logic [FLD_W-1:0] field);
    logic [31:0] word;
    unique case (field)
      FLD_W'(ZONE_LANE):       word = 32'(zone.lane);
      FLD_W'(ZONE_XLO_LO):     word = zone.x_lo[31:0];
      FLD_W'(ZONE_XLO_HI):     word = zone.x_lo[63:32];
      FLD_W'(ZONE_XHI_LO):     word = zone.x_hi[31:0];
      FLD_W'(ZONE_XHI_HI):     word = zone.x_hi[63:32];
      FLD_W'(ZONE_VMAX_LO):    word = zone.v_max[31:0];
      FLD_W'(ZONE_VMAX_HI):    word = zone.v_max[63:32];
      FLD_W'(ZONE_W1):         word = 32'(zone.w1);
      FLD_W'(ZONE_W0):         word = 32'(zone.w0);
      FLD_W'(ZONE_THR_BRIGHT): word = {8'd0, zone.thr_bright};
      FLD_W'(ZONE_THR_DARK):   word = {8'd0, zone.thr_dark};
      FLD_W'(ZONE_GATE_DELAY): word = 32'(zone.gate_delay);
      default:                 word = '0;
    endcase
    return word;
  endfunction

  function automatic zone_cfg_t zone_write(zone_cfg_t zone, logic [FLD_W-1:0] field,
                                           logic [31:0] data);
    zone_cfg_t next;
    next = zone;
    unique case (field)
      FLD_W'(ZONE_LANE):       next.lane = data[LANE_W-1:0];
      FLD_W'(ZONE_XLO_LO):     next.x_lo[31:0] = data;
      FLD_W'(ZONE_XLO_HI):     next.x_lo[63:32] = data;
      FLD_W'(ZONE_XHI_LO):     next.x_hi[31:0] = data;
      FLD_W'(ZONE_XHI_HI):     next.x_hi[63:32] = data;
      FLD_W'(ZONE_VMAX_LO):    next.v_max[31:0] = data;
      FLD_W'(ZONE_VMAX_HI):    next.v_max[63:32] = data;
      FLD_W'(ZONE_W1):         next.w1 = data[WEIGHT_W-1:0];
      FLD_W'(ZONE_W0):         next.w0 = data[WEIGHT_W-1:0];
      FLD_W'(ZONE_THR_BRIGHT): next.thr_bright = data[LLR_W-1:0];
      FLD_W'(ZONE_THR_DARK):   next.thr_dark = data[LLR_W-1:0];
      FLD_W'(ZONE_GATE_DELAY): next.gate_delay = data[GATE_DELAY_W-1:0];
      default:                 next = zone;
    endcase
    return next;
  endfunction

  // ==========================================================================
  // Shadows
  // ==========================================================================

  zone_cfg_t [N_DET-1:0] zone_sh_r;
  ttl_cfg_t  [N_TTL-1:0] ttl_sh_r;
  logic      [     31:0] abort_enable_sh_r;
  logic                  wr_zone;
  logic                  wr_ttl;
  logic      [DET_W-1:0] wr_zone_ch;
  logic      [FLD_W-1:0] wr_zone_fld;
  logic      [TTL_W-1:0] wr_ttl_ch;

  assign wr_zone     = i_wr_valid && is_zone(i_wr_addr);
  assign wr_ttl      = i_wr_valid && is_ttl(i_wr_addr);
  assign wr_zone_ch  = i_wr_addr[ZONE_SPAN_LSB-1:ZONE_CH_LSB];
  assign wr_zone_fld = i_wr_addr[ZONE_CH_LSB-1:WORD_LSB];
  assign wr_ttl_ch   = i_wr_addr[TTL_SPAN_LSB-1:TTL_CH_LSB];
  assign o_wr_hit    = is_zone(i_wr_addr) || is_ttl(i_wr_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < N_DET; ch++) begin
        zone_sh_r[ch] <= '0;
      end
      ttl_sh_r          <= '0;
      abort_enable_sh_r <= '0;
    end else begin
      for (int ch = 0; ch < N_DET; ch++) begin
        if (wr_zone && (wr_zone_ch == DET_W'(ch))) begin
          zone_sh_r[ch] <= zone_write(zone_sh_r[ch], wr_zone_fld, i_wr_data);
        end
      end
      for (int ch = 0; ch < N_TTL; ch++) begin
        if (wr_ttl && (wr_ttl_ch == TTL_W'(ch))) begin
          if (i_wr_addr[TTL_SAFE_BIT]) begin
            ttl_sh_r[ch].safe_level <= i_wr_data[0];
          end else begin
            ttl_sh_r[ch].delay <= i_wr_data[TTL_DELAY_W-1:0];
          end
        end
      end
      if (i_wr_valid && is_abort_enable(i_wr_addr)) begin
        abort_enable_sh_r <= i_wr_data;
      end
    end
  end

  // ==========================================================================
  // Commit
  // ==========================================================================

  // The copy takes the shadows as they were before the cycle's write, so a
  // write landing in the copy cycle waits for the next commit. The copy
  // strobe is registered in the cycle before the sample point because it
  // enables every active register.
  logic                  commit_pending_r;
  logic                  commit_copy_r;
  zone_cfg_t [N_DET-1:0] zone_r;
  ttl_cfg_t  [N_TTL-1:0] ttl_r;
  logic      [     31:0] abort_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_pending_r <= 1'b0;
      commit_copy_r    <= 1'b0;
    end else begin
      commit_copy_r <= (commit_pending_r || i_commit) && i_pre_sample;
      if (i_commit) begin
        commit_pending_r <= 1'b1;
      end else if (commit_copy_r) begin
        commit_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < N_DET; ch++) begin
        zone_r[ch] <= '0;
      end
      ttl_r          <= '0;
      abort_enable_r <= '0;
    end else if (commit_copy_r) begin
      zone_r         <= zone_sh_r;
      ttl_r          <= ttl_sh_r;
      abort_enable_r <= abort_enable_sh_r;
    end
  end

  assign o_commit_pending = commit_pending_r;
  assign o_commit_copy    = commit_copy_r;
  assign o_zone_cfg       = zone_r;
  assign o_ttl_cfg        = ttl_r;
  assign o_abort_enable   = abort_enable_r;

  // ==========================================================================
  // Reads
  // ==========================================================================

  // Shadow reads, registered after the wide selects
  logic [     31:0] rd_data_r;
  logic             rd_hit_r;
  logic [DET_W-1:0] rd_zone_ch;
  logic [FLD_W-1:0] rd_zone_fld;
  logic [TTL_W-1:0] rd_ttl_ch;

  assign rd_zone_ch  = i_rd_addr[ZONE_SPAN_LSB-1:ZONE_CH_LSB];
  assign rd_zone_fld = i_rd_addr[ZONE_CH_LSB-1:WORD_LSB];
  assign rd_ttl_ch   = i_rd_addr[TTL_SPAN_LSB-1:TTL_CH_LSB];

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_hit_r <= is_zone(i_rd_addr) || is_ttl(i_rd_addr);
      if (is_zone(i_rd_addr)) begin
        rd_data_r <= zone_word(zone_sh_r[rd_zone_ch], rd_zone_fld);
      end else if (is_ttl(i_rd_addr) && i_rd_addr[TTL_SAFE_BIT]) begin
        rd_data_r <= 32'(ttl_sh_r[rd_ttl_ch].safe_level);
      end else if (is_ttl(i_rd_addr)) begin
        rd_data_r <= 32'(ttl_sh_r[rd_ttl_ch].delay);
      end else if (is_abort_enable(i_rd_addr)) begin
        rd_data_r <= abort_enable_sh_r;
      end else begin
        rd_data_r <= '0;
      end
    end
  end

  assign o_rd_data = rd_data_r;
  assign o_rd_hit  = rd_hit_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_copy_on_sample;
    @(posedge i_clk) i_rst_n && commit_copy_r |-> i_sample;
  endproperty
  a_copy_on_sample :
  assert property (p_copy_on_sample);

  property p_copy_only_when_committed;
    @(posedge i_clk) i_rst_n && !commit_copy_r |=> $stable(
        zone_r
    ) && $stable(
        ttl_r
    ) && $stable(
        abort_enable_r
    );
  endproperty
  a_copy_only_when_committed :
  assert property (p_copy_only_when_committed);

  property p_pending_until_copy;
    @(posedge i_clk) i_rst_n && commit_pending_r && !commit_copy_r |=> commit_pending_r;
  endproperty
  a_pending_until_copy :
  assert property (p_pending_until_copy);

  property p_copy_when_pending;
    @(posedge i_clk) i_rst_n && commit_pending_r && i_sample |-> commit_copy_r;
  endproperty
  a_copy_when_pending :
  assert property (p_copy_when_pending);
`endif

endmodule
