rtl/bcy_pkg.sv
rtl/bcy_junction_pkg.sv
rtl/bcy_ram_1rw.sv
rtl/bcy_ram_1r1w.sv
rtl/bcy_sync.sv
rtl/bcy_fifo.sv
rtl/bcy_ram_2c.sv
rtl/bcy_cam_fifo.sv
rtl/bcy_lane_fault.sv
rtl/bcy_tbl_stage.sv
rtl/bcy_regs_pkg.sv
rtl/bcy_regs_axil.sv
rtl/bcy_regs_dma_rd.sv
rtl/bcy_regs_dma.sv
rtl/bcy_regs_shadow.sv
rtl/bcy_regs_read.sv
rtl/bcy_regs_cam.sv
rtl/bcy_regs.sv
rtl/bcy_seq_timebase.sv
rtl/bcy_seq_fetch.sv
rtl/bcy_seq_cmdq.sv
rtl/bcy_seq_fault.sv
rtl/bcy_seq_window.sv
rtl/bcy_seq_cam.sv
rtl/bcy_seq.sv
rtl/bcy_junction_fetch.sv
rtl/bcy_junction_queue.sv
rtl/bcy_junction_stamp.sv
rtl/bcy_junction_arm.sv
rtl/bcy_junction_play.sv
rtl/bcy_junction_correct.sv
rtl/bcy_junction_lane.sv
rtl/bcy_junction_arbiter.sv
rtl/bcy_junction_owner.sv
rtl/bcy_junction.sv
rtl/bcy_traj_lane.sv
rtl/bcy_traj_plan.sv
rtl/bcy_traj_ahead.sv
rtl/bcy_traj_play.sv
rtl/bcy_traj_jump.sv
rtl/bcy_traj_stage.sv
rtl/bcy_traj_fault.sv
rtl/bcy_traj.sv
rtl/bcy_locate_lane.sv
rtl/bcy_locate.sv
rtl/bcy_horner_pipe.sv
rtl/bcy_horner.sv
rtl/bcy_csa_tree.sv
rtl/bcy_post_nbr.sv
rtl/bcy_post_calc.sv
rtl/bcy_post_mix_sum.sv
rtl/bcy_post_mix.sv
rtl/bcy_post_hist.sv
rtl/bcy_post_pipe.sv
rtl/bcy_post.sv
rtl/bcy_dacout.sv
rtl/bcy_readout_sprt.sv
rtl/bcy_readout_chan.sv
rtl/bcy_readout.sv
rtl/bcy_fb_result.sv
rtl/bcy_fb.sv
rtl/bcy_ttl.sv
rtl/bcy_cam_calc.sv
rtl/bcy_cam_lane.sv
rtl/bcy_cam.sv
rtl/bcy_top.sv
