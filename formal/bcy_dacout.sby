# ============================================================================
# bcy_dacout.sby : DAC frame rule at two streams of two beats
# ============================================================================

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 80

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top bcy_dacout_env rtl/bcy_pkg.sv rtl/bcy_dacout.sv formal/bcy_dacout_props.sv formal/bcy_dacout_env.sv
prep -flatten -top bcy_dacout_env

[files]
rtl/bcy_pkg.sv              rtl/bcy_pkg.sv
rtl/bcy_dacout.sv           rtl/bcy_dacout.sv
formal/bcy_dacout_props.sv  formal/bcy_dacout_props.sv
formal/bcy_dacout_env.sv    formal/bcy_dacout_env.sv
