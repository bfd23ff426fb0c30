# ============================================================================
# bcy_readout.sby : single counting of detector edges
# ============================================================================

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 100

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top bcy_readout_env rtl/bcy_pkg.sv rtl/bcy_readout_sprt.sv rtl/bcy_readout_chan.sv formal/bcy_readout_props.sv formal/bcy_readout_env.sv
hierarchy -top bcy_readout_env
flatten
cutpoint w:u_chan.due_r2 w:u_chan.gate_r w:u_chan.u_sprt.s1_base_r w:u_chan.u_sprt.s1_prod_lo_r w:u_chan.u_sprt.s1_prod_hi_r w:u_chan.u_sprt.s2_llr_r
opt_clean
prep -top bcy_readout_env

[files]
rtl/bcy_pkg.sv               rtl/bcy_pkg.sv
rtl/bcy_readout_sprt.sv      rtl/bcy_readout_sprt.sv
rtl/bcy_readout_chan.sv      rtl/bcy_readout_chan.sv
formal/bcy_readout_props.sv  formal/bcy_readout_props.sv
formal/bcy_readout_env.sv    formal/bcy_readout_env.sv
