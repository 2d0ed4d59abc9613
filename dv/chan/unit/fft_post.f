// FFT and post stage unit bench
rtl/chan/elb_chan_pkg.sv
rtl/chan/elb_chan_table_pkg.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_reg_mon.sv
rtl/chan/elb_chan_fft_butterfly.sv
rtl/chan/elb_chan_fft_rotate.sv
rtl/chan/elb_chan_fft_last.sv
rtl/chan/elb_chan_fft.sv
rtl/chan/elb_chan_post.sv
dv/chan/unit/tb_elb_chan_fft_post.sv
