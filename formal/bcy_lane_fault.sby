# ============================================================================
# bcy_lane_fault.sby : trajectory fault picker under free posts
# ============================================================================

[tasks]
prove

[options]
prove: mode bmc
prove: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top bcy_lane_fault_env rtl/bcy_pkg.sv rtl/bcy_lane_fault.sv formal/bcy_lane_fault_props.sv formal/bcy_lane_fault_env.sv
prep -flatten -top bcy_lane_fault_env

[files]
rtl/bcy_pkg.sv                  rtl/bcy_pkg.sv
rtl/bcy_lane_fault.sv           rtl/bcy_lane_fault.sv
formal/bcy_lane_fault_props.sv  formal/bcy_lane_fault_props.sv
formal/bcy_lane_fault_env.sv    formal/bcy_lane_fault_env.sv
