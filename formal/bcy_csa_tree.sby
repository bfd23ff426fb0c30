# ============================================================================
# bcy_csa_tree.sby : carry-save tree sum at several sizes
# ============================================================================

[tasks]
sum

[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top bcy_csa_tree_env rtl/bcy_csa_tree.sv formal/bcy_csa_tree_props.sv formal/bcy_csa_tree_env.sv
prep -flatten -top bcy_csa_tree_env

[files]
rtl/bcy_csa_tree.sv           rtl/bcy_csa_tree.sv
formal/bcy_csa_tree_props.sv  formal/bcy_csa_tree_props.sv
formal/bcy_csa_tree_env.sv    formal/bcy_csa_tree_env.sv
