`verilator_config
// Lint waivers for Verilator -Wall, each with its reason

// The package serves both variants, the testbench and the register header, so each variant
// leaves some of its constants and types unused.
lint_off -rule UNUSEDPARAM -file "*rtl/elb_pkg.sv"

// The generated table package also carries the plain tap values for the models, while the
// RTL uses only the digit arrays.
lint_off -rule UNUSEDPARAM -file "*rtl/elb_diff_pkg.sv"

// APB4 protection attributes are accepted and ignored, as the specification states.
lint_off -rule UNUSEDSIGNAL -file "*rtl/elb_apb_regs.sv" -match "*apb_pprot*"

// The coefficient set at the output stage is read only by the bound datapath checker, and the
// over-range flags at that stage are for the estimator's gate, which this release does not have.
lint_off -rule UNUSEDSIGNAL -file "*rtl/elb_tiadc.sv" -match "*corr_fifo_coef*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/elb_tiadc.sv" -match "*corr_align_flags*"

// The granted store write's data and writer are read only by the testbench probe and the bound
// checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/elb_tiadc.sv" -match "*store_write_data*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/elb_tiadc.sv" -match "*store_write_source*"
