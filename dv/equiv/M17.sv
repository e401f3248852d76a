// cur_end_q is loaded as a stripe leaves the idle state (encoded 0) and is read only while the
// stripe waits to start its program
assign relation = gold.state_q == '0 || gold.cur_end_q == gate.cur_end_q;
