-f rtl/elb_tiadc_gos.f
rtl/elb_tiadc_go.sv
dv/sim_models/RM_IHPSG13_2P_64x32_c2.sv
-f rtl/checkers/elb_checkers.f
+incdir+dv/tb
dv/tb/elb_tb_pkg.sv
dv/tb/tb_elb_tiadc.sv
