// The mutant leaves first_valid_q set out of reset. In that cycle the flush ends, the fetch
// position and the second flag are still zero, so either value of the flag loads admit_pos_q
// with zero, and the flag is loaded from the flush count in the same cycle.
assign relation = gold.first_valid_q == gate.first_valid_q ||
    (!gold.second_valid_q && gold.fetch_pos_q == '0 && gold.first_flush_q == '0 &&
    gold.after_first_q == '0);
