rtl/bcy_sync.sv
rtl/bcy_ram_2c.sv
rtl/bcy_cam_fifo.sv
formal/bcy_cam_fifo_props.sv
dv/unit/cam_fifo/tb_bcy_cam_fifo.sv
