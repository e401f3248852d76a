[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top rfdr_barrier_tracker_formal rfdr_pkg.sv rfdr_barrier_tracker.sv rfdr_barrier_tracker_formal.sv
prep -top rfdr_barrier_tracker_formal

[files]
../../rtl/rfdr_pkg.sv
../../rtl/rfdr_barrier_tracker.sv
rfdr_barrier_tracker_formal.sv
