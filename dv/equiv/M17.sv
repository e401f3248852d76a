// cur_end_q is loaded in every idle cycle and is read only outside the idle state, directly and
// through data_ready_q, which takes the seal head instead while idle
localparam int unsigned Idle = gold.StIdle;

assign relation = (gold.state_q == Idle || gold.cur_end_q == gate.cur_end_q) &&
    gold.data_ready_q == gate.data_ready_q;
