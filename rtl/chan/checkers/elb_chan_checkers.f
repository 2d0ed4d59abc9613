// Bound checkers of the channelizer's corner turn, output ports, registers and top level
rtl/checkers/elb_tmr_chk.sv
rtl/chan/checkers/elb_chan_axis_chk.sv
rtl/chan/checkers/elb_chan_top_chk.sv
rtl/chan/checkers/elb_chan_corner_chk.sv
rtl/chan/checkers/elb_chan_out_chk.sv
rtl/chan/checkers/elb_chan_bind.sv
