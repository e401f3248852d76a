// The mutant opens every lane gate out of reset. With no pass active a closed gate opens a cycle
// later unless start_lanes_i closes it in both copies. The outputs are asserted with the relation,
// which rules out a gate that differs on a lane queue holding a word.
assign relation = gold.gate_q == gate.gate_q || !gold.active_q;
