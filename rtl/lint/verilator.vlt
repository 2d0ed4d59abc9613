`verilator_config
// Lint waivers for Verilator -Wall, each with its reason

// The package serves both variants, the testbench and the register header, so each variant
// leaves some of its constants and types unused.
lint_off -rule UNUSEDPARAM -file "*rtl/elb_pkg.sv"

// The generated table package also carries the plain tap values for the models, while the
// RTL uses only the digit arrays.
lint_off -rule UNUSEDPARAM -file "*rtl/elb_diff_pkg.sv"
