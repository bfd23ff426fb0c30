# ============================================================================
# bcy_csa_tree.sby : carry-save tree sum at several sizes
# ============================================================================

[tasks]
few
hist
mix

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
few:  read_slang -DFORMAL -G POINT_FIRST=0 -G POINT_LAST=6 --top bcy_csa_tree_env rtl/bcy_csa_tree.sv formal/bcy_csa_tree_props.sv formal/bcy_csa_tree_env.sv
hist: read_slang -DFORMAL -G POINT_FIRST=7 -G POINT_LAST=7 --top bcy_csa_tree_env rtl/bcy_csa_tree.sv formal/bcy_csa_tree_props.sv formal/bcy_csa_tree_env.sv
mix:  read_slang -DFORMAL -G POINT_FIRST=8 -G POINT_LAST=8 --top bcy_csa_tree_env rtl/bcy_csa_tree.sv formal/bcy_csa_tree_props.sv formal/bcy_csa_tree_env.sv
prep -flatten -top bcy_csa_tree_env

[files]
rtl/bcy_csa_tree.sv           rtl/bcy_csa_tree.sv
formal/bcy_csa_tree_props.sv  formal/bcy_csa_tree_props.sv
formal/bcy_csa_tree_env.sv    formal/bcy_csa_tree_env.sv
