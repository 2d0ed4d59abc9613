# Synthesis settings of the channelizer, with the library, LEF and corner settings of syn/synth.mk

CHAN_TOP := elb_chan
CHAN_FILELIST := rtl/chan/elb_chan.f
CHAN_SDC := syn/chan/elb_chan.sdc
CHAN_CLOCKS := clk
CHAN_RESETS := rst_n
