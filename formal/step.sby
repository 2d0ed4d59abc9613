[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --top elb_step_fv elb_pkg.sv elb_tmr_flop.sv elb_tmr_reg.sv elb_lms_centre.sv elb_lms_coef.sv elb_lms_step.sv elb_step_fv.sv
prep -top elb_step_fv

[files]
rtl/elb_pkg.sv
rtl/elb_tmr_flop.sv
rtl/elb_tmr_reg.sv
rtl/elb_lms_centre.sv
rtl/elb_lms_coef.sv
rtl/elb_lms_step.sv
formal/elb_step_fv.sv
