module rfdr_fetch_dma
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         desc_rd_valid_i,
    output logic         desc_rd_ready_o,
    input  desc_rd_req_t desc_rd_i,
    output logic         desc_beat_valid_o,
    input  logic         desc_beat_ready_i,
    output rd_beat_t     desc_beat_o,
    input  logic         pay_cmd_valid_i,
    output logic         pay_cmd_ready_o,
    input  pay_cmd_t     pay_cmd_i,
    input  pos_t         admit_pos_i,
    output logic         pay_valid_o,
    input  logic         pay_ready_i,
    output rd_beat_t     pay_o,
    output logic         ar_valid_o,
    input  logic         ar_ready_i,
    output axi_ax_t      ar_o,
    input  logic         r_valid_i,
    output logic         r_ready_o,
    input  axi_r_t       r_i,
    output logic         idle_o
);

  // reorder buffer geometry
  localparam int unsigned Slots = Cfg.BurstsInFlight;
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned SlotBeats = BurstBytes / 8;
  localparam int unsigned BeatWidth = $clog2(SlotBeats);
  localparam int unsigned RobAddrWidth = SlotWidth + BeatWidth;
  localparam int unsigned RobWords = 2 ** RobAddrWidth;
  localparam int unsigned UsedWidth = SlotWidth + 1;
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(Slots - 1);
  localparam logic [UsedWidth-1:0] AllSlots = UsedWidth'(Slots);

  // output buffers
  localparam int unsigned PayDepth = 4;
  localparam int unsigned PayCountWidth = $clog2(PayDepth + 1);
  localparam int unsigned DescDepth = 8;
  localparam int unsigned DescCountWidth = $clog2(DescDepth + 1);
  localparam int unsigned DescPendingWidth = 4;
  localparam logic [DescPendingWidth-1:0] DescPendingMax = '1;

  // axi constants
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSizeBeat = 3'd3;

  typedef struct packed {
    addr_t       addr;
    logic [15:0] len_m1;
    pos_t        delta;
  } prep_t;

  typedef struct packed {
    addr_t                addr;
    logic [BeatWidth-1:0] beats_m1;
    pos_t                 first_pos;
    logic                 rec_last;
  } burst_t;

  // command input
  logic                                prep_valid_q;
  prep_t                               prep_q;
  logic                                prep_advance;

  // burst splitter
  logic                                split_valid_q;
  logic         [                31:3] split_addr_q;
  logic         [                31:3] split_last_q;
  logic         [                31:3] prep_last;
  pos_t                                split_delta_q;
  logic                                split_final;
  logic         [                 7:3] split_end;
  logic                                split_advance;
  burst_t                              split_burst;

  // burst waiting for a slot and admission
  logic                                cand_valid_q;
  burst_t                              cand_q;
  logic                                cand_admitted;

  // descriptor read request
  logic                                desc_req_valid_q;
  desc_rd_req_t                        desc_req_q;
  logic         [DescPendingWidth-1:0] desc_pending_q;

  // read address arbitration
  logic                                ar_valid_q;
  axi_ax_t                             ar_q;
  logic                                ar_free;
  logic                                pay_want;
  logic                                grant_desc;
  logic                                grant_pay;
  logic                                last_grant_desc_q;

  // slot table
  logic         [       SlotWidth-1:0] alloc_ptr_q;
  logic         [       SlotWidth-1:0] drain_ptr_q;
  logic         [       UsedWidth-1:0] slots_used_q;
  logic         [           Slots-1:0] slot_busy_q;
  logic         [       BeatWidth-1:0] slot_beats_m1_q   [Slots];
  logic         [           Slots-1:0] slot_rec_last_q;
  logic         [         BeatWidth:0] slot_recv_q       [Slots];
  logic         [        RobWords-1:0] beat_err_q;

  // returned beats
  logic                                resp_valid;
  logic                                resp_ready;
  axi_r_t                              resp;
  logic                                resp_desc;
  logic                                resp_error;
  logic         [                63:0] resp_data;
  logic                                rob_write;
  logic         [       SlotWidth-1:0] rob_slot;
  logic         [    RobAddrWidth-1:0] rob_write_addr;

  // drain
  logic         [       BeatWidth-1:0] drain_beat_q;
  logic                                drain_avail;
  logic                                drain_read;
  logic                                drain_final;
  logic                                drain_release;
  logic         [    RobAddrWidth-1:0] drain_addr;
  logic         [                 1:0] pipe_valid_q;
  logic         [                 1:0] pipe_err_q;
  logic         [                 1:0] pipe_last_q;
  logic         [                63:0] rob_rdata;
  logic         [   PayCountWidth-1:0] pay_count;
  logic         [   PayCountWidth-1:0] pay_committed;
  logic                                pay_push_ready;
  rd_beat_t                            pay_push;

  // descriptor beats
  logic                                desc_push;
  logic                                desc_push_ready;
  rd_beat_t                            desc_push_beat;
  logic         [  DescCountWidth-1:0] desc_count;

  function automatic logic [SlotWidth-1:0] next_slot(input logic [SlotWidth-1:0] slot);
    return (slot == LastSlot) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [SlotWidth-1:0] previous_slot(input logic [SlotWidth-1:0] slot);
    return (slot == '0) ? LastSlot : slot - 1'b1;
  endfunction

  // no request is taken while in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // command input, whose ready comes from flops alone so that ar_ready never reaches the sequencer
  assign pay_cmd_ready_o = running_q && !prep_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
    end else if (pay_cmd_valid_i && pay_cmd_ready_o) begin
      prep_valid_q <= 1'b1;
    end else if (prep_advance) begin
      prep_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pay_cmd_valid_i && pay_cmd_ready_o) begin
      prep_q.addr   <= pay_cmd_i.addr;
      prep_q.len_m1 <= pay_cmd_i.len - 16'd1;
      prep_q.delta  <= pay_cmd_i.pos - pay_cmd_i.addr;
    end
  end

  // burst splitter, cutting at every 256-byte host boundary
  assign prep_last   = 29'((prep_q.addr + addr_t'(prep_q.len_m1)) >> 3);
  assign split_final = split_last_q[31:8] == split_addr_q[31:8];
  assign split_end   = split_final ? split_last_q[7:3] : 5'h1F;

  always_comb begin
    split_burst.addr      = {split_addr_q, 3'b000};
    split_burst.beats_m1  = split_end - split_addr_q[7:3];
    split_burst.first_pos = {split_addr_q, 3'b000} + split_delta_q;
    split_burst.rec_last  = split_final;
  end

  assign split_advance = split_valid_q && (!cand_valid_q || grant_pay);
  assign prep_advance  = prep_valid_q && (!split_valid_q || (split_advance && split_final));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
    end else if (prep_advance) begin
      split_valid_q <= 1'b1;
    end else if (split_advance && split_final) begin
      split_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_advance) begin
      split_addr_q  <= prep_q.addr[31:3];
      split_last_q  <= prep_last;
      split_delta_q <= prep_q.delta;
    end else if (split_advance) begin
      split_addr_q <= {split_addr_q[31:8] + 24'd1, 5'd0};
    end
  end

  // candidate burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else if (split_advance) begin
      cand_valid_q <= 1'b1;
    end else if (grant_pay) begin
      cand_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_advance) begin
      cand_q <= split_burst;
    end
  end

  // a burst goes once its first byte is admitted, so the open stripe can fill to its end; a
  // record is still staged only below admit_pos, because the framer holds its crc back
  assign cand_admitted   = cand_valid_q && ($signed(cand_q.first_pos - admit_pos_i) < 0);

  // descriptor read request
  assign desc_rd_ready_o = running_q && !desc_req_valid_q && (desc_pending_q != DescPendingMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_req_valid_q <= 1'b0;
    end else if (desc_rd_valid_i && desc_rd_ready_o) begin
      desc_req_valid_q <= 1'b1;
    end else if (grant_desc) begin
      desc_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_rd_valid_i && desc_rd_ready_o) begin
      desc_req_q <= desc_rd_i;
    end
  end

  // read address, descriptors first but alternating under contention
  assign ar_free = !ar_valid_q || ar_ready_i;
  assign pay_want = cand_admitted && (slots_used_q != AllSlots);
  assign grant_desc = ar_free && desc_req_valid_q && (!pay_want || !last_grant_desc_q);
  assign grant_pay = ar_free && pay_want && !grant_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q        <= 1'b0;
      last_grant_desc_q <= 1'b0;
    end else begin
      if (grant_desc || grant_pay) begin
        ar_valid_q        <= 1'b1;
        last_grant_desc_q <= grant_desc;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_desc || grant_pay) begin
      ar_q.size  <= AxiSizeBeat;
      ar_q.burst <= AxiBurstIncr;
      ar_q.lock  <= 1'b0;
      ar_q.cache <= 4'd0;
      ar_q.prot  <= 3'b000;
      ar_q.qos   <= 4'd0;
      if (grant_desc) begin
        ar_q.id   <= AxiIdDescRead;
        ar_q.addr <= desc_req_q.addr;
        ar_q.len  <= {2'b00, desc_req_q.count - 4'd1, 2'b11};
      end else begin
        ar_q.id   <= 4'(alloc_ptr_q);
        ar_q.addr <= cand_q.addr;
        ar_q.len  <= 8'(cand_q.beats_m1);
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // returned beats, registered before routing
  rfdr_skid #(
      .data_t(axi_r_t)
  ) u_r_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(r_valid_i),
      .ready_o(r_ready_o),
      .data_i (r_i),
      .valid_o(resp_valid),
      .ready_i(resp_ready),
      .data_o (resp)
  );

  assign resp_desc = resp.id == AxiIdDescRead;
  assign resp_error = resp.resp[1];
  assign resp_data = resp_error ? '0 : resp.data;
  assign resp_ready = !resp_desc || desc_push_ready;

  // reorder buffer write, one slot per id
  assign rob_slot = resp.id[SlotWidth-1:0];
  assign rob_write = resp_valid && !resp_desc;
  assign rob_write_addr = {rob_slot, slot_recv_q[rob_slot][BeatWidth-1:0]};

  // slot table
  assign drain_release = drain_read && drain_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q     <= '0;
      drain_ptr_q     <= '0;
      drain_beat_q    <= '0;
      slots_used_q    <= '0;
      slot_busy_q     <= '0;
      slot_rec_last_q <= '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        slot_beats_m1_q[slot] <= '0;
        slot_recv_q[slot]     <= '0;
      end
    end else begin
      if (rob_write) begin
        slot_recv_q[rob_slot] <= slot_recv_q[rob_slot] + 1'b1;
      end

      if (grant_pay) begin
        alloc_ptr_q                  <= next_slot(alloc_ptr_q);
        slot_busy_q[alloc_ptr_q]     <= 1'b1;
        slot_beats_m1_q[alloc_ptr_q] <= cand_q.beats_m1;
        slot_rec_last_q[alloc_ptr_q] <= cand_q.rec_last;
        slot_recv_q[alloc_ptr_q]     <= '0;
      end

      if (drain_read) begin
        drain_beat_q <= drain_final ? '0 : drain_beat_q + 1'b1;
      end
      if (drain_release) begin
        drain_ptr_q              <= next_slot(drain_ptr_q);
        slot_busy_q[drain_ptr_q] <= 1'b0;
      end

      if (grant_pay && !drain_release) begin
        slots_used_q <= slots_used_q + 1'b1;
      end else if (drain_release && !grant_pay) begin
        slots_used_q <= slots_used_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rob_write) begin
      beat_err_q[rob_write_addr] <= resp_error;
    end
  end

  // drain in submission order, reads limited by the room left in the output buffer
  assign drain_avail = slot_busy_q[drain_ptr_q] &&
      ({1'b0, drain_beat_q} < slot_recv_q[drain_ptr_q]);
  assign pay_committed = pay_count + PayCountWidth'(pipe_valid_q[0]) +
      PayCountWidth'(pipe_valid_q[1]);
  assign drain_read = drain_avail && (pay_committed < PayCountWidth'(PayDepth));
  assign drain_final = drain_beat_q == slot_beats_m1_q[drain_ptr_q];
  assign drain_addr = {drain_ptr_q, drain_beat_q};

  for (genvar half = 0; half < 2; half++) begin : g_rob_ram
    rfdr_ram_2p u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (rob_write),
        .wr_addr_i(rob_write_addr),
        .wr_data_i(resp_data[32*half+:32]),
        .rd_en_i  (drain_read),
        .rd_addr_i(drain_addr),
        .rd_data_o(rob_rdata[32*half+:32])
    );
  end

  // read pipeline beside the two-cycle ram latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], drain_read};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_err_q  <= {pipe_err_q[0], beat_err_q[drain_addr]};
    pipe_last_q <= {pipe_last_q[0], drain_final && slot_rec_last_q[drain_ptr_q]};
  end

  assign pay_push.data = rob_rdata;
  assign pay_push.err  = pipe_err_q[1];
  assign pay_push.last = pipe_last_q[1];

  rfdr_fifo #(
      .data_t(rd_beat_t),
      .Depth (PayDepth)
  ) u_pay_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(pipe_valid_q[1]),
      .ready_o(pay_push_ready),
      .data_i (pay_push),
      .valid_o(pay_valid_o),
      .ready_i(pay_ready_i),
      .data_o (pay_o),
      .count_o(pay_count)
  );

  // descriptor beats bypass the reorder buffer
  assign desc_push = resp_valid && resp_desc;
  assign desc_push_beat.data = resp_data;
  assign desc_push_beat.err = resp_error;
  assign desc_push_beat.last = resp.last;

  rfdr_fifo #(
      .data_t(rd_beat_t),
      .Depth (DescDepth)
  ) u_desc_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(desc_push),
      .ready_o(desc_push_ready),
      .data_i (desc_push_beat),
      .valid_o(desc_beat_valid_o),
      .ready_i(desc_beat_ready_i),
      .data_o (desc_beat_o),
      .count_o(desc_count)
  );

  // descriptor bursts between address and last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_pending_q <= '0;
    end else if (grant_desc && !(desc_push && desc_push_ready && resp.last)) begin
      desc_pending_q <= desc_pending_q + 1'b1;
    end else if (!grant_desc && desc_push && desc_push_ready && resp.last) begin
      desc_pending_q <= desc_pending_q - 1'b1;
    end
  end

  assign idle_o = !prep_valid_q && !split_valid_q && !cand_valid_q && !desc_req_valid_q &&
      !ar_valid_q && (slots_used_q == '0) && (desc_pending_q == '0) && !resp_valid &&
      (pipe_valid_q == '0) && (pay_count == '0) && (desc_count == '0);

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Slots < 1 || Slots > 2 ** SlotWidth) begin : gen_slots_check
    $error("rfdr_fetch_dma supports one to eight bursts in flight");
  end

  // handshakes
  assert property (ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_o));
  assert property (pay_valid_o && !pay_ready_i |=> pay_valid_o && $stable(pay_o));
  assert property (desc_beat_valid_o && !desc_beat_ready_i |=> desc_beat_valid_o && $stable(
      desc_beat_o
  ));

  // requests from the clients
  assert property (pay_cmd_valid_i |-> pay_cmd_i.len != '0);
  assert property (desc_rd_valid_i |-> desc_rd_i.count inside {[4'd1 : 4'd8]});
  assert property (desc_rd_valid_i |-> desc_rd_i.addr[2:0] == 3'b000);

  // burst rules
  assert property (ar_valid_o |-> ar_o.len < 8'(SlotBeats));
  assert property (ar_valid_o |-> {1'b0, ar_o.addr[11:3]} + 10'(ar_o.len) < 10'd512);
  assert property (ar_valid_o |-> ar_o.id == AxiIdDescRead || ar_o.id < 4'(Slots));

  // slot ownership
  assert property (grant_pay |-> !slot_busy_q[alloc_ptr_q]);
  assert property (slots_used_q <= AllSlots);
  assert property ($countones(slot_busy_q) == int'(slots_used_q));
  assert property (slots_used_q != '0 |-> slot_busy_q[drain_ptr_q]);
  assert property (slots_used_q != AllSlots |-> !slot_busy_q[alloc_ptr_q]);
  assert property (slots_used_q != AllSlots |-> !slot_busy_q[previous_slot(drain_ptr_q)]);

  // reorder slot write bounds
  assert property (resp_valid |-> resp_desc || resp.id < 4'(Slots));
  assert property (rob_write |-> slot_busy_q[rob_slot]);
  assert property (rob_write |-> slot_recv_q[rob_slot] <= {1'b0, slot_beats_m1_q[rob_slot]});
  assert property (rob_write |-> resp.last ==
                   (slot_recv_q[rob_slot] == {1'b0, slot_beats_m1_q[rob_slot]}));

  // in-order drain
  assert property (drain_read |-> slot_busy_q[drain_ptr_q]);
  assert property (drain_read |-> drain_beat_q <= slot_beats_m1_q[drain_ptr_q]);
  assert property (pipe_valid_q[1] |-> pay_push_ready);
  assert property (desc_pending_q == '0 |-> !desc_push);

endmodule
