rtl/bcy_pkg.sv
rtl/bcy_ram_1r1w.sv
rtl/bcy_csa_tree.sv
rtl/bcy_post_nbr.sv
rtl/bcy_post_calc.sv
rtl/bcy_post_mix_sum.sv
rtl/bcy_post_mix.sv
rtl/bcy_post_hist.sv
rtl/bcy_post_pipe.sv
rtl/bcy_post.sv
dv/unit/post/post_ref.c
dv/unit/post/tb_bcy_post.sv
