// cur_end_q is loaded as a stripe leaves the idle state and is read only while the stripe waits
// to start its program
localparam int unsigned Idle = gold.StIdle;

assign relation = gold.state_q == Idle || gold.cur_end_q == gate.cur_end_q;
