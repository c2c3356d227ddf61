# =============================================================================
# timing.tcl : slow-corner timing of the synthesized netlist
# =============================================================================
set platform $::env(FLOW_HOME)/platforms/asap7

# The SS libraries carry timing groups on output pins, harmless here
suppress_msg 1212
foreach lib [concat [glob $platform/lib/NLDM/*SS_nldm_2*.lib*] \
                    [glob $platform/lib/NLDM/asap7sc7p5t_DFFHQNV2X_RVT_SS_nldm_FAKE.lib] \
                    $platform/lib/NLDM/fakeram7_256x256.lib \
                    $platform/lib/NLDM/fakeram_256x128.lib \
                    $platform/lib/NLDM/fakeram7_64x256.lib \
                    $platform/lib/NLDM/fakeram7_128x64.lib \
                    $platform/lib/NLDM/fakeregfile_32x46.lib \
                    $platform/lib/NLDM/fakeregfile_64x64.lib \
                    $platform/lib/NLDM/fakeregfile_128x64.lib] {
  read_liberty $lib
}
if {[info exists ::env(MZD_BOXES)] && $::env(MZD_BOXES) ne ""} {
  read_liberty $::env(MZD_BOXES)
}
read_verilog $::env(MZD_NETLIST)
link_design $::env(MZD_TOP)

# -----------------------------------------------------------------------------
# Macro fanout
# -----------------------------------------------------------------------------
# A RAM tiled into many macros shares its address and enables among them.
# Yosys leaves such a net with the one driver that ABC chose, because ABC does
# not see the macro pins, while layout buffers it. Each net that feeds more
# than macro_group macro pins is therefore split into a tree of BUFx4, each
# driving at most macro_group pins, so that it is timed as after buffering.
# Tied nets carry no timing and are left alone.
set macro_group 8
proc split_macro_nets {group} {
  array set loads {}
  foreach macro [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"] {
    foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
      if {[regexp {/(clk|rclk|wclk)$} [get_full_name $pin]]} {
        continue
      }
      set net [get_nets -quiet -of_objects $pin]
      if {$net eq ""} {
        continue
      }
      set tied 0
      foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
        if {[string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
          set tied 1
        }
      }
      if {!$tied} {
        lappend loads([get_full_name $net]) $pin
      }
    }
  }
  set nets 0
  set buffers 0
  foreach name [array names loads] {
    set pending $loads($name)
    if {[llength $pending] <= $group} {
      continue
    }
    if {[string first / $name] >= 0} {
      error "macro net $name is inside a hierarchy, synthesize the part flat"
    }
    set net [get_nets $name]
    foreach pin $pending {
      disconnect_pin $net $pin
    }
    while {[llength $pending] > $group} {
      set inputs {}
      for {set first 0} {$first < [llength $pending]} {incr first $group} {
        incr buffers
        make_net mzd_split_$buffers
        make_instance mzd_split_buf_$buffers BUFx4_ASAP7_75t_R
        set branch [get_nets mzd_split_$buffers]
        connect_pin $branch [get_pins mzd_split_buf_$buffers/Y]
        foreach pin [lrange $pending $first [expr {$first + $group - 1}]] {
          connect_pin $branch $pin
        }
        lappend inputs [get_pins mzd_split_buf_$buffers/A]
      }
      set pending $inputs
    }
    foreach pin $pending {
      connect_pin $net $pin
    }
    incr nets
  }
  puts "macro nets split $nets, buffers $buffers"
}
split_macro_nets $macro_group
set mzd_prelayout 1
# The synchronized reset net is not yet buffered, so recovery and removal
# checks on it wait for layout
set sta_recovery_removal_checks_enabled 0
read_sdc $::env(MZD_SDC)

# data pins only: before placement the reset net is unbuffered
report_checks -path_delay max -group_path_count 10 -format end -fields {slew cap}
report_checks -path_delay max -group_path_count 5 -digits 0
puts "worst slack [sta::format_time [sta::worst_slack_cmd max] 1] ps"
puts "total negative slack [sta::format_time [sta::total_negative_slack_cmd max] 1] ps"
puts "failing endpoints [sta::endpoint_violation_count max]"
set worst [[lindex [find_timing_paths -path_delay max -sort_by_slack] 0] path]
puts "worst path [get_full_name [[$worst start_path] pin]] to [get_full_name [$worst pin]]"

# register to register, apart from the port budgets
set reg_path [lindex [find_timing_paths -path_delay max \
                        -from [all_registers -clock_pins] -to [all_registers -data_pins]] 0]
puts "worst register slack [sta::format_time [$reg_path slack] 1] ps"
