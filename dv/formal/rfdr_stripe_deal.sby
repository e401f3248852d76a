[tasks]
prove_1 prove one
prove_2 prove two
prove_3 prove three
prove_4 prove four
cover_1 cover one
cover_2 cover two
cover_3 cover three
cover_4 cover four

# the prove tasks are complete proofs by k-induction at depth 2; the cover tasks are bounded at
# 32 cycles
[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 32

# bitwuzla closes the induction step in under a minute where yices takes over a quarter of an
# hour
[engines]
smtbmc bitwuzla

[script]
one: read_slang -D FORMAL -G Lanes=1 --top rfdr_stripe_deal_formal rfdr_pkg.sv rfdr_fifo.sv rfdr_stripe_size.sv rfdr_stripe_deal.sv rfdr_stripe_deal_formal.sv
two: read_slang -D FORMAL -G Lanes=2 --top rfdr_stripe_deal_formal rfdr_pkg.sv rfdr_fifo.sv rfdr_stripe_size.sv rfdr_stripe_deal.sv rfdr_stripe_deal_formal.sv
three: read_slang -D FORMAL -G Lanes=3 --top rfdr_stripe_deal_formal rfdr_pkg.sv rfdr_fifo.sv rfdr_stripe_size.sv rfdr_stripe_deal.sv rfdr_stripe_deal_formal.sv
four: read_slang -D FORMAL -G Lanes=4 --top rfdr_stripe_deal_formal rfdr_pkg.sv rfdr_fifo.sv rfdr_stripe_size.sv rfdr_stripe_deal.sv rfdr_stripe_deal_formal.sv
prep -top rfdr_stripe_deal_formal

[files]
../../rtl/rfdr_pkg.sv
../../rtl/rfdr_fifo.sv
../../rtl/rfdr_stripe_size.sv
../../rtl/rfdr_stripe_deal.sv
rfdr_stripe_deal_formal.sv
