-f rtl/chan/elb_chan.f
dv/sim_models/RM_IHPSG13_2P_64x32_c2.sv
dv/chan/float/tb_elb_chan_dump.sv
