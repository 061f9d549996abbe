source $::env(RK_VARS)
set stage $::env(RK_STAGE)
set power_only [expr {[info exists ::env(RK_POWER_ONLY)] && $::env(RK_POWER_ONLY) != ""}]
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

proc slack_list {} {
  set slacks {}
  foreach corner {slow fast} {
    foreach check {max min} {
      lappend slacks [worst_slack $corner $check]
    }
  }
  return $slacks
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
if {$stage == "synth"} {
  read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
  link_design $::env(DESIGN_NAME)
  read_sdc $::env(SDC_FILE)
}
if {$stage == "synth" && !$power_only} {
  set raw_slacks [slack_list]

  # SLEW EXCEPTIONS
  # Tie cells, the reset tree and the RAM write masks fan out widely and are buffered at placement,
  # so paths through those of their nets that break the slew limit here are left to the layouts.
  # Every other net over the limit stays timed.
  set reset_nets [dict create]
  set pending [get_nets i_rst_n]
  while {$pending != {}} {
    set net [lindex $pending 0]
    set pending [lrange $pending 1 end]
    if {[dict exists $reset_nets [get_full_name $net]]} {
      continue
    }
    dict set reset_nets [get_full_name $net] 1
    foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
      set cell [get_cells -of_objects $pin]
      if {[regexp {^(INV|BUF|HB)} [get_property $cell ref_name]]} {
        lappend pending [get_nets -of_objects [get_pins -of_objects $cell -filter "direction == output"]]
      }
    }
  }

  sta::redirect_string_begin
  report_check_types -max_slew -violators -scenes slow
  set text [sta::redirect_string_end]
  set slew_nets [dict create]
  foreach line [split $text "\n"] {
    if {![regexp {^(\S+)\s+\S+\s+\S+\s+-\S+ \(VIOLATED\)} $line -> name]} {
      continue
    }
    set pin [get_pins -quiet $name]
    if {$pin != ""} {
      set net [get_nets -of_objects $pin]
    } else {
      set net [get_nets -quiet $name]
    }
    if {$net == "" || [dict exists $slew_nets [get_full_name $net]]} {
      continue
    }

    # Classify by driver and loads
    set class timed
    set driver [get_pins -quiet -of_objects $net -filter "direction == output"]
    if {[dict exists $reset_nets [get_full_name $net]]} {
      set class reset
    } elseif {$driver != "" &&
              [string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
      set class tie
    } else {
      foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
        if {[string match fake* [get_property [get_cells -of_objects $load] ref_name]] &&
            [string match wmask_in* [get_property $load name]]} {
          set class write-mask
          break
        }
      }
    }
    dict set slew_nets [get_full_name $net] $class
    puts "slew over the limit, $class: [get_full_name $net]"
    if {$class != "timed"} {
      set_false_path -through $net
    }
  }
} elseif {$stage != "synth"} {
  read_verilog $::env(RESULTS_DIR)/6_final.v
  link_design $::env(DESIGN_NAME)
  # A routed unit can be timed again against the SDC of the working tree (make pnr-sta).
  if {[info exists ::env(RK_SDC)] && $::env(RK_SDC) != ""} {
    read_sdc $::env(RK_SDC)
  } else {
    read_sdc $::env(RESULTS_DIR)/6_final.sdc
  }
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
if {$stage == "synth" && !$power_only} {
  set counts [dict create tie 0 reset 0 write-mask 0 timed 0]
  dict for {net class} $slew_nets {
    dict incr counts $class
  }
  puts [format "slew exception: %d tie, %d reset and %d write-mask nets untimed, %d other nets timed" \
    {*}[dict values $counts]]
  puts [format "without the exception: slow setup %s, slow hold %s, fast setup %s, fast hold %s ps" \
    {*}$raw_slacks]
}

# SLACK
if {!$power_only} {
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

  # CLOCK TREE
  # Ports are timed against the clock at a reference flop of the unit, and the top balances the
  # reference flops of all units. Every port path is timed to or from its own flop on the propagated
  # tree, so the spread of the unit's tree costs slack here but hides nothing, and it is reported
  # only. The run fails when the reference has no clock arrival, because the integrator's figure is
  # the reference's insertion delay.
  if {$stage != "synth"} {
    set sdc_copy [file join [file dirname $::env(RESULTS_DIR)] sta_written.sdc]
    write_sdc $sdc_copy
    set sdc_file [open $sdc_copy]
    set sdc_text [read $sdc_file]
    close $sdc_file
    set reference none
    # A pin name with brackets is written in braces
    if {![regexp -- {-reference_pin \[get_pins \{([^\}]+)\}\]} $sdc_text -> reference] &&
        ![regexp -- {-reference_pin \[get_pins ([^\]\s]+)\]} $sdc_text -> reference]} {
      puts "clock tree: no reference pin in the SDC"
      set met 0
    }
    regsub -all {[^A-Za-z0-9_]} $reference {\\&} reference_pattern
    set launch_ports [delete_from_list [all_inputs] [get_ports i_clk]]
    foreach corner {slow fast} {
      sta::redirect_string_begin
      report_clock_latency -scenes $corner -digits 1
      set text [sta::redirect_string_end]
      puts "clock latency at the $corner corner"
      puts $text
      if {![regexp {\n\s*([0-9.]+)\s+([0-9.]+) latency\n\s*([0-9.]+) skew} $text -> earliest latest skew]} {
        puts "clock tree $corner: no latency report"
        set met 0
        continue
      }

      # The reference's clock arrival is read from the launch of an input path, early and late.
      set reference_latency {}
      foreach check {min max} {
        sta::redirect_string_begin
        report_checks -scenes $corner -path_delay $check -from $launch_ports -format full_clock -digits 1
        set path [sta::redirect_string_end]
        if {$reference != "none" &&
            [regexp "\n\\s*\[-0-9.\]+\\s+(\[-0-9.\]+) \\S+ $reference_pattern" \
              $path -> arrival]} {
          lappend reference_latency $arrival
        }
      }
      if {[llength $reference_latency] != 2} {
        puts "clock tree $corner: no clock arrival at the reference $reference"
        set met 0
        continue
      }
      lassign $reference_latency reference_early reference_late
      puts [format "clock tree %s: earliest %s ps, latest %s ps, skew %s ps, reference %s at %s to %s ps" \
        $corner $earliest $latest $skew $reference $reference_early $reference_late]
    }
  }
  puts [expr {$met ? "timing: MET" : "timing: VIOLATED"}]

  # Total negative slack over both corners
  report_tns -max
  report_tns -min

  # Register paths are reported alone, apart from the port budgets.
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
}

