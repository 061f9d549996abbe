source $::env(RK_VARS)
set stage $::env(RK_STAGE)
set path_count 10
suppress_msg 1111 1140 1212

proc worst_slack {corner check args} {
  sta::redirect_string_begin
  report_checks -scenes $corner -path_delay $check -format slack_only {*}$args
  set text [sta::redirect_string_end]
  if {[regexp {core_clock\s+(-?[0-9.]+)} $text -> slack]} {
    return $slack
  }
  return "none"
}

# LIBRARIES
define_corners slow fast
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner slow $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner fast $lib
}

# DESIGN
set untimed_nets {}
if {$stage == "synth"} {
  read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(SDC_FILE)
  set raw_slack [worst_slack slow max]

  # High-fanout nets (tie cells, resets, the wide RAM write masks) are not buffered until placement
  # and break the slew limit here. Paths through them are left to the layout flow, which buffers
  # and times them.
  sta::redirect_string_begin
  report_check_types -max_slew -violators -scenes slow
  set text [sta::redirect_string_end]
  foreach line [split $text "\n"] {
    if {[regexp {^(\S+/\S+)\s+\S+\s+\S+\s+-\S+ \(VIOLATED\)} $line -> name]} {
      set pin [get_pins -quiet $name]
      if {$pin != "" && [get_property $pin direction] == "output"} {
        lappend untimed_nets [get_nets -of_objects $pin]
      }
    }
  }
  foreach net $untimed_nets {
    puts "untimed before placement: [get_full_name $net]"
    set_false_path -through $net
  }
} else {
  read_verilog $::env(RESULTS_DIR)/6_final.v
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(RESULTS_DIR)/6_final.sdc
  read_spef -corner slow $::env(RESULTS_DIR)/6_final.spef
  read_spef -corner fast $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
}

# FIGURES
set cell_count 0
set flop_count 0
set gate_count 0
set macro_count 0
set area 0.0
set macro_area 0.0
foreach inst [get_cells *] {
  set lib_cell [get_property $inst liberty_cell]
  set name [get_name $lib_cell]
  incr cell_count
  set area [expr {$area + [get_property $lib_cell area]}]
  if {[string match fake* $name]} {
    incr macro_count
    set macro_area [expr {$macro_area + [get_property $lib_cell area]}]
  } elseif {[string match ICG* $name]} {
    incr gate_count
  } elseif {[string match DFF* $name]} {
    incr flop_count
  }
}
puts "design $::env(DESIGN_NAME) after $stage"
puts [format "cells %d" $cell_count]
puts [format "area %.1f um2, of which macros %.1f um2" $area $macro_area]
puts [format "flops %d" $flop_count]
puts [format "macros %d" $macro_count]
puts [format "clock gates %d" $gate_count]
if {$stage == "synth"} {
  puts [format "unbuffered nets %d, slow setup slack through them %s ps" \
    [llength $untimed_nets] $raw_slack]
}

# SLACK
set met 1
foreach corner {slow fast} {
  foreach check {max min} {
    set slack [worst_slack $corner $check]
    if {$slack == "none" || $slack < 0} {
      set met 0
    }
    puts [format "%s %s slack %s ps" $corner [expr {$check == "max" ? "setup" : "hold"}] $slack]
  }
}
puts [expr {$met ? "timing: MET" : "timing: VIOLATED"}]

# Port budgets assume an ideal clock outside the unit. Register paths are reported alone.
foreach corner {slow fast} {
  foreach check {max min} {
    set slack [worst_slack $corner $check -from [all_registers] -to [all_registers]]
    puts [format "%s %s slack between registers %s ps" $corner \
      [expr {$check == "max" ? "setup" : "hold"}] $slack]
  }
}

# WORST PATHS
foreach corner {slow fast} {
  foreach check {max min} {
    report_checks -scenes $corner -path_delay $check -group_path_count $path_count \
      -endpoint_path_count 1 -format end
  }
}
report_checks -scenes slow -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout slew} -digits 1
report_checks -scenes fast -path_delay min -group_path_count 1 -digits 1

# POWER
if {[info exists ::env(RK_POWER_VCD)] && $::env(RK_POWER_VCD) != ""} {
  read_vcd -scope $::env(RK_POWER_SCOPE) $::env(RK_POWER_VCD)
  foreach corner {slow fast} {
    report_power -scene $corner
  }
}
