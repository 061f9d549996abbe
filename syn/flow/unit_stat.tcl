# Cells and area per unit. The flow flattens before mapping, so the units are mapped again here
# with their hierarchy kept, from the same elaborated design and the same libraries and dont-use list.
yosys -import
source $::env(RK_VARS)

set lib_args {}
foreach lib $::env(LIB_FILES) {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $::env(DONT_USE_CELLS) {
  lappend dont_use_args -dont_use $cell
}

# MAPPING
read_liberty -overwrite -setattr liberty_cell -lib {*}$::env(LIB_FILES)
read_rtlil $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil
hierarchy -check -top $::env(DESIGN_NAME)
synth -top $::env(DESIGN_NAME) -noabc
dfflibmap {*}$lib_args {*}$dont_use_args
opt
abc {*}$lib_args {*}$dont_use_args
opt_clean -purge

# TABLE
# Yosys prints the top and its units at one indent, and every further level two spaces deeper.
set text [tee -q -s result.string stat -hierarchy {*}$lib_args -top $::env(DESIGN_NAME)]
set raw [open $::env(REPORTS_DIR)/synth_units_stat.txt w]
puts $raw $text
close $raw

# The tree prints areas to three digits, so each area is taken from its own module summary.
set rows {}
set in_tree 0
foreach line [split $text "\n"] {
  if {[regexp {Chip area for module '\\(\S+)': ([0-9.]+)} $line -> name area]} {
    set module_area($name) $area
  }
  if {[string match "=== design hierarchy ===*" $line]} {
    set in_tree 1
    continue
  }
  if {!$in_tree} {
    continue
  }
  if {[regexp {^\s+([0-9]+)\s+\S+\s+\S+\s+\S+ ( *)(\S+)$} $line -> cells indent name]} {
    set level [expr {[string length $indent] / 2 + ([llength $rows] > 0)}]
    lappend rows [list $level $name $cells]
  } elseif {[llength $rows] > 0} {
    break
  }
}

# RAM wrappers, FIFOs and clock gates are counted in their parents only.
set out [open $::env(REPORTS_DIR)/synth_units.txt w]
puts $out "Units mapped again with hierarchy kept, so the sums differ a little from the flat netlist."
puts $out [format "%-58s %10s %12s" "unit (module)" "cells" "area um2"]
foreach row $rows {
  lassign $row level name cells
  set area $module_area($name)
  set module $name
  set path $name
  regexp {^([^$]+)\$[^.]+\.(.*)$} $name -> module path
  if {$level > 3 || ($level > 0 && [regexp {^rk_(sram_|fifo|clock_gate)} $module])} {
    continue
  }
  set parent_path($level) $path
  if {$level > 1 && [string first "$parent_path([expr {$level - 1}])." $path] == 0} {
    set path [string range $path [expr {[string length $parent_path([expr {$level - 1}])] + 1}] end]
  }
  set label "[string repeat {  } $level]$path"
  if {$path != $module} {
    append label " ($module)"
  }
  puts $out [format "%-58s %10d %12.1f" $label $cells $area]
}
close $out
