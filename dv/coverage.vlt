`verilator_config
// Coverage exclusions for make coverage: the figures are of the RTL only, each exclusion with its
// reason. Files are matched by the path given on the command line. Constant functions of the RTL
// are left out by dv/coverage_summary.py, which lists them by name.

// The testbench (classes, agents, models, tests) is the measuring instrument, not the design.
coverage_off -file "*dv/tb/*"

// The memory macro's simulation model stands in for the foundry macro, which is not our RTL.
coverage_off -file "*dv/sim_models/*"

// The bound checkers observe the RTL in simulation only and are not synthesized. Their cover
// properties are still counted, as user points.
coverage_off -file "*rtl/checkers/*"

// The standard package that comes with Verilator, used by the testbench's mailboxes and
// processes.
coverage_off -file "*verilated_std.sv"

// The channelizer's testbench, likewise.
coverage_off -file "*dv/chan/tb/*"
