# The mutant ties the macro's port-A read enable high. Port A only writes, and its read data
# output is left open, so the read register it loads has no load once the PDK's functional model
# is flattened into the wrapper.
[gold]
read_slang -D SYNTHESIS -D FUNCTIONAL --ignore-assertions --ignore-timing --top rfdr_ram_2p gold/rtl/rfdr_pkg.sv gold/rtl/rfdr_ram_2p.sv pdk/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v pdk/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_256x32_c2_bm_bist.v
prep -top rfdr_ram_2p
flatten
memory_map
opt_clean -purge

[gate]
read_slang -D SYNTHESIS -D FUNCTIONAL --ignore-assertions --ignore-timing --top rfdr_ram_2p rtl/rfdr_pkg.sv rtl/rfdr_ram_2p.sv pdk/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v pdk/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_256x32_c2_bm_bist.v
prep -top rfdr_ram_2p
flatten
memory_map
opt_clean -purge

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
