module tb_rfdr_regs_rings;
  import rfdr_pkg::*;

  localparam rfdr_cfg_t Cfg = RfdrDefaultCfg;
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned QuietCycles = 8;
  localparam int unsigned CqSizeLog2 = 4;
  localparam logic [11:0] CqBaseOffset = 12'h020;
  localparam logic [11:0] CqSizeOffset = 12'h024;
  localparam logic [11:0] CqHeadOffset = 12'h028;
  localparam logic [11:0] CqTailOffset = 12'h02C;
  localparam addr_t FirstBase = 32'h6000_0000;
  localparam int unsigned AnswerGap = 16;

  logic                      clk_i;
  logic                      rst_ni;
  apb_req_t                  apb_req;
  apb_rsp_t                  apb_rsp;
  ring_cfg_t                 ring_cfg;
  ring_sts_t                 ring_sts;
  logic                      desc_idle;
  logic                      cpl_idle;
  logic                      quiesced;

  logic                      cpl_valid;
  logic                      cpl_ready;
  cpl_req_t                  cpl;
  logic                      cq_cmd_valid;
  logic                      cq_cmd_ready;
  wr_cmd_t                   cq_cmd;
  logic                      cq_beat_valid;
  logic                      cq_beat_ready;
  wr_beat_t                  cq_beat;
  logic                      cq_rsp_valid;
  logic                      cq_beat_second;

  int                        errors;
  int                        checks;
  int unsigned               cycle;
  int unsigned               accept_cycle;
  int unsigned               last_beat_cycle;
  int unsigned               answer_cycle;
  logic                      written;
  logic                      answered;
  addr_t                     written_addr;
  logic               [63:0] written_result;
  int unsigned               ready_delay;
  int unsigned               response_delay;
  int unsigned               cmd_wait;
  int unsigned               beat_wait;
  int unsigned               response_due;
  int unsigned               refusals;
  int unsigned               acceptances;

  // unused ports of both units
  /* verilator lint_off UNUSEDSIGNAL */
  mode_t                     mode;
  logic                      lsn_wr;
  lsn_t                      lsn_wdata;
  logic                      head_wr;
  head_t                     head_wdata;
  logic                      ckpt_wr;
  ckpt_t                     ckpt_wdata;
  logic                      bbt_wr;
  logic               [ 1:0] bbt_lane;
  logic               [ 3:0] bbt_index;
  bbt_entry_t                bbt_wdata;
  logic                      irq;
  logic                      desc_rd_valid;
  desc_rd_req_t              desc_rd;
  logic                      desc_beat_ready;
  logic                      desc_valid;
  desc_t                     desc;
  logic               [ 2:0] other_ready;
  logic                      cpl_written;
  logic                      desc_error;
  addr_t                     desc_error_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  rfdr_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .ring_cfg_o   (ring_cfg),
      .ring_sts_i   (ring_sts),
      .mode_o       (mode),
      .mode_set_i   (1'b0),
      .mode_new_i   ('0),
      .mode_adopt_i (1'b0),
      .next_lsn_i   ('0),
      .gen_used_i   (1'b0),
      .lsn_wr_o     (lsn_wr),
      .lsn_wdata_o  (lsn_wdata),
      .lsn_jump_o   (),
      .head_i       ('0),
      .head_wr_o    (head_wr),
      .head_wdata_o (head_wdata),
      .ckpt_i       ('0),
      .ckpt_wr_o    (ckpt_wr),
      .ckpt_wdata_o (ckpt_wdata),
      .bbt_wr_o     (bbt_wr),
      .bbt_lane_o   (bbt_lane),
      .bbt_index_o  (bbt_index),
      .bbt_wdata_o  (bbt_wdata),
      .bbt_rdata_i  ('0),
      .unit_idle_i  ('1),
      .cpl_idle_i   (cpl_idle),
      .desc_idle_i  (desc_idle),
      .media_fault_i(1'b0),
      .log_full_i   (1'b0),
      .scanning_i   (1'b0),
      .quiesced_o   (quiesced),
      .irq_event_i  ('0),
      .err_valid_i  (1'b0),
      .err_code_i   ('0),
      .err_addr_i   ('0),
      .irq_o        (irq)
  );

  rfdr_rings #(
      .Cfg(Cfg)
  ) u_rings (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ring_cfg_i         (ring_cfg),
      .ring_sts_o         (ring_sts),
      .desc_rd_valid_o    (desc_rd_valid),
      .desc_rd_ready_i    (1'b1),
      .desc_rd_o          (desc_rd),
      .desc_beat_valid_i  (1'b0),
      .desc_beat_ready_o  (desc_beat_ready),
      .desc_beat_i        ('0),
      .desc_valid_o       (desc_valid),
      .desc_ready_i       (1'b1),
      .desc_o             (desc),
      .desc_append_o      (),
      .desc_stop_o        (),
      .append_held_o      (),
      .seq_cpl_valid_i    (1'b0),
      .seq_cpl_ready_o    (other_ready[0]),
      .seq_cpl_i          ('0),
      .framer_cpl_valid_i (cpl_valid),
      .framer_cpl_ready_o (cpl_ready),
      .framer_cpl_i       (cpl),
      .barrier_cpl_valid_i(1'b0),
      .barrier_cpl_ready_o(other_ready[1]),
      .barrier_cpl_i      ('0),
      .scan_cpl_valid_i   (1'b0),
      .scan_cpl_ready_o   (other_ready[2]),
      .scan_cpl_i         ('0),
      .cq_cmd_valid_o     (cq_cmd_valid),
      .cq_cmd_ready_i     (cq_cmd_ready),
      .cq_cmd_o           (cq_cmd),
      .cq_beat_valid_o    (cq_beat_valid),
      .cq_beat_ready_i    (cq_beat_ready),
      .cq_beat_o          (cq_beat),
      .cq_rsp_valid_i     (cq_rsp_valid),
      .cq_rsp_i           ('0),
      .cpl_written_o      (cpl_written),
      .desc_error_o       (desc_error),
      .desc_error_addr_o  (desc_error_addr),
      .desc_idle_o        (desc_idle),
      .cpl_idle_o         (cpl_idle)
  );

  task automatic check(input logic condition, input string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  // source, replay dma stand-in and the cycles that bound a completion's stay in the block. The
  // rings take a response at the edge after the one that raises it.
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    if (!rst_ni) begin
      cq_beat_second = 1'b0;
      cq_rsp_valid <= 1'b0;
      cmd_wait = 0;
      beat_wait = 0;
    end else begin
      // cycle still holds the count before this edge
      if (cpl_valid && cpl_ready) begin
        accept_cycle = cycle + 1;
        cpl_valid <= 1'b0;
      end
      if (cq_cmd_valid && cq_cmd_ready) written_addr = cq_cmd.addr;
      if (cq_rsp_valid) begin
        answer_cycle = cycle + 1;
        answered = 1'b1;
      end
      if (cq_beat_valid && cq_beat_ready) begin
        if (!cq_beat_second) begin
          written_result = cq_beat.data;
        end else begin
          last_beat_cycle = cycle + 1;
          written = 1'b1;
          response_due = cycle + response_delay;
        end
        cq_beat_second = !cq_beat_second;
      end
      cmd_wait  = cq_cmd_valid ? cmd_wait + 1 : 0;
      beat_wait = cq_beat_valid ? beat_wait + 1 : 0;
      cq_cmd_ready <= cq_cmd_valid && cmd_wait >= ready_delay;
      cq_beat_ready <= cq_beat_valid && beat_wait >= ready_delay;
      cq_rsp_valid <= written && cycle == response_due;
    end
  end

  // one apb transfer, setup in the cycle after the next negedge
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic slverr);
    @(negedge clk_i);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = wdata;
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    #1;
    check(apb_rsp.pready, "transfer waited");
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(posedge clk_i);
    #1;
    apb_req = '0;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b1, addr, wdata, rdata, slverr);
    check(!slverr, $sformatf("write of 0x%08x to 0x%03x refused", wdata, addr));
  endtask

  // one completion written while nothing moves. CQ_HEAD stays 0, so a ring moved later still
  // has room
  task automatic post_and_consume();
    written = 1'b0;
    @(negedge clk_i);
    cpl_valid = 1'b1;
    cpl = cpl_req_t'({$urandom, $urandom, $urandom, $urandom});
    while (!written) @(negedge clk_i);
    repeat (response_delay + 2) @(negedge clk_i);
  endtask

  // an empty ring of 2^CqSizeLog2 entries at a fresh base with up to 4 entries written, and a
  // long quiet time
  task automatic fresh_ring(output int unsigned tail);
    logic [31:0] rdata;
    logic        slverr;

    repeat (QuietCycles + 2) @(negedge clk_i);
    write_ok(CqSizeOffset, CqSizeLog2);
    write_ok(CqBaseOffset, ring_cfg.cq_base + 32'h0010_0000);
    write_ok(CqHeadOffset, 32'd0);
    if ($urandom_range(1, 0) == 1) begin
      tail = $urandom_range(4, 1);
      for (int entry = 0; entry < int'(tail); entry++) post_and_consume();
    end else begin
      tail = 0;
    end
    apb(1'b0, CqTailOffset, '0, rdata, slverr);
    check(rdata == tail, "CQ_TAIL after the set-up");
    repeat (QuietCycles + 4) @(negedge clk_i);
    written  = 1'b0;
    answered = 1'b0;
  endtask

  // A completion is offered at posedge C and a CQ_BASE write has its setup phase at posedge
  // C + offset. The write must be refused exactly when the completion was in the block at one
  // of the posedges from QuietCycles before the setup phase to the setup phase itself, and the
  // completion must land in the ring that was current when it was taken. The completion is in
  // the block up to the posedge that takes its write response.
  task automatic move_near_completion(input int offset);
    logic        slverr;
    addr_t       old_base;
    addr_t       new_base;
    int unsigned tail;
    int unsigned offer_cycle;
    int unsigned setup_cycle;
    int          lead;
    int          step;
    logic        expect_refused;
    logic        moved;
    addr_t       expect_addr;

    fresh_ring(tail);
    old_base = ring_cfg.cq_base;
    new_base = old_base + 32'h0001_0000;

    lead = (offset < 0) ? -offset : 0;
    slverr = 1'b0;
    step = -lead;
    while (!answered || step < offset + 3) begin
      @(negedge clk_i);
      if (step == 0) begin
        cpl_valid = 1'b1;
        cpl = cpl_req_t'({$urandom, $urandom, $urandom, $urandom});
        offer_cycle = cycle + 1;
      end
      if (step == offset) begin
        apb_req.psel    = 1'b1;
        apb_req.penable = 1'b0;
        apb_req.pwrite  = 1'b1;
        apb_req.paddr   = CqBaseOffset;
        apb_req.pwdata  = new_base;
        setup_cycle     = cycle + 1;
      end else if (step == offset + 1) begin
        apb_req.penable = 1'b1;
        #1;
        check(apb_rsp.pready, "CQ_BASE write waited");
        slverr = apb_rsp.pslverr;
      end else if (step == offset + 2) begin
        apb_req = '0;
      end
      step++;
      check(step < 400, "completion not answered");
      if (step >= 400) break;
    end

    expect_refused = (int'(setup_cycle) >= int'(offer_cycle))
        && (int'(setup_cycle) - int'(QuietCycles) <= int'(answer_cycle));
    moved = !slverr;
    check(slverr == expect_refused,
          $sformatf("CQ_BASE write %0d cycles from a completion offer (written at %0d, %s",
                    offset, int'(last_beat_cycle) - int'(offer_cycle),
                    $sformatf("answered at %0d) %s", int'(answer_cycle) - int'(offer_cycle),
                              expect_refused ? "accepted" : "refused")));
    check(ring_cfg.cq_base == (moved ? new_base : old_base), "CQ_BASE does not follow the verdict");

    // taken before the move into the old ring at the old tail, after it into slot 0 of the new
    if (moved && setup_cycle < offer_cycle) begin
      expect_addr = new_base;
    end else begin
      expect_addr = old_base + addr_t'((tail % (1 << CqSizeLog2)) * CplBytes);
    end
    check(written_addr == expect_addr,
          $sformatf("completion written at 0x%08x, expected 0x%08x (write %0d cycles from the offer)",
                    written_addr, expect_addr, offset));
    repeat (response_delay + 2) @(negedge clk_i);
  endtask

  // A completion is written and its write response is taken at posedge A, and a CQ_SIZE write
  // has its setup phase at posedge A + offset, at least AnswerGap cycles after the last beat. The
  // write must be refused exactly when A is one of the posedges from QuietCycles before the setup
  // phase to the setup phase itself.
  task automatic move_near_answer(input int offset);
    logic        slverr;
    addr_t       old_base;
    int unsigned tail;
    int unsigned setup_cycle;
    logic [ 4:0] new_size;
    logic        expect_refused;
    logic        moved;

    fresh_ring(tail);
    old_base = ring_cfg.cq_base;
    new_size = 5'(CqSizeLog2 - 1);
    response_delay = int'(AnswerGap) - offset - 1;

    @(negedge clk_i);
    cpl_valid = 1'b1;
    cpl = cpl_req_t'({$urandom, $urandom, $urandom, $urandom});
    while (!written) @(negedge clk_i);
    while (cycle + 1 < last_beat_cycle + AnswerGap) @(negedge clk_i);

    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'b1;
    apb_req.paddr   = CqSizeOffset;
    apb_req.pwdata  = 32'(new_size);
    setup_cycle     = cycle + 1;
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    #1;
    check(apb_rsp.pready, "CQ_SIZE write waited");
    slverr = apb_rsp.pslverr;
    @(negedge clk_i);
    apb_req = '0;
    for (int wait_cycles = 0; !answered && wait_cycles < 40; wait_cycles++) @(negedge clk_i);
    check(answered, "completion not answered");
    check(int'(answer_cycle) == int'(setup_cycle) - offset,
          $sformatf("response taken %0d cycles before the setup phase, %0d intended",
                    int'(setup_cycle) - int'(answer_cycle), offset));

    expect_refused = int'(setup_cycle) - int'(QuietCycles) <= int'(answer_cycle);
    moved = !slverr;
    if (moved) acceptances++;
    else refusals++;
    check(slverr == expect_refused,
          $sformatf("CQ_SIZE write set up %0d cycles from a completion's response edge %s", offset,
                    expect_refused ? "accepted" : "refused"));
    check(ring_cfg.cq_size_log2 == (moved ? new_size : 5'(CqSizeLog2)),
          "CQ_SIZE does not follow the verdict");
    check(written_addr == old_base + addr_t'((tail % (1 << CqSizeLog2)) * CplBytes),
          "completion not written to the ring it was taken for");
    repeat (2) @(negedge clk_i);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    apb_req = '0;
    cpl_valid = 1'b0;
    cpl = '0;
    cq_cmd_ready = 1'b0;
    cq_beat_ready = 1'b0;
    ready_delay = 0;
    response_delay = 3;
    written = 1'b0;
    answered = 1'b0;
    refusals = 0;
    acceptances = 0;
    last_beat_cycle = 0;
    answer_cycle = 0;

    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    write_ok(CqSizeOffset, CqSizeLog2);
    write_ok(CqBaseOffset, FirstBase);

    // every distance from well before the offer to well after the entry is written, with the
    // write port taking the entry at once and after a wait
    if (!$test$plusargs("answer_sweep")) begin
      for (int delay = 0; delay <= 6; delay += 3) begin
        ready_delay = delay + $urandom_range(1, 0);
        response_delay = $urandom_range(8, 1);
        for (int offset = -4; offset <= 24 + 2 * delay; offset++) begin
          move_near_completion(offset);
        end
      end
    end else begin
      for (int delay = 0; delay <= 6; delay += 3) begin
        ready_delay = delay + $urandom_range(1, 0);
        for (int offset = -6; offset <= int'(QuietCycles) + 6; offset++) begin
          move_near_answer(offset);
        end
      end
      $display("%0d CQ_SIZE writes refused, %0d accepted", refusals, acceptances);
      check(refusals != 0 && acceptances != 0, "the sweep did not reach both verdicts");
    end

    $display("%0d checks, %0d errors", checks, errors);
    tb_unit_pkg::finish_test(errors);
  end

endmodule
