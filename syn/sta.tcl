set top $::env(RFDR_TOP)
set build $::env(RFDR_BUILD)

read_liberty $::env(RFDR_STDCELL_LIB)
foreach lib $::env(RFDR_SRAM_LIBS) {
  read_liberty $lib
}
read_verilog $build/netlist.v
link_design $top
read_sdc $::env(RFDR_SDC)

# data pins only, because resets are not buffered before placement
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -group_path_count 10 -fields {slew cap fanout} -digits 3 \
  > $build/timing_setup.txt
report_checks -path_delay min -group_path_count 5 -digits 3 > $build/timing_hold.txt
check_setup -verbose > $build/check_setup.txt

set setup_slack [worst_slack -max]
set hold_slack [worst_slack -min]
set summary [open $build/timing_summary.txt w]
puts $summary [format "clock period        %.3f ns" [expr {[get_property [get_clocks clk] period]}]]
puts $summary [format "worst setup slack   %.3f ns" $setup_slack]
puts $summary [format "total negative setup slack %.3f ns" [total_negative_slack -max]]
puts $summary [format "worst hold slack    %.3f ns (ideal clock, before hold fixing)" $hold_slack]
close $summary
report_checks -path_delay max -digits 3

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
