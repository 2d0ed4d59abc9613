-f rtl/elb_tiadc_gos.f
-f rtl/chan/elb_chan.f
dv/sim_models/RM_IHPSG13_2P_64x32_c2.sv
rtl/checkers/elb_chk_pkg.sv
rtl/checkers/elb_axis_chk.sv
rtl/checkers/elb_control_chk.sv
rtl/checkers/elb_datapath_chk.sv
rtl/checkers/elb_fifo_chk.sv
rtl/checkers/elb_frame_align_chk.sv
rtl/checkers/elb_reg_bridge_chk.sv
rtl/checkers/elb_tmr_store_chk.sv
rtl/checkers/elb_scrubber_chk.sv
rtl/checkers/elb_health_mon_chk.sv
rtl/checkers/elb_lms_vote_chk.sv
rtl/checkers/elb_lms_step_chk.sv
rtl/checkers/elb_tmr_chk.sv
rtl/checkers/elb_fifo_block_chk.sv
rtl/checkers/elb_scrub_order_chk.sv
rtl/checkers/elb_mailbox_chk.sv
rtl/checkers/elb_bridge_answer_chk.sv
rtl/checkers/elb_frame_status_chk.sv
rtl/checkers/elb_step_drop_chk.sv
rtl/checkers/elb_cover_chk.sv
rtl/checkers/elb_control_bind.sv
rtl/checkers/elb_fifo_bind.sv
rtl/checkers/elb_frame_align_bind.sv
rtl/checkers/elb_scrubber_bind.sv
rtl/checkers/elb_health_mon_bind.sv
rtl/checkers/elb_lms_vote_bind.sv
rtl/checkers/elb_lms_bind.sv
rtl/checkers/elb_tmr_bind.sv
rtl/checkers/elb_fifo_block_bind.sv
rtl/checkers/elb_bridge_order_bind.sv
rtl/checkers/elb_frame_status_bind.sv
rtl/checkers/elb_step_drop_bind.sv
rtl/checkers/elb_cover_bind.sv
-f rtl/chan/checkers/elb_chan_checkers.f
+incdir+dv/tb
+incdir+dv/chan/tb
dv/tb/elb_tb_pkg.sv
dv/chan/tb/elb_chan_tb_pkg.sv
dv/chan/chain/elb_chain_tb_pkg.sv
dv/chan/chain/tb_elb_chain.sv
