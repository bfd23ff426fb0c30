+incdir+dv/model
rtl/bcy_pkg.sv
rtl/bcy_ram_1rw.sv
rtl/bcy_ram_1r1w.sv
rtl/bcy_sync.sv
rtl/bcy_lane_fault.sv
rtl/bcy_locate_lane.sv
rtl/bcy_locate.sv
rtl/sim/fakeram7_256x256.sv
dv/unit/locate/tb_bcy_locate.sv
