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
abc -liberty $cells -D $period_ps -constr $build/abc.constr {*}$dont_use_args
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
