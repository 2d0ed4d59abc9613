// Elbeuf-TIADC's bound checkers in compile order, for every bench that holds its top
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
rtl/checkers/elb_transfer_once_chk.sv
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
rtl/checkers/elb_tiadc_bind.sv
