[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top elb_scrub_fv elb_pkg.sv elb_tmr_flop.sv elb_tmr_reg.sv elb_tmr_word.sv elb_tmr_store.sv elb_scrubber.sv elb_scrub_fv.sv
prep -top elb_scrub_fv

[files]
rtl/elb_pkg.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_reg.sv
rtl/elb_tmr_word.sv
rtl/elb_tmr_store.sv
rtl/elb_scrubber.sv
formal/elb_scrub_fv.sv
