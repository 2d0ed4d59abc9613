// Gain, offset and skew variant, synthesis sources in compile order
rtl/elb_pkg.sv
rtl/elb_diff_pkg.sv
rtl/elb_sync.sv
rtl/elb_reset_sync_copy.sv
rtl/elb_reset_sync.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_reg.sv
rtl/elb_tmr_word.sv
rtl/elb_ptr_sync.sv
rtl/elb_fifo_link.sv
rtl/elb_ingress.sv
rtl/elb_og_corr.sv
rtl/elb_out_sat.sv
rtl/elb_skew_corr.sv
rtl/elb_frame_align.sv
rtl/elb_tmr_store.sv
rtl/elb_scrubber.sv
rtl/elb_code_mon.sv
rtl/elb_health_mon.sv
rtl/elb_lms_vote.sv
rtl/elb_lms_coef.sv
rtl/elb_lms_centre.sv
rtl/elb_lms_step.sv
rtl/elb_lms.sv
rtl/elb_fifo_wr.sv
rtl/elb_ram_2p.sv
rtl/elb_fifo_rd.sv
rtl/elb_apb_regs.sv
rtl/elb_reg_bridge.sv
rtl/elb_tiadc.sv
rtl/elb_tiadc_gos.sv
