class rfdr_apb_driver;
  virtual rfdr_apb_if vif;
  // qualified because Verilator loses the bare std name once the package declares a covergroup
  std::semaphore bus;
  int unsigned max_wait = 0;
  int unsigned last_wait;
  longint unsigned accesses;
  int unsigned generation;

  function new(virtual rfdr_apb_if vif);
    this.vif = vif;
    bus = new(1);
  endfunction

  // pready must be low in reset and at the synchronizer's edges after it
  task monitor();
    int unsigned edges_out_of_reset;
    vif.req <= '0;
    edges_out_of_reset = 0;
    forever begin
      @(posedge vif.clk_i);
      if (!vif.rst_ni) begin
        edges_out_of_reset = 0;
        if (vif.rsp.pready) rfdr_log::error("apb: pready high in reset");
      end else if (edges_out_of_reset < ResetSyncEdges) begin
        edges_out_of_reset++;
        if (vif.rsp.pready)
          rfdr_log::error($sformatf("apb: pready high at edge %0d after rst_ni rose, still in reset",
                                    edges_out_of_reset));
      end
    end
  endtask

  // call just after a clock edge; the setup phase is seen at the next edge. An access that was
  // waiting for the bus when a reset came is dropped, because it belongs to the traffic before it.
  task access (bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
               output bit slverr, output bit dropped);
    apb_req_t req;
    int unsigned issued;
    issued = generation;
    rdata  = 32'h0;
    slverr = 1'b0;
    bus.get(1);
    dropped = (issued != generation);
    if (dropped) begin
      bus.put(1);
      return;
    end
    req = '0;
    req.psel = 1'b1;
    req.pwrite = write;
    req.paddr = addr;
    req.pwdata = write ? wdata : 32'h0;
    req.pstrb = write ? 4'hF : 4'h0;
    vif.req <= req;
    @(posedge vif.clk_i);
    req.penable = 1'b1;
    vif.req <= req;
    last_wait = 0;
    forever begin
      @(posedge vif.clk_i);
      if (vif.rsp.pready) break;
      last_wait++;
      if (last_wait == max_wait + 1)
        rfdr_log::error($sformatf(
                        "apb: access (write %0d) to 0x%03x waits more than %0d cycles for pready",
                        write,
                        addr,
                        max_wait
                        ));
      if (last_wait > 10000) begin
        rfdr_log::error("apb: no pready for 10000 cycles");
        break;
      end
    end
    rdata  = vif.rsp.prdata;
    slverr = vif.rsp.pslverr;
    vif.req <= '0;
    accesses++;
    bus.put(1);
  endtask

  task write(logic [11:0] addr, logic [31:0] data, bit expect_error = 0);
    logic [31:0] unused;
    bit slverr;
    bit dropped;
    access (1'b1, addr, data, unused, slverr, dropped);
    if (!dropped && slverr != expect_error)
      rfdr_log::error($sformatf(
                      "apb: write of 0x%08x to 0x%03x pslverr %0d, expected %0d",
                      data,
                      addr,
                      slverr,
                      expect_error
                      ));
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    bit slverr;
    bit dropped;
    access (1'b0, addr, 32'h0, data, slverr, dropped);
    if (!dropped && slverr != expect_error)
      rfdr_log::error($sformatf(
                      "apb: read of 0x%03x pslverr %0d, expected %0d", addr, slverr, expect_error));
  endtask

  task check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = 32'hFFFF_FFFF,
             string what = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask))
      rfdr_log::error($sformatf(
                      "apb: %s register 0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)",
                      what,
                      addr,
                      data,
                      expected,
                      mask
                      ));
  endtask
endclass
