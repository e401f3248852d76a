// The mutant opens every lane gate out of reset. With no pass active a closed gate opens a cycle
// later unless start_lanes_i closes it in both copies, and the outputs, which are held equal with
// the relation, keep an open gate off a lane queue that holds a word.
assign relation = gold.gate_q == gate.gate_q || !gold.active_q;
