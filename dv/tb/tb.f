--timescale 1ps/1ps
+incdir+dv/model
+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_axil_master.sv
dv/tb/tb_host_mem.sv
dv/tb/tb_dac_stream.sv
dv/tb/tb_det_driver.sv
dv/tb/tb_cam.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_board.sv
dv/tb/tb_cover.sv
dv/tb/tb.sv
dv/tb/tb_board.c
