`verilator_config
// Coverage exclusions for make coverage: the figures are of the RTL only, each exclusion with its
// reason. Files are matched by the path given on the command line.

// The testbench (classes, agents, models, tests) is the measuring instrument, not the design.
coverage_off -file "*dv/tb/*"

// The memory macro's simulation model stands in for the foundry macro, which is not our RTL.
coverage_off -file "*dv/sim_models/*"

// The bound checkers observe the RTL in simulation only and are not synthesized.
coverage_off -file "*rtl/checkers/*"

// Constant functions: they are called only for localparams and generate conditions, so they run
// once at elaboration and never in simulation, and have no hardware of their own. Each range is
// one function, from its function line to its endfunction line; dv/coverage_summary.py fails if
// a range no longer spans exactly one function.
coverage_off -file "*rtl/elb_skew_corr.sv" -lines 45-55
coverage_off -file "*rtl/elb_skew_corr.sv" -lines 58-72
coverage_off -file "*rtl/elb_skew_corr.sv" -lines 75-85
coverage_off -file "*rtl/elb_skew_corr.sv" -lines 87-97
coverage_off -file "*rtl/elb_skew_corr.sv" -lines 101-111
coverage_off -file "*rtl/elb_skew_corr.sv" -lines 118-124
coverage_off -file "*rtl/elb_skew_corr.sv" -lines 126-132
coverage_off -file "*rtl/elb_skew_corr.sv" -lines 134-142
coverage_off -file "*rtl/elb_tmr_store.sv" -lines 34-42
