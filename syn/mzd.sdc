# =============================================================================
# mzd.sdc : one 320 MHz clock, port delays at both corners
# =============================================================================
set clock_period 3125
set input_max    [expr {0.30 * $clock_period}]
set input_min    20
set output_max   [expr {0.30 * $clock_period}]
set output_min   20

create_clock -name clk -period $clock_period [get_ports clk_i]

# The reset is asserted asynchronously and released through the synchronizer,
# so its port carries no timed path before placement buffers it.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_false_path -from [get_ports rst_ni]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
