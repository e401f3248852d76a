yosys -import

set top $::env(RFDR_TOP)
set file_list $::env(RFDR_FILELIST)
set build $::env(RFDR_BUILD)
set cells $::env(RFDR_STDCELL_LIB)
set sram_libs $::env(RFDR_SRAM_LIBS)
set period_ps $::env(RFDR_PERIOD_PS)
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

read_liberty -lib $cells
set liberty_args [list -liberty $cells]
foreach lib $sram_libs {
  read_liberty -lib $lib
  lappend liberty_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# the timing controls ignored are the default clocking blocks of the assertions
read_slang -D SYNTHESIS --ignore-assertions --ignore-timing --keep-hierarchy --top $top -f $file_list
hierarchy -check -top $top

# one abc pass only, the timed one below, which optimises the same logic again anyway
synth -top $top -noabc

# flops named after their register, so timing reports show the rtl name, before dfflibmap
# inverts the flops that reset to one and their outputs lose the name
yosys rename -wire -suffix _reg {t:$_*DFF*}

# cell mapping per unit
dfflibmap -liberty $cells {*}$dont_use_args

# driver and load let abc buffer and size for the clock period
set constraints [open $build/abc.constr w]
puts $constraints "set_driving_cell sg13g2_buf_4"
puts $constraints "set_load 6.0"
close $constraints

# The script is yosys' own for a timed liberty mapping, except that buffer is given the library's
# fanout limit. Its default of 10 left buffers with 10 loads against the limit of 8, and
# repair_design did not split them.
set liberty [open $cells]
set max_fanout ""
regexp {default_max_fanout\s*:\s*(\d+)\s*;} [read $liberty] -> max_fanout
close $liberty
if {$max_fanout eq ""} {
  error "no default_max_fanout in $cells"
}
set script [open $build/abc.script w]
puts $script [join [list strash "&get -n" "&fraig -x" "&put" scorr dc2 dretime \
  "retime -o -D $period_ps" strash "&get -n" "&dch -f" "&nf -D $period_ps" "&put" \
  "buffer -N $max_fanout" "upsize -D $period_ps" "dnsize -D $period_ps" "stime -p"] "; "]
close $script
abc -liberty $cells -constr $build/abc.constr -script $build/abc.script {*}$dont_use_args
opt_clean

tee -o $build/area_by_unit.txt stat {*}$liberty_args
select -write $build/units.txt $top/t:rfdr_*

# flat netlist for timing, with every cell named inside its own module first so that its flat name
# keeps the unit
yosys rename -enumerate -pattern _%_ t:*
flatten
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
setundef -zero

# the same netlist with whole ports, for the gate-level testbenches
write_verilog -noattr -noexpr -nohex -nodec $build/netlist_ports.v

splitnets -ports
opt_clean -purge
check -assert
tee -o $build/area.txt stat {*}$liberty_args
write_verilog -noattr -noexpr -nohex -nodec $build/netlist.v
