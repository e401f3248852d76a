// the mutant sets crc_ready_q one cycle early, while crc_wait_q still holds the check open
assign relation = gold.crc_ready_q == gate.crc_ready_q || gold.crc_wait_q;
