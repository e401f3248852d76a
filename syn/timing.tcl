set top $::env(RFDR_TOP)
set build $::env(RFDR_BUILD)
set placed [expr {[info exists ::env(RFDR_PLACE)] && $::env(RFDR_PLACE)}]

foreach lef $::env(RFDR_LEFS) {
  read_lef $lef
}
read_liberty $::env(RFDR_STDCELL_LIB)
foreach lib $::env(RFDR_SRAM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RFDR_NETLIST)
link_design $top
read_sdc $::env(RFDR_SDC)
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# report_design_area prints to the log only and takes no redirection
proc write_area {file} {
  set out [open $file w]
  puts $out "design area [sta::format_area [rsz::design_area] 0] um2"
  close $out
}

# Before placement the reset tree is not buffered, so only data pins are timed. After placement
# and repair_design the release of the reset is timed too (recovery and removal).
set sta_recovery_removal_checks_enabled $placed

if {$placed} {
  set_thread_count $::env(RFDR_THREADS)

  # floorplan, with the macros placed among the cells by the mixed-size global placement
  initialize_floorplan -utilization $::env(RFDR_UTILIZATION) -aspect_ratio 1.0 -core_space 20 \
    -site CoreSite
  source $::env(RFDR_TRACKS)
  source $::env(RFDR_WIRE_RC)

  # Synthesis leaves one tie cell for each constant, across the whole die, and the timer passes
  # its slew of hundreds of ns on through every gate with a tied input. The layout flow gives
  # every load its own tie cell in the floorplan, so this estimate does the same.
  foreach {cell port} {sg13g2_tielo L_LO sg13g2_tiehi L_HI} {
    set library [get_name [get_property [lindex [get_lib_cells $cell] 0] library]]
    repair_tie_fanout -separation 0 $library/$cell/$port
  }

  # Cells first, then the pins next to their cells, then cells again against the buffered pins.
  # The second placement is timing-driven, as in the layout flow. Placed by wire length alone,
  # weak gates of unchanged paths stretched over long wires and the worst slack moved by several
  # ns from one revision to the next.
  global_placement -skip_io -density $::env(RFDR_DENSITY)
  place_pins -hor_layers Metal3 -ver_layers Metal2
  buffer_ports
  global_placement -density $::env(RFDR_DENSITY) -timing_driven
  estimate_parasitics -placement
  write_area $build/area_placed.txt
}

set unrepaired_slack [worst_slack -max]

# The first pass sizes its new buffers against wires estimated before they existed, and in the
# whole block it left slew violations on long fanout chains and macro inputs. A second pass on
# the estimate taken after the first repairs them, as the layout flow repairs again later.
set first_pass_violations 0
if {$placed} {
  repair_design
  estimate_parasitics -placement
  set first_pass_violations [expr {[sta::max_slew_violation_count] +
    [sta::max_capacitance_violation_count] + [sta::max_fanout_violation_count]}]
  if {$first_pass_violations > 0} {
    repair_design
    estimate_parasitics -placement
  }
} else {
  # buffer trees are built from fanout and pin load alone, because nothing is placed yet, and
  # wires are not modelled, so this slack is an upper bound on what layout will reach
  repair_design -pre_placement
}
write_area $build/area_repaired.txt

report_checks -path_delay max -group_path_count 20 -fields {slew cap fanout} -digits 3 \
  > $build/timing_setup.txt
report_checks -path_delay min -group_path_count 5 -digits 3 > $build/timing_hold.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $build/design_rules.txt
check_setup -verbose > $build/check_setup.txt

