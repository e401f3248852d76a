[tasks]
bmc
cover

# The proof is bounded, because k-induction did not finish in the time a proof may take. The
# bmc task searches the first 9 cycles after reset and the cover task reaches every antecedent.
[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

# two ids keep the search within its time, with the full 256-beat ring
[script]
read_slang -D FORMAL -G Ids=2 --top rfdr_fetch_dma_formal rfdr_pkg.sv rfdr_fifo.sv rfdr_skid.sv rfdr_ram_2p_watch.sv rfdr_ram_2p.sv rfdr_fetch_dma.sv rfdr_formal_reset.sv rfdr_formal_quiet.sv rfdr_axi_burst_check.sv rfdr_fetch_dma_formal.sv
prep -top rfdr_fetch_dma_formal
cutpoint w:dut.quiet_count_q
setundef -undriven -anyseq w:*free_word

[files]
../../rtl/rfdr_pkg.sv
../../rtl/rfdr_fifo.sv
../../rtl/rfdr_skid.sv
rfdr_ram_2p_watch.sv
../../rtl/rfdr_ram_2p.sv
../../rtl/rfdr_fetch_dma.sv
rfdr_formal_reset.sv
rfdr_formal_quiet.sv
rfdr_axi_burst_check.sv
rfdr_fetch_dma_formal.sv
