[tasks]
bmc
cover

# The proof is bounded, because k-induction did not finish in the time a proof may take. The
# bmc task searches the first 11 cycles after reset and the cover task reaches every antecedent.
[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top rfdr_replay_dma_formal rfdr_pkg.sv rfdr_fifo.sv rfdr_skid.sv rfdr_replay_dma.sv rfdr_formal_reset.sv rfdr_formal_quiet.sv rfdr_axi_burst_check.sv rfdr_replay_dma_formal.sv
prep -top rfdr_replay_dma_formal
cutpoint w:dut.quiet_count_q

[files]
../../rtl/rfdr_pkg.sv
../../rtl/rfdr_fifo.sv
../../rtl/rfdr_skid.sv
../../rtl/rfdr_replay_dma.sv
rfdr_formal_reset.sv
rfdr_formal_quiet.sv
rfdr_axi_burst_check.sv
rfdr_replay_dma_formal.sv
