[tasks]
prove
cover
rule
rule_cover

# the proof covers every ring size the CQ_SIZE register takes (1 to 32768 entries), the covers
# stop at 4 entries so that a full ring and a third lap fit in 24 cycles
[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
rule: mode prove
rule: depth 8
rule_cover: mode cover
rule_cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -G MaxSizeLog2=15 --top rfdr_rings_formal rfdr_pkg.sv rfdr_fifo.sv rfdr_rings.sv rfdr_formal_reset.sv rfdr_rings_formal.sv
cover: read_slang -D FORMAL -G MaxSizeLog2=2 --top rfdr_rings_formal rfdr_pkg.sv rfdr_fifo.sv rfdr_rings.sv rfdr_formal_reset.sv rfdr_rings_formal.sv
rule: read_slang -D FORMAL -D RING_MOVE_RULE -G MaxSizeLog2=15 --top rfdr_rings_formal rfdr_pkg.sv rfdr_fifo.sv rfdr_rings.sv rfdr_formal_reset.sv rfdr_rings_formal.sv
rule_cover: read_slang -D FORMAL -D RING_MOVE_RULE -G MaxSizeLog2=2 --top rfdr_rings_formal rfdr_pkg.sv rfdr_fifo.sv rfdr_rings.sv rfdr_formal_reset.sv rfdr_rings_formal.sv
prep -top rfdr_rings_formal

[files]
../../rtl/rfdr_pkg.sv
../../rtl/rfdr_fifo.sv
../../rtl/rfdr_rings.sv
rfdr_formal_reset.sv
rfdr_rings_formal.sv
