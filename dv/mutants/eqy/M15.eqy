# ============================================================================
# M15.eqy : DMA burst cap mutant against the original unit
# ============================================================================

# Run from the repository root. The gate is the original with the row's
# line changed, written under build/ and checked to differ before reading.

[gold]
read_slang -D SYNTHESIS --top bcy_regs_dma_rd rtl/bcy_pkg.sv rtl/bcy_tbl_stage.sv rtl/bcy_regs_dma_rd.sv
prep -top bcy_regs_dma_rd

[gate]
!mkdir -p build/survivors/eqy && sed "s/(remain_r < LEN_W'(MAX_BEATS))/(remain_r <= LEN_W'(MAX_BEATS))/" rtl/bcy_regs_dma_rd.sv > build/survivors/eqy/M15_bcy_regs_dma_rd.sv
!grep -q "if (remain_r <= LEN_W'(MAX_BEATS)) begin" build/survivors/eqy/M15_bcy_regs_dma_rd.sv
read_slang -D SYNTHESIS --top bcy_regs_dma_rd rtl/bcy_pkg.sv rtl/bcy_tbl_stage.sv build/survivors/eqy/M15_bcy_regs_dma_rd.sv
prep -top bcy_regs_dma_rd

# Not the sat strategy, which passes every partition that holds a flop
[strategy sby]
use sby
depth 10
