// FFT and post stage unit bench, with their checkers
rtl/chan/elb_chan_pkg.sv
rtl/chan/elb_chan_table_pkg.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_reg_mon.sv
rtl/chan/elb_chan_twiddle_round.sv
rtl/chan/elb_chan_gain_round.sv
rtl/chan/elb_chan_fft_butterfly.sv
rtl/chan/elb_chan_fft_rotate.sv
rtl/chan/elb_chan_fft_last.sv
rtl/chan/elb_chan_fft.sv
rtl/chan/elb_chan_post.sv
rtl/chan/checkers/elb_chan_fft_chk.sv
rtl/chan/checkers/elb_chan_fft_range_chk.sv
rtl/chan/checkers/elb_chan_fft_rotate_chk.sv
rtl/chan/checkers/elb_chan_post_chk.sv
rtl/chan/checkers/elb_chan_fft_post_bind.sv
dv/chan/unit/tb_elb_chan_fft_post.sv
