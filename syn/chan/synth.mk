# Synthesis settings of the channelizer, with the library, LEF and corner settings of syn/synth.mk

CHAN_TOP := elb_chan
CHAN_FILELIST := rtl/chan/elb_chan.f
CHAN_SDC := syn/chan/elb_chan.sdc
CHAN_CLOCKS := clk
CHAN_RESETS := rst_n

# Synthesis aims at 80% of the period. At the usual 95% the FFT and the post stage, each
# synthesized alone, met the clock by the synthesis estimate but showed up to 1.8 ns late in the
# timing report, which times fan-out trees at their smallest cells; at 80% both met it there as
# well, for under 1% more area.
CHAN_SYN_AIM := 0.80
