rtl/bcy_pkg.sv
rtl/bcy_ram_1rw.sv
rtl/bcy_ram_1r1w.sv
rtl/bcy_sync.sv
rtl/bcy_regs.sv
rtl/bcy_seq.sv
rtl/bcy_junction.sv
rtl/bcy_traj.sv
rtl/bcy_locate.sv
rtl/bcy_horner.sv
rtl/bcy_post.sv
rtl/bcy_dacout.sv
rtl/bcy_readout.sv
rtl/bcy_fb.sv
rtl/bcy_ttl.sv
rtl/bcy_top.sv
