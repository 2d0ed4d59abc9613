-f rtl/elb_tiadc_gos.f
-f rtl/chan/elb_chan.f
dv/sim_models/RM_IHPSG13_2P_64x32_c2.sv
-f rtl/checkers/elb_checkers.f
-f rtl/chan/checkers/elb_chan_checkers.f
+incdir+dv/tb
+incdir+dv/chan/tb
dv/tb/elb_tb_pkg.sv
dv/chan/tb/elb_chan_tb_pkg.sv
dv/chan/chain/elb_chain_tb_pkg.sv
dv/chan/chain/tb_elb_chain.sv
