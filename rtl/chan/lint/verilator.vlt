`verilator_config
// Lint waivers of the channelizer for Verilator -Wall, each with its reason

// The packages serve every unit, the testbench and the register header, so the top leaves some of
// their constants unused. The table package also carries the twiddles of the trivial angles.
lint_off -rule UNUSEDPARAM -file "*rtl/elb_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/chan/elb_chan_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/chan/elb_chan_table_pkg.sv"

// APB4 protection attributes are accepted and ignored, as the specification states.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chan/elb_chan_regs.sv" -match "*apb_pprot*"

// A twiddle rounding unit whose alternate constants equal its own, as in every FFT rotation,
// has no use for the alternate select.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chan/elb_chan_twiddle_round.sv" -match "*alternate*"

// The post stage's sums of stage 5 are read only by the bound checker's range check, since
// the split adders take the sums with the flip's -1 already applied.
lint_off -rule UNUSEDSIGNAL -file "*rtl/chan/elb_chan_post.sv" -match "*sum_s5*"
