// watches the completion ring and the scan output as they land in host memory
class rfdr_cq_monitor extends rfdr_mem_observer;
  rfdr_host_mem mem;
  rfdr_scoreboard sb;
  addr_t base;
  int unsigned entries;
  bit active;
  int unsigned tail;
  bit phase;
  bit full[int unsigned];
  longint unsigned written_entries;
  longint unsigned lost_entries;
  rfdr_range_t scan_writes[$];
  int unsigned scan_open;
  longint unsigned last_scan_response;
  longint unsigned scan_done_cycle;

  function new(rfdr_host_mem mem, rfdr_scoreboard sb);
    this.mem = mem;
    this.sb  = sb;
  endfunction

  function void start(addr_t base, int unsigned size_log2);
    this.base = base;
    entries = 1 << size_log2;
    tail = 0;
    phase = 1'b1;
    full.delete();
    active = 1'b1;
  endfunction

  function void stop();
    active = 1'b0;
    scan_open = 0;
  endfunction

  function void consumed(int unsigned slot);
    full.delete(slot);
  endfunction

  function int unsigned unconsumed();
    return full.size();
  endfunction

  virtual function void written(logic [3:0] id, addr_t addr, int unsigned beats, logic [1:0] resp,
                                longint unsigned aw_cycle, longint unsigned cycle);
    addr_t first;
    first = addr & ~addr_t'(7);
    rfdr_log::debug($sformatf(
                    "host write id %0d at 0x%08x, %0d beats, resp %0d", id, addr, beats, resp));
    if (id == AxiIdScanWrite) begin
      scan_writes.push_back('{low: first, high: first + beats * 8});
      scan_open++;
      return;
    end
    if (id != AxiIdCplWrite) return;
    if (!active) begin
      rfdr_log::error($sformatf("cq: completion write to 0x%08x before the ring was set up", addr));
      return;
    end
    if (addr[3:0] != 0 || beats % 2 != 0)
      rfdr_log::error(
          $sformatf("cq: completion write at 0x%08x of %0d beats is not whole entries", addr, beats
          ));
    for (int unsigned e = 0; e < beats / 2; e++) begin
      addr_t entry;
      int unsigned slot;
      logic [31:0] word1;
      entry = first + 16 * e;
      if (entry < base || entry >= base + 16 * entries) begin
        rfdr_log::error($sformatf("cq: completion write to 0x%08x outside the ring", entry));
        continue;
      end
      slot = (entry - base) / 16;
      if (slot != tail)
        rfdr_log::error($sformatf("cq: completion written to slot %0d, expected %0d", slot, tail));
      if (full.exists(slot))
        rfdr_log::error($sformatf("cq: slot %0d overwritten before software read it", slot));
      if (resp == 2'b00) begin
        word1 = mem.read32(entry + 4);
        if (word1[31] != phase)
          rfdr_log::error(
              $sformatf("cq: slot %0d written with phase %0d, expected %0d", slot, word1[31], phase
              ));
        if (word1[27:24] == OpScan[3:0]) begin
          if (scan_open != 0 || aw_cycle <= last_scan_response)
            rfdr_log::error($sformatf(
                            "cq: scan completion issued at cycle %0d before its writes were answered (%0d open, last at %0d)",
                            aw_cycle,
                            scan_open,
                            last_scan_response
                            ));
          scan_done_cycle = cycle;
        end
        sb.landed(word1[15:0], cycle);
        full[slot] = 1'b1;
        if (full.size() >= entries - 1) rfdr_coverage::get().ring_full();
        written_entries++;
      end else begin
        lost_entries++;
      end
      tail = (tail + 1) % entries;
      if (tail == 0) phase = !phase;
    end
  endfunction

  virtual function void responded(logic [3:0] id, logic [1:0] resp, longint unsigned cycle);
    if (id == AxiIdScanWrite) begin
      if (scan_open > 0) scan_open--;
      last_scan_response = cycle;
    end
  endfunction
endclass

// figures against the requirements' targets
class rfdr_perf;
  static real ClockMhz = 96.0;
  static longint unsigned ProgramTime = ProgramCycles;

  static function real mbps(longint unsigned bytes, longint unsigned cycles);
    if (cycles == 0) return 0.0;
    return real'(bytes) * ClockMhz / real'(cycles);
  endfunction

  // payload of appends whose completion landed in the window
  static function real throughput(rfdr_scoreboard sb, longint unsigned from_cycle,
                                  longint unsigned to_cycle, int unsigned lanes, bit enforce);
    longint unsigned bytes;
    real rate;
    real target;
    foreach (sb.appended[i]) begin
      rfdr_cmd cmd;
      cmd = sb.appended[i];
      if (cmd.cq_cycle >= from_cycle && cmd.cq_cycle < to_cycle) bytes += cmd.desc.w1[15:0];
    end
    rate   = mbps(bytes, to_cycle - from_cycle);
    target = (lanes == 1) ? 170.0 : (lanes == 4 ? 600.0 : 0.0);
    rfdr_log::info($sformatf(
                   "perf: payload throughput at %0d lanes %.1f MB/s over %0d cycles (target >= %.0f MB/s)",
                   lanes,
                   rate,
                   to_cycle - from_cycle,
                   target
                   ));
    if (enforce && rate < target)
      rfdr_log::error($sformatf(
                      "perf: throughput %.1f MB/s below the %.0f MB/s target", rate, target),
                      "perf:throughput");
    return rate;
  endfunction

  // from the cover append's completion to the barrier's completion
  static function void barrier_latency(rfdr_scoreboard sb, longint unsigned from_cycle, bit loaded,
                                       int unsigned lanes, bit enforce);
    longint unsigned worst;
    longint unsigned total;
    int unsigned count;
    int unsigned over;
    longint unsigned limit;
    limit = loaded ? 2 * ProgramTime : ProgramTime + 96;
    foreach (sb.latencies[i]) begin
      if (!sb.latencies[i].durable || sb.latencies[i].at < from_cycle) continue;
      // a record longer than one stripe needs a program time per stripe and is only reported
      if (!loaded && sb.latencies[i].cover_len + RecOverhead > lanes * UnitBodyBytes) begin
        rfdr_log::info($sformatf(
                       "perf: idle barrier after a %0d-byte record took %0d cycles (spans stripes)",
                       sb.latencies[i].cover_len,
                       sb.latencies[i].cycles
                       ));
        continue;
      end
      count++;
      total += sb.latencies[i].cycles;
      if (sb.latencies[i].cycles > worst) worst = sb.latencies[i].cycles;
      if (sb.latencies[i].cycles > limit) over++;
    end
    rfdr_log::info($sformatf(
                   "perf: %s durable barrier latency at %0d lanes: %0d barriers, mean %0d, worst %0d cycles (target <= %0d)",
                   loaded ? "loaded" : "idle",
                   lanes,
                   count,
                   count ? total / count : 0,
                   worst,
                   limit
                   ));
    if (enforce && over > 0)
      rfdr_log::error($sformatf(
                      "perf: %0d of %0d barriers over the %0d-cycle target", over, count, limit),
                      "perf:barrier_latency");
    if (enforce && count == 0) rfdr_log::error("perf: no barrier latency measured");
  endfunction

  static function void scan_rate(longint unsigned bytes, longint unsigned cycles,
                                 int unsigned lanes, bit enforce);
    real rate;
    real target;
    rate   = mbps(bytes, cycles);
    target = 0.9 * real'(lanes) * real'(PageBytes) * ClockMhz / real'(ProgramCycles);
    rfdr_log::info($sformatf(
                   "perf: scan read %0d bytes in %0d cycles, %.1f MB/s (target >= %.1f MB/s)",
                   bytes,
                   cycles,
                   rate,
                   target
                   ));
    if (enforce && rate < target)
      rfdr_log::error($sformatf("perf: scan rate %.1f MB/s below the %.1f MB/s target", rate, target
                      ), "perf:scan_rate");
  endfunction
endclass
