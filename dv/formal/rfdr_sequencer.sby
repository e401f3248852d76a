[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top rfdr_sequencer_formal rfdr_pkg.sv rfdr_sequencer_pkg.sv rfdr_fifo.sv rfdr_skid.sv rfdr_sequencer_stream.sv rfdr_sequencer_command.sv rfdr_sequencer_dispatch.sv rfdr_sequencer.sv rfdr_sequencer_formal.sv
prep -top rfdr_sequencer_formal

[files]
../../rtl/rfdr_pkg.sv
../../rtl/rfdr_sequencer_pkg.sv
../../rtl/rfdr_fifo.sv
../../rtl/rfdr_skid.sv
../../rtl/rfdr_sequencer_stream.sv
../../rtl/rfdr_sequencer_command.sv
../../rtl/rfdr_sequencer_dispatch.sv
../../rtl/rfdr_sequencer.sv
rfdr_sequencer_formal.sv
