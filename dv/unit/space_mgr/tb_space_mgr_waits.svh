  task automatic cycles(input int count);
    repeat (count) @(negedge clk_i);
  endtask

  task automatic wait_idle();
    int limit;
    limit = 0;
    while (!idle_o && limit < 5000) begin
      cycles(1);
      limit++;
    end
    if (!idle_o) fail("space manager never idle");
  endtask
