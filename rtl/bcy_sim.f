-f rtl/bcy.f
rtl/sim/fakeram7_256x256.sv
