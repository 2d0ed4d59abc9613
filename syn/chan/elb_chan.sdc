# Timing constraints of elb_chan

create_clock -name clk -period 10.417 [get_ports clk]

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
