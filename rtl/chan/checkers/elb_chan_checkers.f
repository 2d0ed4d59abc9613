// Bound checkers of the channelizer, with their bindings
rtl/checkers/elb_tmr_chk.sv
rtl/chan/checkers/elb_chan_ingress_chk.sv
rtl/chan/checkers/elb_chan_pfb_chk.sv
rtl/chan/checkers/elb_chan_axis_chk.sv
rtl/chan/checkers/elb_chan_top_chk.sv
rtl/chan/checkers/elb_chan_corner_chk.sv
rtl/chan/checkers/elb_chan_out_chk.sv
rtl/chan/checkers/elb_chan_fft_chk.sv
rtl/chan/checkers/elb_chan_fft_range_chk.sv
rtl/chan/checkers/elb_chan_fft_rotate_chk.sv
rtl/chan/checkers/elb_chan_post_chk.sv
rtl/chan/checkers/elb_chan_ingress_bind.sv
rtl/chan/checkers/elb_chan_pfb_bind.sv
rtl/chan/checkers/elb_chan_bind.sv
rtl/chan/checkers/elb_chan_fft_post_bind.sv