# worst path to every endpoint, with its stage count and largest stage delay after the launch
set failing 0
set endpoints [open $build/endpoints.tsv w]
puts $endpoints "slack\tarrival\tstages\tmax_stage\tmax_stage_pin\tstartpoint\tendpoint"
foreach path_end [find_timing_paths -path_delay max -group_path_count 1000000 \
                    -endpoint_path_count 1 -sort_by_slack] {
  set stages 0
  set max_stage 0.0
  set max_stage_pin ""
  set previous ""
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if {[get_property $pin direction] eq "output"} {
      incr stages
    }
    if {$previous ne "" && $arrival - $previous > $max_stage} {
      set max_stage [expr {$arrival - $previous}]
      set max_stage_pin [get_full_name $pin]
    }
    set previous $arrival
  }
  if {[get_property $path_end slack] < 0} {
    incr failing
  }
  puts $endpoints [format "%.3f\t%.3f\t%d\t%.3f\t%s\t%s\t%s" \
    [get_property $path_end slack] $previous $stages $max_stage $max_stage_pin \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
close $endpoints

set setup_slack [worst_slack -max]
set hold_slack [worst_slack -min]

# the release of the reset, on its own
proc async_slack {min_max} {
  set paths [find_timing_paths -path_group asynchronous -path_delay $min_max -group_path_count 1]
  if {[llength $paths] == 0} {
    return ""
  }
  return [get_property [lindex $paths 0] slack]
}
if {$placed} {
  set recovery_slack [async_slack max]
  set removal_slack [async_slack min]
  if {$recovery_slack eq "" || $removal_slack eq ""} {
    puts "no recovery or removal check was timed"
    exit 1
  }
}

# get_nets takes no port, so the net of a port is found through its block terminal, whose name
# is escaped as a pattern already
proc port_net {port} {
  set name [get_full_name $port]
  foreach term_name [list $name [string map {[ \\[ ] \\]} $name]] {
    set term [[ord::get_db_block] findBTerm $term_name]
    if {$term ne "NULL" && [$term getNet] ne "NULL"} {
      return [get_nets -quiet [[$term getNet] getName]]
    }
  }
  return ""
}

# driver of a net, an input port or an output pin
proc net_driver {net} {
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    return $pin
  }
  foreach port [get_ports -quiet -of_objects $net -filter "direction == input"] {
    return $port
  }
  return ""
}

# Buffers and inverters placed by the timing steps sit at the top with no unit in their name, so
# the unit of a violation is taken from the first cell behind them.
proc unit_driver {driver} {
  for {set step 0} {$step < 64} {incr step} {
    if {$driver eq "" || [sta::object_type $driver] ne "Pin"} {
      return $driver
    }
    set cell [get_cells -of_objects $driver]
    set library_cell [get_lib_cells -of_objects $cell]
    if {[string first . [get_full_name $cell]] >= 0 ||
        !([get_property $library_cell is_buffer] || [get_property $library_cell is_inverter])} {
      return $driver
    }
    set input [get_pins -of_objects $cell -filter "direction == input"]
    set driver [net_driver [get_nets -of_objects [lindex $input 0]]]
  }
  return $driver
}

# One row per violation, with its net, driver and load count. Violations on nets driven by a tie
# cell are counted apart, because those nets are constants and carry no transition that could
# reach a timing check.
set kinds {"max slew" slew "max capacitance" load "max fanout" fanout}
set columns {slew Slew load Cap fanout Fanout}
set rule_problems {}
set violations 0
set tie_violations 0
array set parsed {slew 0 load 0 fanout 0}
array set sections {slew 0 load 0 fanout 0}
set kind ""
set rules [open $build/design_rules.txt]
set rows [open $build/design_rules.tsv w]
puts $rows "kind\tpin\tlimit\tvalue\tslack\tnet\tdriver\tdriver_cell\tloads\tunit_driver\ttied"
set line_number 0
while {[gets $rules line] >= 0} {
  incr line_number
  set text [string trim $line]

  # section titles and column heads
  if {$text eq "" || [regexp {^-+$} $text]} {
    continue
  }
  if {[dict exists $kinds $text]} {
    set kind [dict get $kinds $text]
    incr sections($kind)
    continue
  }
  if {$kind ne "" && [regexp "^Pin\\s+Limit\\s+[dict get $columns $kind]\\s+Slack\$" $text]} {
    continue
  }

  # violation row
  if {$kind eq "" ||
      ![regexp {^(\S+)\s+(\S+)\s+(\S+)(?:\s+(\S+))?\s+\(VIOLATED\)$} $text -> name limit value slack] ||
      ![string is double -strict $limit] || ![string is double -strict $value] ||
      ($slack ne "" && ![string is double -strict $slack])} {
    lappend rule_problems "design_rules.txt line $line_number cannot be read: $text"
    continue
  }
  # A fanout one over its limit is printed with its slack field left empty, so the slack is
  # taken from the limit and the load count. Any other empty slack fails the line.
  if {$slack eq ""} {
    if {$kind ne "fanout"} {
      lappend rule_problems "design_rules.txt line $line_number has no slack: $text"
      continue
    }
    set slack [expr {$limit - $value}]
  }
  incr parsed($kind)
  # the name as printed finds macro bus bits, the escaped one a flop named with an index
  set object {}
  foreach pattern [list $name [string map {[ \\[ ] \\] * \\* ? \\?} $name]] {
    if {[llength $object] != 1} {
      set object [get_pins -quiet $pattern]
    }
    if {[llength $object] != 1} {
      set object [get_ports -quiet $pattern]
    }
  }
  if {[llength $object] != 1} {
    lappend rule_problems "design rule pin $name not found"
    continue
  }
  if {[sta::object_type $object] eq "Port"} {
    set net [port_net $object]
  } else {
    set net [get_nets -of_objects $object]
  }
  if {[llength $net] != 1} {
    lappend rule_problems "design rule pin $name has no net"
    continue
  }
  set driver [net_driver $net]
  set driver_cell "(port)"
  set tied 0
  if {$driver ne "" && [sta::object_type $driver] eq "Pin"} {
    set driver_cell [get_property [get_cells -of_objects $driver] ref_name]
    set tied [string match sg13g2_tie* $driver_cell]
  }
  set loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
  incr loads [llength [get_ports -quiet -of_objects $net -filter "direction == output"]]
  set source [unit_driver $driver]
  puts $rows [join [list $kind $name $limit $value $slack [get_full_name $net] \
    [expr {$driver eq "" ? "(none)" : [get_full_name $driver]}] $driver_cell $loads \
    [expr {$source eq "" ? "(none)" : [get_full_name $source]}] $tied] "\t"]
  if {$tied} {
    incr tie_violations
  } else {
    incr violations
  }
}
close $rules
close $rows

