// Gate-level bench: the bench and its package, the shell of the netlist and our SRAM model.
// The make target adds the standard-cell models, the netlist and the shell's top name. The RTL
// units and the bound checkers are left out: the netlist replaces the first, and the second
// read RTL internals.
rtl/elb_pkg.sv
dv/sim_models/RM_IHPSG13_2P_64x32_c2.sv
dv/gls/elb_gls_xcheck.sv
dv/gls/elb_gls_top.sv
+incdir+dv/tb
dv/tb/elb_tb_pkg.sv
dv/tb/tb_elb_tiadc.sv
