class rfdr_env;
  virtual rfdr_sys_if sys;
  longint unsigned seed;
  rfdr_rand rng;
  rfdr_host_mem mem;
  rfdr_flash_lane lanes[MaxLanes];
  rfdr_apb_driver apb;
  rfdr_scoreboard sb;
  rfdr_cq_monitor cqmon;
  rfdr_ring_driver fw;
  rfdr_ref_checker model;
  bit stop_traffic;
  int unsigned traffic_running;

  function new(virtual rfdr_sys_if sys, virtual rfdr_apb_if apb_vif, virtual rfdr_axi_if axi_vif,
               virtual rfdr_flash_if flash0, virtual rfdr_flash_if flash1,
               virtual rfdr_flash_if flash2, virtual rfdr_flash_if flash3, longint unsigned seed);
    this.sys = sys;
    this.seed = seed;
    rng = new(seed, 3);
    mem = new(axi_vif, seed);
    lanes[0] = new(flash0, 0, seed);
    lanes[1] = new(flash1, 1, seed);
    lanes[2] = new(flash2, 2, seed);
    lanes[3] = new(flash3, 3, seed);
    apb = new(apb_vif);
    sb = new(mem);
    cqmon = new(mem, sb);
    mem.observers.push_back(cqmon);
    fw = new(sys, apb, mem, sb, cqmon, seed);
    model = new(mem, lanes);
    sb.checkers.push_back(model);
  endfunction

  task start();
    fork
      mem.run();
      lanes[0].run();
      lanes[1].run();
      lanes[2].run();
      lanes[3].run();
      apb.monitor();
      fw.poll();
    join_none
  endtask

  function void set_erase_cycles(int unsigned cycles);
    foreach (lanes[i]) lanes[i].erase_cycles = cycles;
  endfunction

  // rst_ni falls right after a clock edge and rises so that the next edge is the first one out of reset.
  // A power cut is the same event for the block and the lanes: the lanes tear what they are doing.
  task reset(int unsigned cycles = 8);
    apb.bus.get(1);
    apb.generation++;
    fw.down();
    sys.rst_ni <= 1'b0;
    sb.reset();
    repeat (cycles) @(posedge sys.clk_i);
    sys.rst_ni <= 1'b1;
    apb.bus.put(1);
  endtask

  task power_cut(int unsigned cycles = 16);
    rfdr_log::info("power cut");
    sample_cut();
    reset(cycles);
  endtask

  function void sample_cut();
    bit programming;
    bit erasing;
    foreach (lanes[i]) begin
      programming |= lanes[i].program_active;
      erasing |= lanes[i].erase_active;
    end
    rfdr_coverage::get().cut(programming, erasing);
  endfunction

  task idle(int unsigned cycles);
    repeat (cycles) @(posedge sys.clk_i);
  endtask

  task wait_until(longint unsigned cycle);
    while (rfdr_log::now() < cycle) @(posedge sys.clk_i);
  endtask

  function void check_lanes_quiet();
    foreach (lanes[i]) begin
      if (lanes[i].program_active || lanes[i].erase_active || lanes[i].reads.size() != 0)
        rfdr_log::error($sformatf("lane %0d busy while the log reads quiesced", i));
    end
  endfunction

  function void report();
    rfdr_log::info($sformatf(
                   "host: %0d read bursts (%0d returned out of order), %0d write bursts, %0d error beats",
                   mem.read_bursts,
                   mem.reordered,
                   mem.write_bursts,
                   mem.read_error_beats
                   ));
    foreach (lanes[i]) begin
      if (lanes[i].programs || lanes[i].page_reads || lanes[i].erases)
        rfdr_log::info($sformatf(
                       "lane %0d: %0d programs, %0d reads, %0d erases, %0d torn",
                       i,
                       lanes[i].programs,
                       lanes[i].page_reads,
                       lanes[i].erases,
                       lanes[i].tears
                       ));
    end
    rfdr_log::info($sformatf("sb: %0d completions", sb.completions));
    if (rfdr_log::verbose) begin
      foreach (lanes[i]) begin
        string pages;
        pages = "";
        foreach (lanes[i].store[k]) pages = {pages, $sformatf(" %0d/%0d", k >> 16, k[7:0])};
        rfdr_log::info($sformatf("lane %0d pages:%s", i, pages));
      end
    end
  endfunction
endclass
