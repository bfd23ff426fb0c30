# ============================================================================
# M16.eqy : readout fault loop bound mutant against the original unit
# ============================================================================

# Run from the repository root. The gate is the original with the row's
# line changed, written under build/ and checked to differ before reading.
# The 32 channels are the same file in both and are taken as black boxes.

[gold]
read_slang -D SYNTHESIS --blackboxed-module bcy_readout_chan --top bcy_readout rtl/bcy_pkg.sv rtl/bcy_sync.sv rtl/bcy_readout_sprt.sv rtl/bcy_readout_chan.sv rtl/bcy_readout.sv
prep -top bcy_readout

[gate]
!mkdir -p build/survivors/eqy && sed "s/for (int ch = 0; ch < N_DET; ch++) begin/for (int ch = 0; ch <= N_DET; ch++) begin/" rtl/bcy_readout.sv > build/survivors/eqy/M16_bcy_readout.sv
!grep -q "for (int ch = 0; ch <= N_DET; ch++) begin" build/survivors/eqy/M16_bcy_readout.sv
read_slang -D SYNTHESIS --blackboxed-module bcy_readout_chan --top bcy_readout rtl/bcy_pkg.sv rtl/bcy_sync.sv rtl/bcy_readout_sprt.sv rtl/bcy_readout_chan.sv build/survivors/eqy/M16_bcy_readout.sv
prep -top bcy_readout

# Not the sat strategy, which passes every partition that holds a flop
[strategy sby]
use sby
depth 10
