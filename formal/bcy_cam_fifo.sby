# ============================================================================
# bcy_cam_fifo.sby : camera FIFO on two free clocks with resets
# ============================================================================

[tasks]
idle
reset
pdr

[options]
idle: mode bmc
idle: depth 19
reset: mode bmc
reset: depth 66
pdr: mode prove
multiclock on

[engines]
idle: abc bmc3
reset: abc bmc3
pdr: abc pdr

[script]
read_verilog -formal formal/bcy_global_step.v
idle: read_slang -DFORMAL -DBCY_CAM_FIFO_IDLE --top bcy_cam_fifo_env formal/bcy_sync_meta.sv rtl/bcy_ram_2c.sv rtl/bcy_cam_fifo.sv formal/bcy_cam_fifo_props.sv formal/bcy_cam_fifo_env.sv
pdr: read_slang -DFORMAL -DBCY_CAM_FIFO_IDLE --top bcy_cam_fifo_env formal/bcy_sync_meta.sv rtl/bcy_ram_2c.sv rtl/bcy_cam_fifo.sv formal/bcy_cam_fifo_props.sv formal/bcy_cam_fifo_env.sv
reset: read_slang -DFORMAL --top bcy_cam_fifo_env formal/bcy_sync_meta.sv rtl/bcy_ram_2c.sv rtl/bcy_cam_fifo.sv formal/bcy_cam_fifo_props.sv formal/bcy_cam_fifo_env.sv
prep -flatten -top bcy_cam_fifo_env

[files]
formal/bcy_global_step.v      formal/bcy_global_step.v
formal/bcy_sync_meta.sv       formal/bcy_sync_meta.sv
rtl/bcy_ram_2c.sv             rtl/bcy_ram_2c.sv
rtl/bcy_cam_fifo.sv           rtl/bcy_cam_fifo.sv
formal/bcy_cam_fifo_props.sv  formal/bcy_cam_fifo_props.sv
formal/bcy_cam_fifo_env.sv    formal/bcy_cam_fifo_env.sv
