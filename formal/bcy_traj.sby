# ============================================================================
# bcy_traj.sby : refill wait at the segment port
# ============================================================================

[tasks]
refill
cover
bmc

[options]
refill: mode prove
refill: depth 2
cover: mode cover
cover: depth 12
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top bcy_traj_env --blackboxed-module bcy_traj_lane --blackboxed-module bcy_ram_1rw --blackboxed-module bcy_traj_fault rtl/bcy_pkg.sv rtl/sim/fakeram7_256x256.sv rtl/bcy_ram_1rw.sv rtl/bcy_tbl_stage.sv rtl/bcy_lane_fault.sv rtl/bcy_traj_fault.sv rtl/bcy_traj_jump.sv rtl/bcy_traj_plan.sv rtl/bcy_traj_ahead.sv rtl/bcy_traj_play.sv rtl/bcy_traj_stage.sv rtl/bcy_traj_lane.sv rtl/bcy_traj.sv formal/bcy_traj_props.sv formal/bcy_traj_env.sv
hierarchy -top bcy_traj_env
cutpoint -blackbox
prep -flatten -top bcy_traj_env
refill: chformal -cover -remove
bmc: chformal -remove c:*h_*

[files]
rtl/bcy_pkg.sv                rtl/bcy_pkg.sv
rtl/sim/fakeram7_256x256.sv   rtl/sim/fakeram7_256x256.sv
rtl/bcy_ram_1rw.sv            rtl/bcy_ram_1rw.sv
rtl/bcy_tbl_stage.sv          rtl/bcy_tbl_stage.sv
rtl/bcy_lane_fault.sv         rtl/bcy_lane_fault.sv
rtl/bcy_traj_fault.sv         rtl/bcy_traj_fault.sv
rtl/bcy_traj_jump.sv          rtl/bcy_traj_jump.sv
rtl/bcy_traj_plan.sv          rtl/bcy_traj_plan.sv
rtl/bcy_traj_ahead.sv         rtl/bcy_traj_ahead.sv
rtl/bcy_traj_play.sv          rtl/bcy_traj_play.sv
rtl/bcy_traj_stage.sv         rtl/bcy_traj_stage.sv
rtl/bcy_traj_lane.sv          rtl/bcy_traj_lane.sv
rtl/bcy_traj.sv               rtl/bcy_traj.sv
formal/bcy_traj_props.sv      formal/bcy_traj_props.sv
formal/bcy_traj_env.sv        formal/bcy_traj_env.sv
