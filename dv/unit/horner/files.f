+incdir+dv/model
rtl/bcy_pkg.sv
rtl/bcy_ram_1rw.sv
rtl/bcy_ram_1r1w.sv
rtl/bcy_sync.sv
rtl/bcy_horner_pipe.sv
rtl/bcy_horner.sv
rtl/sim/fakeram7_256x256.sv
dv/unit/horner/tb_bcy_horner.sv
