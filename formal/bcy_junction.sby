# ============================================================================
# bcy_junction.sby : lane ownership, age order and progress
# ============================================================================

[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
bmc: mode bmc
bmc: depth 40

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --unroll-limit=100000 --top bcy_junction_env rtl/bcy_pkg.sv rtl/bcy_junction_pkg.sv rtl/bcy_junction_arbiter.sv rtl/bcy_junction_owner.sv formal/bcy_junction_props.sv formal/bcy_junction_env.sv
prep -flatten -top bcy_junction_env

[files]
rtl/bcy_pkg.sv                  rtl/bcy_pkg.sv
rtl/bcy_junction_pkg.sv         rtl/bcy_junction_pkg.sv
rtl/bcy_junction_arbiter.sv     rtl/bcy_junction_arbiter.sv
rtl/bcy_junction_owner.sv       rtl/bcy_junction_owner.sv
formal/bcy_junction_props.sv    formal/bcy_junction_props.sv
formal/bcy_junction_env.sv      formal/bcy_junction_env.sv
