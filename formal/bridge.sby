[tasks]
prove
cover
ratio

[options]
prove: mode bmc
prove: depth 41
cover: mode cover
cover: depth 41
ratio: mode bmc
ratio: depth 20
ratio: multiclock on

[engines]
# The one-clock run at its full depth takes about a minute on abc and several on yices
prove: abc bmc3
cover: smtbmc yices
ratio: smtbmc yices

[script]
read_verilog -formal elb_fv_clock.v
prove: read_slang -G TWO_CLOCKS=0 --top elb_bridge_fv elb_pkg.sv elb_sync.sv elb_tmr_flop.sv elb_tmr_reg.sv elb_ptr_sync.sv elb_apb_regs.sv elb_reg_bridge.sv elb_bridge_fv.sv
cover: read_slang -G TWO_CLOCKS=0 --top elb_bridge_fv elb_pkg.sv elb_sync.sv elb_tmr_flop.sv elb_tmr_reg.sv elb_ptr_sync.sv elb_apb_regs.sv elb_reg_bridge.sv elb_bridge_fv.sv
ratio: read_slang --top elb_bridge_fv elb_pkg.sv elb_sync.sv elb_tmr_flop.sv elb_tmr_reg.sv elb_ptr_sync.sv elb_apb_regs.sv elb_reg_bridge.sv elb_bridge_fv.sv
prep -top elb_bridge_fv
# The three copies of every register see the same reset and no upset here, so they are
# merged to keep the proof small
flatten
setattr -unset keep w:*
opt_merge -share_all
opt -fast

[files]
rtl/elb_pkg.sv
rtl/elb_sync.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_reg.sv
rtl/elb_ptr_sync.sv
rtl/elb_apb_regs.sv
rtl/elb_reg_bridge.sv
formal/elb_fv_clock.v
formal/elb_bridge_fv.sv
