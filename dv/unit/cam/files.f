rtl/bcy_pkg.sv
rtl/bcy_sync.sv
rtl/bcy_ram_2c.sv
rtl/bcy_cam_fifo.sv
rtl/bcy_cam_calc.sv
rtl/bcy_cam_lane.sv
rtl/bcy_cam.sv
dv/unit/cam/cam_ref.c
dv/unit/cam/tb_bcy_cam.sv
