yosys -import

set top $::env(RFDR_TOP)
set file_list $::env(RFDR_FILELIST)
set build $::env(RFDR_BUILD)

# macros as black boxes from their timing views
foreach lib $::env(RFDR_SRAM_LIBS) {
  read_liberty -lib $lib
}

# the timing controls ignored are the default clocking blocks of the assertions
read_slang -D SYNTHESIS --ignore-assertions --ignore-timing --top $top -f $file_list
hierarchy -check -top $top
yosys proc

# the front end drives a variable that nothing assigns with x through a buffer
tee -q -o $build/buffers.txt dump t:\$buf
set undriven {}
set target ""
foreach line [split [read [open $build/buffers.txt]] "\n"] {
  if {[regexp {connect \\A (.*)$} $line -> source]} {
    set constant_x [regexp {[0-9]+'[01]*x} $source]
  } elseif {[regexp {connect \\Y (.*)$} $line -> target] && $constant_x} {
    lappend undriven $target
  }
}
set report [open $build/undriven.txt w]
puts $report [join $undriven "\n"]
close $report
if {[llength $undriven] > 0} {
  puts "undriven nets, see $build/undriven.txt:\n[join $undriven "\n"]"
  error "undriven nets found"
}

# latches, loops, undriven inputs and conflicting drivers
tee -o $build/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
opt_clean
tee -o $build/stat.txt stat
