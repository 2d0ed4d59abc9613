[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang --top elb_tmr_vote_fv elb_pkg.sv elb_tmr_flop.sv elb_tmr_reg.sv elb_tmr_word.sv elb_tmr_vote_fv.sv
prep -top elb_tmr_vote_fv

[files]
rtl/elb_pkg.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_reg.sv
rtl/elb_tmr_word.sv
formal/elb_tmr_vote_fv.sv
