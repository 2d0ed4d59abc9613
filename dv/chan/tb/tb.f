-f rtl/chan/elb_chan.f
dv/sim_models/RM_IHPSG13_2P_64x32_c2.sv
-f rtl/chan/checkers/elb_chan_checkers.f
+incdir+dv/chan/tb
dv/chan/tb/elb_chan_tb_pkg.sv
dv/chan/tb/tb_elb_chan.sv
