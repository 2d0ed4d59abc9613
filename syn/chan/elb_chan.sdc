# Timing constraints of elb_chan

create_clock -name clk -period 10.417 [get_ports clk]

# Clock uncertainty. clk is the system clock of Elbeuf-TIADC's sys_clk, so it takes the same
# figures: jitter of the on-chip clock source and 0.2 ns for skew and on-chip variation that the
# tree and the timer do not model for setup, and the skew left after the tree for hold.
set_clock_uncertainty -setup 0.300 [get_clocks clk]
set_clock_uncertainty -hold 0.100 [get_clocks clk]

# Input stream, output ports' tready and APB4, 30% of the period outside at most and 0.5 ns at least
set inputs [get_ports {s_axis_tvalid s_axis_tdata* s_axis_tuser* s_axis_tlast m0_axis_tready m1_axis_tready
  apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb* apb_pprot*}]
set_input_delay -clock clk -max 3.125 $inputs
set_input_delay -clock clk -min 0.500 $inputs

set outputs [get_ports {s_axis_tready m0_axis_tvalid m0_axis_tdata* m0_axis_tdest* m0_axis_tuser m0_axis_tlast
  m1_axis_tvalid m1_axis_tdata* m1_axis_tdest* m1_axis_tuser m1_axis_tlast apb_prdata* apb_pready apb_pslverr
  alarm_irq status*}]
set_output_delay -clock clk -max 3.125 $outputs
set_output_delay -clock clk -min -0.200 $outputs

# The reset asserts asynchronously and is released through the reset synchronizers. Its delays
# are given for completeness and its paths are not timed from the port.
set_input_delay -clock clk -max 3.125 [get_ports rst_n]
set_input_delay -clock clk -min 0.500 [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# Port drive and load. An input comes from a flop of the neighbouring block through a 2x buffer
# that drives about 40 fF of route and pins, which the kit's tables give as 0.15 ns at the slow
# corner and 0.06 ns at the fast one. An output drives the next block's input pins and up to
# about 200 um of route to them, 0.04 pF at 0.17 fF/um. The clock port takes the same transitions
# at the root of its tree.
set_input_transition -max 0.150 [all_inputs]
set_input_transition -min 0.060 [all_inputs]
set_load 0.040 [all_outputs]
