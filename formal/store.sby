[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top elb_store_fv elb_pkg.sv elb_tmr_flop.sv elb_tmr_word.sv elb_tmr_store.sv elb_store_fv.sv
prep -top elb_store_fv

[files]
rtl/elb_pkg.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_word.sv
rtl/elb_tmr_store.sv
formal/elb_store_fv.sv
