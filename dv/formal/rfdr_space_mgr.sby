[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 48

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top rfdr_space_mgr_formal rfdr_pkg.sv rfdr_space_mgr.sv rfdr_space_mgr_check.sv rfdr_space_mgr_formal.sv
prep -top rfdr_space_mgr_formal

[files]
../../rtl/rfdr_pkg.sv
../../rtl/rfdr_space_mgr.sv
rfdr_space_mgr_check.sv
rfdr_space_mgr_formal.sv
