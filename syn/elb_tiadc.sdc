# Timing constraints of elb_tiadc_gos and elb_tiadc_go

# Clocks
create_clock -name adc_clk -period 12.500 [get_ports adc_clk]
create_clock -name sys_clk -period 10.417 [get_ports sys_clk]

# Clock uncertainty. adc_clk comes from the converter's clock tree off chip and through its input
# receiver, so its jitter takes a larger share of the setup uncertainty than that of sys_clk. Both
# also keep 0.2 ns for skew and on-chip variation that the tree and the timer do not model. Hold
# compares one edge with itself, so jitter drops out and only the skew left after the tree counts.
set_clock_uncertainty -setup 0.400 [get_clocks adc_clk]
set_clock_uncertainty -setup 0.300 [get_clocks sys_clk]
set_clock_uncertainty -hold 0.100 [get_clocks {adc_clk sys_clk}]

# Clock crossings. The two clocks have no phase relation, so no path between them is timed as a
# single-cycle path. Each crossing (the FIFO's Gray pointers, block counts, link flags and tags,
# the register bridge's request, acknowledge and the data they carry, and the status mailbox) is
# still bounded: it must arrive within one period of the faster clock, clock latency left out.
# That keeps the bits of a Gray pointer, and a word under a handshake, within one capture cycle
# of each other, so the far side never samples a mix of two values. The synchronizers' later
# stages and the reset synchronizers sit inside one domain and keep their single-cycle checks.
set crossing_max_delay 10.417
set_max_delay $crossing_max_delay -ignore_clock_latency -from [get_clocks adc_clk] -to [get_clocks sys_clk]
set_max_delay $crossing_max_delay -ignore_clock_latency -from [get_clocks sys_clk] -to [get_clocks adc_clk]

# A hold check between unrelated edges has no meaning, and a capture one edge early is what the
# synchronizers and handshakes already allow for
set_false_path -hold -from [get_clocks adc_clk] -to [get_clocks sys_clk]
set_false_path -hold -from [get_clocks sys_clk] -to [get_clocks adc_clk]

# Converter port, 30% of the period outside at most and 0.5 ns at least
set adc_inputs [get_ports {adc_sample* adc_over_range* adc_frame_sync}]
set_input_delay -clock adc_clk -max 3.750 $adc_inputs
set_input_delay -clock adc_clk -min 0.500 $adc_inputs

# APB4 and AXI4-Stream
set sys_inputs [get_ports {apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata* apb_pstrb* apb_pprot* axis_tready}]
set_input_delay -clock sys_clk -max 3.125 $sys_inputs
set_input_delay -clock sys_clk -min 0.500 $sys_inputs

set sys_outputs [get_ports {apb_prdata* apb_pready apb_pslverr axis_tvalid axis_tdata* axis_tuser* axis_tlast alarm_irq status*}]
set_output_delay -clock sys_clk -max 3.125 $sys_outputs
set_output_delay -clock sys_clk -min -0.200 $sys_outputs

# Resets assert asynchronously and are released through the reset synchronizers. Their delays
# are given for completeness and the paths are not timed from the port.
set_input_delay -clock adc_clk -max 3.750 [get_ports adc_rst_n]
set_input_delay -clock adc_clk -min 0.500 [get_ports adc_rst_n]
set_input_delay -clock sys_clk -max 3.125 [get_ports sys_rst_n]
set_input_delay -clock sys_clk -min 0.500 [get_ports sys_rst_n]
set_false_path -from [get_ports {adc_rst_n sys_rst_n}]

# Port drive and load. An input comes from a flop of the neighbouring block through a 2x buffer
# that drives about 40 fF of route and pins, which the kit's tables give as 0.15 ns at the slow
# corner and 0.06 ns at the fast one. An output drives the next block's input pins and up to
# about 200 um of route to them, 0.04 pF at 0.17 fF/um. The clock ports take the same transitions
# at the root of each tree.
set_input_transition -max 0.150 [all_inputs]
set_input_transition -min 0.060 [all_inputs]
set_load 0.040 [all_outputs]