# the list must hold every violation that the timer counts
foreach {kind count} [list slew [sta::max_slew_violation_count] \
                        load [sta::max_capacitance_violation_count] \
                        fanout [sta::max_fanout_violation_count]] {
  set title [lindex $kinds [expr {[lsearch -exact $kinds $kind] - 1}]]
  if {$count > 0 && $sections($kind) == 0} {
    lappend rule_problems "design_rules.txt has no $title section, the timer counts $count"
  } elseif {$sections($kind) > 1} {
    lappend rule_problems "design_rules.txt has $sections($kind) $title sections"
  }
  if {$parsed($kind) != $count} {
    lappend rule_problems "design rule list has $parsed($kind) $kind violations, the timer counts $count"
  }
}
set negative_slack [total_negative_slack -max]

# Sizing and buffering for timing, as the layout flow does after clock tree synthesis, shows how
# much of the loss is wire that the flow repairs and how much is logic depth. It is reported for
# reference only, and the check stays on the slack after repair_design.
if {$placed} {
  repair_timing -setup -setup_margin 0
  estimate_parasitics -placement
  report_checks -path_delay max -group_path_count 20 -fields {slew cap fanout} -digits 3 \
    > $build/timing_setup_repair_timing.txt
  set repaired_slack [worst_slack -max]
  set repaired_negative_slack [total_negative_slack -max]
  set repaired_failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 \
                                   -endpoint_path_count 1 -slack_max 0]]
}

set summary [open $build/timing_summary.txt w]
if {$placed} {
  puts $summary "after global placement with estimated wire parasitics"
} else {
  puts $summary "before placement, wires not modelled"
}
puts $summary [format "clock period        %.3f ns" [get_property [get_clocks clk] period]]
puts $summary [format "worst setup slack   %.3f ns" $setup_slack]
puts $summary [format "total negative setup slack %.3f ns" $negative_slack]
puts $summary [format "failing endpoints   %d" $failing]
puts $summary [format "worst hold slack    %.3f ns (ideal clock, before hold fixing)" $hold_slack]
puts $summary [format "worst setup slack before repair_design %.3f ns" $unrepaired_slack]
puts $summary [format "slew, load and fanout violations left by repair_design %d" $violations]
if {$placed} {
  puts $summary [format "worst recovery slack %.3f ns (counted in the setup figures above)" \
    $recovery_slack]
  puts $summary [format "worst removal slack %.3f ns (ideal clock)" $removal_slack]
}
if {$placed} {
  puts $summary [format "the same after its first pass, tie cells included %d" $first_pass_violations]
}
puts $summary [format "the same on constant nets from tie cells, not counted above %d" $tie_violations]
if {$placed} {
  puts $summary [format "for reference, after repair_timing: worst %.3f ns, total %.3f ns, %d failing" \
    $repaired_slack $repaired_negative_slack $repaired_failing]
}
close $summary

# the list is written whole or the run fails
if {$rule_problems ne ""} {
  puts [join $rule_problems "\n"]
  exit 1
}

set problems [string trim [read [open $build/check_setup.txt]]]
if {$problems ne ""} {
  puts "timing setup is incomplete, see $build/check_setup.txt"
  exit 1
}
if {$setup_slack < 0} {
  puts "negative setup slack: $setup_slack ns"
  exit 1
}
exit 0
