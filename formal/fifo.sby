[tasks]
prove
cover
ratio
ratio_cover

[options]
prove: mode bmc
prove: depth 28
cover: mode cover
cover: depth 28
ratio: mode bmc
ratio: depth 36
ratio_cover: mode cover
ratio_cover: depth 36
ratio: multiclock on
ratio_cover: multiclock on

[engines]
prove: abc bmc3
cover: smtbmc yices
ratio: abc bmc3
ratio_cover: smtbmc yices

[script]
read_verilog -formal elb_fv_clock.v
prove: read_slang -G TWO_CLOCKS=0 --top elb_fifo_fv elb_pkg.sv elb_tmr_flop.sv elb_tmr_reg.sv elb_sync.sv elb_ptr_sync.sv elb_fifo_link.sv elb_fifo_wr.sv elb_fifo_rd.sv elb_fifo_fv.sv
cover: read_slang -G TWO_CLOCKS=0 --top elb_fifo_fv elb_pkg.sv elb_tmr_flop.sv elb_tmr_reg.sv elb_sync.sv elb_ptr_sync.sv elb_fifo_link.sv elb_fifo_wr.sv elb_fifo_rd.sv elb_fifo_fv.sv
ratio: read_slang --top elb_fifo_fv elb_pkg.sv elb_tmr_flop.sv elb_tmr_reg.sv elb_sync.sv elb_ptr_sync.sv elb_fifo_link.sv elb_fifo_wr.sv elb_fifo_rd.sv elb_fifo_fv.sv
ratio_cover: read_slang --top elb_fifo_fv elb_pkg.sv elb_tmr_flop.sv elb_tmr_reg.sv elb_sync.sv elb_ptr_sync.sv elb_fifo_link.sv elb_fifo_wr.sv elb_fifo_rd.sv elb_fifo_fv.sv
prep -top elb_fifo_fv
# The three copies of every register see the same reset and no upset here, so they are
# merged to keep the proof small
flatten
setattr -unset keep w:*
opt_merge -share_all
opt -fast

[files]
build/formal/small/elb_pkg.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_reg.sv
rtl/elb_sync.sv
rtl/elb_ptr_sync.sv
rtl/elb_fifo_link.sv
rtl/elb_fifo_wr.sv
rtl/elb_fifo_rd.sv
formal/elb_fv_clock.v
formal/elb_fifo_fv.sv
