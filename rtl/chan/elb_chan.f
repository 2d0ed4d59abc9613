// Channelizer, synthesis sources in compile order
rtl/elb_pkg.sv
rtl/chan/elb_chan_pkg.sv
rtl/chan/elb_chan_table_pkg.sv
rtl/elb_reset_sync_copy.sv
rtl/elb_reset_sync.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_reg_mon.sv
rtl/elb_ram_2p.sv
rtl/chan/elb_chan_ingress.sv
rtl/chan/elb_chan_pfb.sv
rtl/chan/elb_chan_twiddle_round.sv
rtl/chan/elb_chan_gain_round.sv
rtl/chan/elb_chan_fft_butterfly.sv
rtl/chan/elb_chan_fft_rotate.sv
rtl/chan/elb_chan_fft_last.sv
rtl/chan/elb_chan_fft.sv
rtl/chan/elb_chan_post.sv
rtl/chan/elb_chan_corner.sv
rtl/chan/elb_chan_out.sv
rtl/chan/elb_chan_count.sv
rtl/chan/elb_chan_regs.sv
rtl/chan/elb_chan.sv