# POWER
proc power_fail {message} {
  puts "power: FAILED, $message"
  exit 1
}

proc total_power {cells scene} {
  set sum 0.0
  foreach cell $cells {
    set sum [expr {$sum + [lindex [sta::instance_power $cell $scene] 3]}]
  }
  return $sum
}

# The flattened netlist has lost the unit names, so the clock-gated units are found from the gates.
# Their part is every flop and macro clocked by a gate, the gates themselves and the logic that feeds
# only those endpoints. Logic shared with a free-running endpoint is counted apart.
proc clock_domains {} {
  set gated_endpoints {}
  set free_endpoints {}
  set gated_cells [get_cells -quiet -filter "ref_name =~ ICG*" *]
  set gated_clock_pins {}
  foreach gate $gated_cells {
    foreach pin [get_pins -of_objects [get_nets -of_objects [get_pins [get_full_name $gate]/GCLK]]] {
      if {[get_property $pin direction] == "input"} {
        lappend gated_clock_pins [get_full_name $pin]
      }
    }
  }
  set gated_sinks [dict create]
  foreach name $gated_clock_pins {
    dict set gated_sinks [file dirname $name] 1
  }
  foreach cell [get_cells *] {
    set ref [get_property $cell ref_name]
    if {![string match DFF* $ref] && ![string match fake* $ref]} {
      continue
    }
    set data_pins {}
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if {![get_property $pin is_clock]} {
        lappend data_pins $pin
      }
    }
    if {[dict exists $gated_sinks [get_full_name $cell]]} {
      lappend gated_cells $cell
      lappend gated_endpoints {*}$data_pins
    } else {
      lappend free_endpoints {*}$data_pins
    }
  }
  set gated_cone [dict create]
  foreach cell [get_fanin -to $gated_endpoints -only_cells -flat] {
    dict set gated_cone [get_full_name $cell] $cell
  }
  set free_cone [dict create]
  foreach cell [get_fanin -to $free_endpoints -only_cells -flat] {
    dict set free_cone [get_full_name $cell] 1
  }
  set shared_cells {}

  # The cones reach the ports, which get_fanin returns as the top instance. It carries the power of
  # the whole design and is skipped.
  dict unset gated_cone ""
  dict for {name cell} $gated_cone {
    set ref [get_property $cell ref_name]
    if {[string match DFF* $ref] || [string match fake* $ref] || [string match ICG* $ref]} {
      continue
    }
    if {[dict exists $free_cone $name]} {
      lappend shared_cells $cell
    } else {
      lappend gated_cells $cell
    }
  }
  return [list $gated_cells $shared_cells]
}

# The simulation dumps the nets of the netlist. read_vcd takes pins, so every pin is written on the
# variable of its net by vcd_pins.py, which also measures the clock period of the dump.
set vcd_pins_script [file normalize [file join [file dirname [info script]] ../../dv/gls/vcd_pins.py]]

proc write_pin_map {path} {
  set out [open $path w]
  foreach pin [get_pins -hierarchical *] {
    if {[get_property $pin direction] == "internal"} {
      continue
    }
    set net [$pin net]
    if {$net != "NULL"} {
      puts $out "[get_full_name $pin]\t[get_full_name $net]"
    }
  }
  foreach port [get_ports *] {
    puts $out "[get_full_name $port]\t[get_full_name $port]"
  }
  close $out
}

