// The mutant leaves remain_q at all ones instead of zero when a group takes the rest of the pass.
// The stripe writer sizes every pass as ceil(V / 4N) groups, so only the last group can do so, and
// remain_q is loaded again before the next pass reads it. The inputs are held to that sizing.
// The start and withdraw copies that the writer registers beside start_i and withdraw_i are held
// equal to them.
assign legal = start_pass_i == start_i && start_mode_i == start_i &&
    withdraw_pass_i == withdraw_i && withdraw_lanes_i == withdraw_i &&
    start_lanes_i == (start_i ? mask_i : '0) &&
    (!start_i || (lanes_i >= 3'd1 && lanes_i <= 3'd4 &&
    (groups_i == '0 || 32'(valid_bytes_i) > 32'({lanes_i, 2'b00}) * (32'(groups_i) - 1))));
assign relation = !gold.active_q || (gold.remain_q == gate.remain_q &&
    gold.groups_left_q != '0 && gold.last_group_q == (gold.groups_left_q == 10'd1) &&
    32'(gold.remain_q) > 32'(gold.group_size) * (32'(gold.groups_left_q) - 1));
