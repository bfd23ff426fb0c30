# ============================================================================
# bcy_traj_jump.sby : jump of k against k fine steps
# ============================================================================

[tasks]
formula_a formula
formula_b formula
formula_c formula
formula_d formula
jump

[options]
mode bmc
formula: depth 1
jump: depth 17

[engines]
formula: smtbmc yices
jump: smtbmc bitwuzla

[script]
formula_a: read_slang -DFORMAL --top bcy_traj_jump_env -G WIDTH=16 -G CHUNK_W=8 -G LEMMA_FIRST=0 -G LEMMA_LAST=15 rtl/bcy_traj_jump.sv formal/bcy_traj_jump_props.sv formal/bcy_traj_jump_env.sv
formula_b: read_slang -DFORMAL --top bcy_traj_jump_env -G WIDTH=16 -G CHUNK_W=8 -G LEMMA_FIRST=16 -G LEMMA_LAST=31 rtl/bcy_traj_jump.sv formal/bcy_traj_jump_props.sv formal/bcy_traj_jump_env.sv
formula_c: read_slang -DFORMAL --top bcy_traj_jump_env -G WIDTH=16 -G CHUNK_W=8 -G LEMMA_FIRST=32 -G LEMMA_LAST=47 rtl/bcy_traj_jump.sv formal/bcy_traj_jump_props.sv formal/bcy_traj_jump_env.sv
formula_d: read_slang -DFORMAL --top bcy_traj_jump_env -G WIDTH=16 -G CHUNK_W=8 -G LEMMA_FIRST=48 -G LEMMA_LAST=64 rtl/bcy_traj_jump.sv formal/bcy_traj_jump_props.sv formal/bcy_traj_jump_env.sv
jump: read_slang -DFORMAL --top bcy_traj_jump_env -G WIDTH=4 -G CHUNK_W=2 rtl/bcy_traj_jump.sv formal/bcy_traj_jump_props.sv formal/bcy_traj_jump_env.sv
prep -flatten -top bcy_traj_jump_env
formula: chformal -remove c:*h_* c:*a_jump_* c:*a_done_*
jump: chformal -remove c:*a_formula_*

[files]
rtl/bcy_traj_jump.sv          rtl/bcy_traj_jump.sv
formal/bcy_traj_jump_props.sv formal/bcy_traj_jump_props.sv
formal/bcy_traj_jump_env.sv   formal/bcy_traj_jump_env.sv
