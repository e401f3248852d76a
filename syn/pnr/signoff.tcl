# figures for the sign-off check, from the routed design with extracted parasitics
set report [open $::env(REPORTS_DIR)/rfdr_signoff.rpt w]

# the extra hold margin on the macros' clock pins steered hold repair only, so sign-off is at the sdc
set macro_cells [get_cells -hierarchical -quiet -filter "is_memory"]
if {[llength $macro_cells] > 0} {
  unset_clock_uncertainty -hold [get_pins -of_objects $macro_cells -filter "is_clock"]
}

# setup and hold include the release of the reset, which is also given on its own; a unit with
# no reset pin would have no such path, and every unit has one
set sta_recovery_removal_checks_enabled 1
proc async_slack {corner min_max} {
  set paths [find_timing_paths -path_group asynchronous -corner $corner -path_delay $min_max \
               -group_path_count 1]
  if {[llength $paths] == 0} {
    error "no recovery or removal path at the $corner corner"
  }
  return [get_property [lindex $paths 0] slack]
}
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %.3f" $corner [worst_slack -corner $corner -max]]
  puts $report [format "corner %s hold %.3f" $corner [worst_slack -corner $corner -min]]
  puts $report [format "corner %s recovery %.3f" $corner [async_slack $corner max]]
  puts $report [format "corner %s removal %.3f" $corner [async_slack $corner min]]
}

# the ports are timed against the clock at one register (see the sdc), so the spread of the tree
# around that register is the error of the port constraints; the written sdc names the pin, and it
# is found here again as the sdc chose it. With two corners the latest arrivals are the slow
# corner's and the earliest the fast corner's.
set io_reference {}
set tree_earliest 1e9
set tree_latest -1e9
foreach pin [all_registers -clock_pins] {
  lappend io_reference [get_full_name $pin]
  set tree_earliest [expr {min($tree_earliest, [get_property $pin arrival_min_rise])}]
  set tree_latest [expr {max($tree_latest, [get_property $pin arrival_max_rise])}]
}
set io_reference_pin [get_pins [lindex [lsort $io_reference] 0]]
puts $report [format "clock tree latency fast earliest %.3f" $tree_earliest]
puts $report [format "clock tree latency slow latest %.3f" $tree_latest]
puts $report [format "io reference latency fast %.3f" [get_property $io_reference_pin arrival_min_rise]]
puts $report [format "io reference latency slow %.3f" [get_property $io_reference_pin arrival_max_rise]]

# cells by kind, fill and decap cells counted apart
set cells 0
set macros 0
set physical 0
set cell_area 0.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] in {CORE_SPACER CORE_ANTENNACELL CORE_WELLTAP ENDCAP}
            || [string match sg13g2_decap_* [$master getName]]
            || [string match sg13g2_fill_* [$master getName]]} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $report "cells $cells"
puts $report [format "cell area %.1f" $cell_area]
puts $report "macros $macros"
puts $report "fill and decap cells $physical"

# a signal net with more than one pin and no wire is unrouted
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "routed nets $routed"
puts $report "unrouted nets $unrouted"

set core [$block getCoreArea]
puts $report [format "core %.1f x %.1f" [expr {double([$core dx]) / $dbu}] \
  [expr {double([$core dy]) / $dbu}]]
close $report
