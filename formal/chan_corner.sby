[tasks]
control
control_cover
data

[options]
control: mode prove
control_cover: mode cover
control_cover: depth 56
data: mode bmc
data: depth 28

[engines]
control: abc pdr
control_cover: smtbmc yices
data: abc bmc3

[script]
control: read_slang -G CHECK_DATA=0 --top elb_chan_corner_fv elb_pkg.sv elb_chan_pkg.sv elb_tmr_flop.sv elb_tmr_reg_mon.sv elb_ram_2p.sv elb_chan_ram_fv.sv elb_chan_corner.sv elb_chan_out.sv elb_chan_corner_fv.sv
control_cover: read_slang -G CHECK_DATA=0 --top elb_chan_corner_fv elb_pkg.sv elb_chan_pkg.sv elb_tmr_flop.sv elb_tmr_reg_mon.sv elb_ram_2p.sv elb_chan_ram_fv.sv elb_chan_corner.sv elb_chan_out.sv elb_chan_corner_fv.sv
data: read_slang --top elb_chan_corner_fv elb_pkg.sv elb_chan_pkg.sv elb_tmr_flop.sv elb_tmr_reg_mon.sv elb_ram_2p.sv elb_chan_ram_fv.sv elb_chan_corner.sv elb_chan_out.sv elb_chan_corner_fv.sv
prep -top elb_chan_corner_fv
# The three copies of every register see the same reset and no upset here, so they are
# merged to keep the proof small
flatten
setattr -unset keep w:*
opt_merge -share_all
opt -fast

[files]
rtl/elb_pkg.sv
rtl/chan/elb_chan_pkg.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_reg_mon.sv
rtl/elb_ram_2p.sv
formal/elb_chan_ram_fv.sv
rtl/chan/elb_chan_corner.sv
rtl/chan/elb_chan_out.sv
formal/elb_chan_corner_fv.sv
