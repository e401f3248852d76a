[tasks]
prove
prove_two
bmc
cover
cover_wrap
wrap

# prove and prove_two are complete proofs by k-induction at depth 4, at one and two lanes. bmc
# leaves out the induction strengthening and looks for a counterexample within 12 cycles, where
# the planted faults show. the cover tasks are bounded, cover_wrap on a ring of 17 blocks so that
# the head wraps within its depth. wrap looks for a checkpoint written as the head enters its
# block, which once freed the whole ring.
[options]
prove: mode prove
prove: depth 4
prove_two: mode prove
prove_two: depth 4
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16
cover_wrap: mode cover
cover_wrap: depth 18
wrap: mode bmc
wrap: depth 20

# bitwuzla closes the induction steps and finds the wrap case sooner, and yices runs the bounded
# tasks in a fraction of bitwuzla's time
[engines]
prove: smtbmc bitwuzla
prove_two: smtbmc bitwuzla
bmc: smtbmc yices
cover: smtbmc yices
cover_wrap: smtbmc yices
wrap: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL --top rfdr_space_mgr_formal rfdr_pkg.sv rfdr_space_mgr.sv rfdr_space_mgr_check.sv rfdr_space_mgr_formal.sv
prove_two: read_slang -D FORMAL -G Lanes=2 --top rfdr_space_mgr_formal rfdr_pkg.sv rfdr_space_mgr.sv rfdr_space_mgr_check.sv rfdr_space_mgr_formal.sv
bmc: read_slang -D FORMAL -D BOUNDED --top rfdr_space_mgr_formal rfdr_pkg.sv rfdr_space_mgr.sv rfdr_space_mgr_check.sv rfdr_space_mgr_formal.sv
cover: read_slang -D FORMAL -D BOUNDED --top rfdr_space_mgr_formal rfdr_pkg.sv rfdr_space_mgr.sv rfdr_space_mgr_check.sv rfdr_space_mgr_formal.sv
cover_wrap: read_slang -D FORMAL -D BOUNDED -G LogBlocks=17 --top rfdr_space_mgr_formal rfdr_pkg.sv rfdr_space_mgr.sv rfdr_space_mgr_check.sv rfdr_space_mgr_formal.sv
wrap: read_slang -D FORMAL -D BOUNDED -G LogBlocks=17 -G WrapCase=1 --top rfdr_space_mgr_formal rfdr_pkg.sv rfdr_space_mgr.sv rfdr_space_mgr_check.sv rfdr_space_mgr_formal.sv
prep -top rfdr_space_mgr_formal

[files]
../../rtl/rfdr_pkg.sv
../../rtl/rfdr_space_mgr.sv
rfdr_space_mgr_check.sv
rfdr_space_mgr_formal.sv
