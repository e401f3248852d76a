// cur_end_q is loaded while the writer is idle and is read only through data_ready_q, which
// follows it a cycle later and is read only while the stripe waits to start its program
localparam int unsigned Idle = gold.StIdle;
localparam int unsigned Calc = gold.StCalc;

assign relation = (gold.state_q == Idle || gold.cur_end_q == gate.cur_end_q) &&
    (gold.state_q inside {Idle, Calc} || gold.data_ready_q == gate.data_ready_q);