if {[info exists ::env(RK_POWER_VCD)] && $::env(RK_POWER_VCD) != ""} {
  set vcd $::env(RK_POWER_VCD)
  if {![file readable $vcd]} {
    power_fail "cannot read $vcd"
  }
  set scope $::env(RK_POWER_SCOPE)
  set clock [lindex [all_clocks] 0]
  set clock_port [get_full_name [lindex [get_property $clock sources] 0]]
  set sdc_period [get_property $clock period]

  # PIN ACTIVITY
  set stem [file rootname [file rootname $vcd]]
  set pin_map $stem.pin_map.txt
  set pin_vcd $stem.pins.vcd.gz
  set pin_log $stem.pins.log
  write_pin_map $pin_map
  set translate "gzip -dc [list $vcd] | python3 [list $vcd_pins_script]\
    --map [list $pin_map] --scope [list [string map {/ .} $scope]] --clock [list $clock_port]\
    | gzip -1 > [list $pin_vcd]"
  set translate_failed [catch {exec bash -o pipefail -c $translate 2> $pin_log} message]
  set log_file [open $pin_log]
  set pin_text [read $log_file]
  close $log_file
  puts -nonewline $pin_text
  if {$translate_failed} {
    power_fail "vcd_pins.py: $message"
  }

  # Toggle rates are taken per second of simulated time, so the VCD clock must run at the SDC period.
  # The period is the dump length over the clock edges, so a dump that starts or ends between edges
  # misses by up to one cycle in the length of the dump. A miss over 0.1% means a wrong tick.
  if {![regexp {clock period ([0-9.eE+-]+) ps} $pin_text -> vcd_period]} {
    power_fail "no clock period measured in $vcd"
  }
  if {abs($vcd_period - $sdc_period) > 0.001 * $sdc_period} {
    power_fail "the clock period in $vcd is $vcd_period ps, not the SDC period of $sdc_period ps"
  }
  puts "power: VCD clock period $vcd_period ps against $sdc_period ps"

  sta::redirect_string_begin
  set read_failed [catch {read_vcd -scope $scope $pin_vcd} message]
  set text [sta::redirect_string_end]
  puts $text
  if {$read_failed} {
    power_fail "read_vcd: $message"
  }
  if {![regexp {Annotated ([0-9]+) pin activities} $text -> annotated] || $annotated == 0} {
    power_fail "no pin of the netlist found in $pin_vcd under $scope"
  }

  # Pins that the VCD misses get activities propagated from the ports, which would turn the figure
  # into an estimate.
  sta::redirect_string_begin
  report_activity_annotation
  set annotation [sta::redirect_string_end]
  puts $annotation
  if {![regexp {unannotated\s+([0-9]+)} $annotation -> unannotated]} {
    power_fail "no activity annotation report"
  }
  if {$unannotated > 0.01 * $annotated} {
    power_fail "$unannotated pins have no activity from $pin_vcd, $annotated have"
  }
  sta::redirect_string_begin
  report_activity_annotation -report_unannotated
  set unannotated_text [sta::redirect_string_end]
  set unannotated_file [open $stem.unannotated.txt w]
  puts -nonewline $unannotated_file $unannotated_text
  close $unannotated_file

  set keys(-scene) slow
  set scene [sta::parse_scene keys]
  report_power -scene slow
  lassign [sta::design_power $scene] internal switching leakage total
  if {![string is double -strict $total] || $total <= 0.0} {
    power_fail "report_power gave no total"
  }

  set macros [get_cells -quiet -filter "ref_name =~ fake*" *]
  lassign [clock_domains] gated shared
  set macro_power [total_power $macros $scene]
  set gated_power [total_power $gated $scene]
  set shared_power [total_power $shared $scene]
  puts [format "power: annotated pins %d, unannotated %d" $annotated $unannotated]
  puts [format "power: total %.3f mW, internal %.3f mW, switching %.3f mW, leakage %.3f mW" \
    [expr {$total * 1e3}] [expr {$internal * 1e3}] [expr {$switching * 1e3}] [expr {$leakage * 1e3}]]
  puts [format "power: macros %.3f mW (%.1f%%), %d instances" \
    [expr {$macro_power * 1e3}] [expr {100.0 * $macro_power / $total}] [llength $macros]]
  puts [format "power: clock-gated units %.3f mW (%.1f%%), %d cells" \
    [expr {$gated_power * 1e3}] [expr {100.0 * $gated_power / $total}] [llength $gated]]
  puts [format "power: logic shared with free-running flops %.3f mW (%.1f%%), %d cells" \
    [expr {$shared_power * 1e3}] [expr {100.0 * $shared_power / $total}] [llength $shared]]
}
