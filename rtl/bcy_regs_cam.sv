// ============================================================================
// bcy_regs_cam.sv : camera correction registers
// ============================================================================

module bcy_regs_cam
  import bcy_pkg::*;
  import bcy_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access
    input  logic                  i_wr_valid,
    input  logic [REG_ADDR_W-1:0] i_wr_addr,
    input  logic [REG_DATA_W-1:0] i_wr_data,
    input  logic                  i_commit_copy,
    input  logic                  i_rd_valid,
    input  logic [REG_ADDR_W-1:0] i_rd_addr,
    output logic [REG_DATA_W-1:0] o_rd_data,
    output logic                  o_wr_hit,
    output logic                  o_rd_hit,

    // Active settings
    output logic [GAIN_W-1:0] o_gain,
    output pos_t              o_err_max,
    output pos_t              o_trim_max,
    output pos_t              o_trim_step,

    // Target writes
    output logic  o_target_wr_valid,
    output lane_t o_target_wr_lane,
    output pos_t  o_target_wr_value,

    // Trims and counts
    input pos_t [      N_LANES-1:0] i_trim,
    input pos_t [      N_LANES-1:0] i_target,
    input logic [EVENT_COUNT_W-1:0] i_stray_count,
    input logic [EVENT_COUNT_W-1:0] i_drop_count
);

  typedef logic [CAM_LIMIT_W-1:0] limit_t;

  localparam limit_t TRIM_STEP_MIN = limit_t'(1);

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic [REG_DATA_W-1:0] wr_value;

  assign wr_value = i_wr_data;

  function automatic logic is_lane_trim(logic [REG_ADDR_W-1:0] addr);
    return (addr >= REG_CAM_TRIM) && (addr < REG_CAM_TRIM_END);
  endfunction

  function automatic logic is_target_set(logic [REG_ADDR_W-1:0] addr);
    return (addr >= REG_CAM_TARGET_SET) && (addr < REG_CAM_TARGET_SET_END);
  endfunction

  function automatic logic is_cam(logic [REG_ADDR_W-1:0] addr);
    return is_reg(addr, REG_CAM_GAIN) || is_reg(addr, REG_CAM_ERR_MAX) ||
        is_reg(addr, REG_CAM_TRIM_MAX) || is_reg(addr, REG_CAM_TRIM_STEP) ||
        is_reg(addr, REG_CAM_COUNT) || is_lane_trim(addr) || is_target_set(addr);
  endfunction

  assign o_wr_hit = is_cam(i_wr_addr);

  // ==========================================================================
  // Shadowed settings
  // ==========================================================================

  logic   [GAIN_W-1:0] gain_sh_r;
  limit_t              err_max_sh_r;
  limit_t              trim_max_sh_r;
  limit_t              trim_step_sh_r;
  logic   [GAIN_W-1:0] gain_r;
  limit_t              err_max_r;
  limit_t              trim_max_r;
  limit_t              trim_step_r;

  // Out-of-range writes are stored at their limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_sh_r      <= '0;
      err_max_sh_r   <= '0;
      trim_max_sh_r  <= '0;
      trim_step_sh_r <= TRIM_STEP_MIN;
    end else if (i_wr_valid) begin
      if (is_reg(i_wr_addr, REG_CAM_GAIN)) begin
        if (wr_value[GAIN_W-1:0] > CAM_GAIN_ONE) begin
          gain_sh_r <= CAM_GAIN_ONE;
        end else begin
          gain_sh_r <= wr_value[GAIN_W-1:0];
        end
      end
      if (is_reg(i_wr_addr, REG_CAM_ERR_MAX)) begin
        err_max_sh_r <= wr_value;
      end
      if (is_reg(i_wr_addr, REG_CAM_TRIM_MAX)) begin
        if (wr_value > CAM_TRIM_MAX_CAP) begin
          trim_max_sh_r <= CAM_TRIM_MAX_CAP;
        end else begin
          trim_max_sh_r <= wr_value;
        end
      end
      if (is_reg(i_wr_addr, REG_CAM_TRIM_STEP)) begin
        if (wr_value == '0) begin
          trim_step_sh_r <= TRIM_STEP_MIN;
        end else begin
          trim_step_sh_r <= wr_value;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_r      <= '0;
      err_max_r   <= '0;
      trim_max_r  <= '0;
      trim_step_r <= TRIM_STEP_MIN;
    end else if (i_commit_copy) begin
      gain_r      <= gain_sh_r;
      err_max_r   <= err_max_sh_r;
      trim_max_r  <= trim_max_sh_r;
      trim_step_r <= trim_step_sh_r;
    end
  end

  assign o_gain      = gain_r;
  assign o_err_max   = pos_t'(err_max_r) << CAM_LIMIT_SHIFT;
  assign o_trim_max  = pos_t'(trim_max_r) << CAM_LIMIT_SHIFT;
  assign o_trim_step = pos_t'(trim_step_r) << CAM_LIMIT_SHIFT;

  // ==========================================================================
  // Target writes
  // ==========================================================================

  logic signed [REG_DATA_W-1:0] target_word;

  assign target_word       = signed'(wr_value);
  assign o_target_wr_valid = i_wr_valid && is_target_set(i_wr_addr);
  assign o_target_wr_lane  = i_wr_addr[WORD_LSB+:LANE_W];
  assign o_target_wr_value = pos_t'(target_word) <<< CAM_LIMIT_SHIFT;

  // ==========================================================================
  // Reads
  // ==========================================================================

  // A _LO read latches the upper half of the same value for its _HI read.
  // The lane is taken from the offset into the block, because the block's
  // base has bit 6 set.
  lane_t                                  rd_lane;
  logic  [           1:0]                 rd_word;
  logic  [   N_LANES-1:0][CAM_HALF_W-1:0] trim_hi_r;
  logic  [   N_LANES-1:0][CAM_HALF_W-1:0] target_hi_r;
  logic  [REG_DATA_W-1:0]                 rd_data_r;
  logic                                   rd_hit_r;

  assign rd_lane = lane_t'((i_rd_addr - REG_CAM_TRIM) >> CAM_LANE_LSB);
  assign rd_word = i_rd_addr[WORD_LSB+:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_hi_r   <= '0;
      target_hi_r <= '0;
    end else if (i_rd_valid && is_lane_trim(i_rd_addr)) begin
      if (rd_word == CAM_WORD_TRIM_LO) begin
        trim_hi_r[rd_lane] <= i_trim[rd_lane][63:CAM_HALF_W];
      end
      if (rd_word == CAM_WORD_TARGET_LO) begin
        target_hi_r[rd_lane] <= i_target[rd_lane][63:CAM_HALF_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_hit_r  <= is_cam(i_rd_addr);
      rd_data_r <= '0;
      if (is_reg(i_rd_addr, REG_CAM_GAIN)) begin
        rd_data_r <= REG_DATA_W'(gain_sh_r);
      end
      if (is_reg(i_rd_addr, REG_CAM_ERR_MAX)) begin
        rd_data_r <= err_max_sh_r;
      end
      if (is_reg(i_rd_addr, REG_CAM_TRIM_MAX)) begin
        rd_data_r <= trim_max_sh_r;
      end
      if (is_reg(i_rd_addr, REG_CAM_TRIM_STEP)) begin
        rd_data_r <= trim_step_sh_r;
      end
      if (is_reg(i_rd_addr, REG_CAM_COUNT)) begin
        rd_data_r <= {i_drop_count, i_stray_count};
      end
      if (is_lane_trim(i_rd_addr)) begin
        unique case (rd_word)
          CAM_WORD_TRIM_LO:   rd_data_r <= i_trim[rd_lane][CAM_HALF_W-1:0];
          CAM_WORD_TRIM_HI:   rd_data_r <= trim_hi_r[rd_lane];
          CAM_WORD_TARGET_LO: rd_data_r <= i_target[rd_lane][CAM_HALF_W-1:0];
          CAM_WORD_TARGET_HI: rd_data_r <= target_hi_r[rd_lane];
        endcase
      end
    end
  end

  assign o_rd_data = rd_data_r;
  assign o_rd_hit  = rd_hit_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // disable iff sees the reset released on its last edge, so checks that
  // span edges are also gated by the sampled i_rst_n

  property p_gain_at_most_one;
    @(posedge i_clk) disable iff (!i_rst_n) (gain_sh_r <= CAM_GAIN_ONE) && (gain_r <= CAM_GAIN_ONE);
  endproperty
  a_gain_at_most_one :
  assert property (p_gain_at_most_one);

  property p_trim_max_capped;
    @(posedge i_clk) disable iff (!i_rst_n)
      (trim_max_sh_r <= CAM_TRIM_MAX_CAP) && (trim_max_r <= CAM_TRIM_MAX_CAP);
  endproperty
  a_trim_max_capped :
  assert property (p_trim_max_capped);

  property p_trim_step_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n) (trim_step_sh_r != '0) && (trim_step_r != '0);
  endproperty
  a_trim_step_nonzero :
  assert property (p_trim_step_nonzero);

  property p_settings_on_copy;
    @(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_commit_copy |=> $stable(
        {gain_r, err_max_r, trim_max_r, trim_step_r}
    );
  endproperty
  a_settings_on_copy :
  assert property (p_settings_on_copy);
`endif

endmodule
