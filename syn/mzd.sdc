# =============================================================================
# mzd.sdc : one 320 MHz clock, port delays at both corners
# =============================================================================
set clock_period 3125
set input_max    [expr {0.30 * $clock_period}]
set input_min    20
set output_max   [expr {0.30 * $clock_period}]
set output_min   [expr {-$input_min}]

create_clock -name clk -period $clock_period [get_ports clk_i]

# Port groups
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]

# Port delays
# A unit is laid out alone, while the neighbours that drive and take its ports
# sit on the same clock tree. The port delays are therefore taken from the
# clock at one register of the unit, so that after clock tree synthesis the
# neighbour's flops see the unit's own insertion delay, not an ideal edge.
# Before that the clock is ideal and the reference pin adds nothing.
# The inputs take a neighbour's data as changing no earlier than input_min
# after the edge. The negative minimum output delay holds every output to the
# same rule.
set reference [lindex [all_registers -clock_pins] 0]
set_input_delay  -max $input_max  -clock clk -reference_pin $reference $data_inputs
set_input_delay  -min $input_min  -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference [all_outputs]

# Reset port
# The layout flow buffers the reset net and times it like a data input. The
# netlist timing after synthesis (mzd_prelayout set) sees the reset unbuffered,
# so there it carries no timed path.
set_input_delay  -max $input_max  -clock clk -reference_pin $reference [get_ports rst_ni]
set_input_delay  -min $input_min  -clock clk -reference_pin $reference [get_ports rst_ni]
if {[info exists mzd_prelayout]} {
  set_false_path -from [get_ports rst_ni]
}

# Black box pins
# A part synthesized with black boxes (MZD_BLACKBOXES) charges every data pin
# of a box the port budget, as the box's own part does on its side. The reset
# pin is left out, because before layout its net is unbuffered, as at the port.
if {[info exists mzd_prelayout] && [info exists ::env(MZD_BLACKBOXES)]} {
  foreach box $::env(MZD_BLACKBOXES) {
    set instances [get_cells -quiet -filter "ref_name == $box" *]
    if {[llength $instances] == 0} {
      error "no instance of black box $box"
    }
    foreach pin [get_pins -of_objects $instances] {
      set direction [get_property $pin direction]
      if {[regexp {/(clk_i|rst_ni)$} [get_full_name $pin]]} {
        continue
      } elseif {$direction eq "input"} {
        set_output_delay -max $output_max -clock clk -reference_pin $reference $pin
      } elseif {$direction eq "output"} {
        set_input_delay  -max $input_max  -clock clk -reference_pin $reference $pin
      } else {
        error "black box pin [get_full_name $pin] is $direction"
      }
    }
  }
}
