# ============================================================================
# bcy_ttl.sby : TTL event issue order
# ============================================================================

[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DBCY_TTL_WATCH=5 --top bcy_ttl_env rtl/bcy_pkg.sv rtl/bcy_ram_1r1w.sv rtl/bcy_fifo.sv rtl/bcy_ttl.sv formal/bcy_ttl_props.sv formal/bcy_ttl_env.sv
prep -flatten -top bcy_ttl_env

[files]
rtl/bcy_pkg.sv              rtl/bcy_pkg.sv
rtl/bcy_ram_1r1w.sv         rtl/bcy_ram_1r1w.sv
rtl/bcy_fifo.sv             rtl/bcy_fifo.sv
rtl/bcy_ttl.sv              rtl/bcy_ttl.sv
formal/bcy_ttl_props.sv     formal/bcy_ttl_props.sv
formal/bcy_ttl_env.sv       formal/bcy_ttl_env.sv
