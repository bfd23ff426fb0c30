rtl/bcy_pkg.sv
rtl/bcy_tbl_stage.sv
rtl/bcy_ram_1rw.sv
rtl/bcy_traj_jump.sv
rtl/bcy_traj_plan.sv
rtl/bcy_traj_ahead.sv
rtl/bcy_traj_play.sv
rtl/bcy_traj_stage.sv
rtl/bcy_lane_fault.sv
rtl/bcy_traj_fault.sv
rtl/bcy_traj_lane.sv
rtl/bcy_traj.sv
rtl/sim/fakeram7_256x256.sv
dv/unit/traj/traj_ref.c
dv/unit/traj/tb_bcy_traj.sv
formal/bcy_traj_jump_props.sv
formal/bcy_traj_props.sv
