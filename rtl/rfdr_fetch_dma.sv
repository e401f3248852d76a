module rfdr_fetch_dma
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               desc_rd_valid_i,
    output logic               desc_rd_ready_o,
    input  desc_rd_req_t       desc_rd_i,
    output logic               desc_beat_valid_o,
    input  logic               desc_beat_ready_i,
    output rd_beat_t           desc_beat_o,
    input  logic               pay_cmd_valid_i,
    output logic               pay_cmd_ready_o,
    input  pay_cmd_t           pay_cmd_i,
    input  pos_t               admit_pos_i,
    output logic               pay_valid_o,
    input  logic               pay_ready_i,
    output rd_beat_t           pay_o,
    output logic               ar_valid_o,
    input  logic               ar_ready_i,
    output axi_ax_t            ar_o,
    input  logic               r_valid_i,
    output logic               r_ready_o,
    input  axi_r_t             r_i,
    output logic               stray_o,
    output logic         [3:0] stray_id_o,
    output logic               idle_o
);

  // reorder buffer, a ring of beats shared by the ids
  localparam int unsigned Ids = Cfg.BurstsInFlight;
  localparam int unsigned IdWidth = 3;
  localparam int unsigned BurstBeats = BurstBytes / 8;
  localparam int unsigned BeatWidth = $clog2(BurstBeats);
  localparam int unsigned RobBeats = 256;
  localparam int unsigned RobAddrWidth = $clog2(RobBeats);
  localparam int unsigned RestWidth = 14;
  localparam logic [BeatWidth-1:0] LongestBurst = '1;
  localparam int unsigned QuietCountWidth = $clog2(BusQuietCycles + 1);

  // output buffers
  localparam int unsigned PayDepth = 4;
  localparam int unsigned PayCountWidth = $clog2(PayDepth + 1);
  localparam int unsigned DescDepth = 8;
  localparam int unsigned DescPendingWidth = 4;
  localparam logic [DescPendingWidth-1:0] DescPendingMax = '1;

  // axi constants
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSizeBeat = 3'd3;

  typedef struct packed {
    addr_t                addr;
    logic [BeatWidth-1:0] beats_m1;
    pos_t                 first_pos;
    logic                 rec_last;
  } burst_t;

  // command input
  logic                                prep_valid_q;
  pay_cmd_t                            prep_q;
  logic                                prep_advance;
  logic         [       RestWidth-1:0] prep_rest_m1;

  // burst splitter
  logic                                split_valid_q;
  logic         [                31:3] split_addr_q;
  logic         [       RestWidth-1:0] split_rest_m1_q;
  pos_t                                split_pos_q;
  logic         [                 8:0] split_to_page_m1;
  logic         [       BeatWidth-1:0] split_cap_m1;
  logic                                split_final;
  logic                                split_advance;
  burst_t                              split_burst;

  // burst waiting for an id, reorder space and admission
  logic                                cand_valid_q;
  burst_t                              cand_q;
  logic                                cand_admitted_q;
  logic                                cand_admitted;
  logic                                cand_fits;
  logic                                cand_fits_q;
  logic                                cand_fits_d;
  logic         [      RobAddrWidth:0] split_beats_m1;
  logic         [      RobAddrWidth:0] cand_beats_m1;
  logic         [      RobAddrWidth:0] both_beats_m1;

  // descriptor read request
  logic                                desc_req_valid_q;
  desc_rd_req_t                        desc_req_q;
  logic         [DescPendingWidth-1:0] desc_pending_q;

  // read address arbitration
  logic                                quiet;
  logic         [ QuietCountWidth-1:0] quiet_count_q;
  logic                                ar_push_ready;
  axi_ax_t                             ar_push;
  logic                                ar_free;
  logic                                pay_want;
  logic                                grant_desc;
  logic                                grant_pay;
  logic                                last_grant_desc_q;

  // ids in flight
  logic         [             Ids-1:0] id_busy_q;
  logic         [             Ids-1:0] id_released;
  logic         [             Ids-1:0] id_kept;
  logic         [             Ids-1:0] id_taken;
  logic         [         IdWidth-1:0] free_id;
  logic         [         IdWidth-1:0] free_id_q;
  logic         [         IdWidth-1:0] free_kept;
  logic         [         IdWidth-1:0] free_taken;
  logic                                id_available;
  logic                                id_available_q;
  logic         [    RobAddrWidth-1:0] id_write_addr_q    [Ids];
  logic         [       BeatWidth-1:0] id_recv_q          [Ids];
  logic         [       BeatWidth-1:0] id_beats_m1_q      [Ids];
  logic         [             Ids-1:0] id_rec_last_q;

  // reorder ring
  logic         [      RobAddrWidth:0] alloc_ptr_q;
  logic         [      RobAddrWidth:0] drain_ptr_q;
  logic         [      RobAddrWidth:0] rob_used;
  logic         [      RobAddrWidth:0] rob_free_q;
  logic         [      RobAddrWidth:0] cand_size;
  logic         [      RobAddrWidth:0] rob_free_spent;
  logic         [      RobAddrWidth:0] rob_free_drained;
  logic         [      RobAddrWidth:0] rob_free_both;
  logic         [        RobBeats-1:0] beat_valid_q;
  logic         [        RobBeats-1:0] beat_err_q;
  logic         [        RobBeats-1:0] beat_last_q;

  // returned beats
  logic                                resp_valid;
  logic                                resp_ready;
  axi_r_t                              resp;
  logic                                resp_desc;
  logic                                resp_pay;
  logic                                resp_stray;
  logic                                resp_error;
  logic         [                63:0] resp_data;
  logic                                rob_write;
  logic         [         IdWidth-1:0] rob_id;
  logic         [    RobAddrWidth-1:0] rob_write_addr;
  logic                                stray_q;
  logic         [                 3:0] stray_id_q;

  // drain
  logic                                drain_read;
  logic                                head_valid_q;
  logic                                head_valid_d;
  logic         [    RobAddrWidth-1:0] drain_next_addr;
  logic                                drain_clear_q;
  logic         [    RobAddrWidth-1:0] drain_clear_addr_q;
  logic         [    RobAddrWidth-1:0] drain_addr;
  logic         [                 1:0] pipe_valid_q;
  logic         [                 1:0] pipe_err_q;
  logic         [                 1:0] pipe_last_q;
  logic         [                63:0] rob_rdata;
  logic         [   PayCountWidth-1:0] pay_count;
  logic         [   PayCountWidth-1:0] pay_committed;
  logic                                pay_push_ready;
  rd_beat_t                            pay_push;

  // idle
  logic                                idle_q;

  // descriptor beats
  logic                                desc_push;
  logic                                desc_push_ready;
  rd_beat_t                            desc_push_beat;

  // no request is taken while in reset
  logic                                running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // The host bus may still return beats of bursts issued before a reset, so no address goes out
  // for BusQuietCycles after it and whatever returns meanwhile is discarded as stray.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= '0;
    end else if (quiet) begin
      quiet_count_q <= quiet_count_q + 1'b1;
    end
  end

  assign quiet = quiet_count_q != QuietCountWidth'(BusQuietCycles);

  // a is before b in the wrapping position space, with the borrow chain cut in two halves
  function automatic logic pos_before(input pos_t a, input pos_t b);
    return (a[15:0] < b[15:0]) ? 1'((a[31:16] + ~b[31:16]) >> 15) : 1'((a[31:16] - b[31:16]) >> 15);
  endfunction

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
      prep_q <= pay_cmd_i;
    end
  end

  // beats after the first, from the byte offset and the length
  assign prep_rest_m1 = RestWidth'(({14'd0, prep_q.addr[2:0]} + 17'(prep_q.len) - 17'd1) >> 3);

  // burst splitter, cutting only where 32 beats or a 4 KiB page end binds. The position of each
  // burst's first byte is stepped beside its address.
  assign split_to_page_m1 = ~split_addr_q[11:3];
  assign split_cap_m1 = (split_to_page_m1 < 9'(LongestBurst)) ? split_to_page_m1[BeatWidth-1:0] :
      LongestBurst;
  assign split_final = split_rest_m1_q <= RestWidth'(split_cap_m1);

  always_comb begin
    split_burst.addr      = {split_addr_q, 3'b000};
    split_burst.beats_m1  = split_final ? split_rest_m1_q[BeatWidth-1:0] : split_cap_m1;
    split_burst.first_pos = split_pos_q;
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
      split_addr_q    <= prep_q.addr[31:3];
      split_rest_m1_q <= prep_rest_m1;
      split_pos_q     <= prep_q.pos - pos_t'(prep_q.addr[2:0]);
    end else if (split_advance) begin
      split_addr_q    <= split_addr_q + 29'(split_cap_m1) + 29'd1;
      split_pos_q     <= split_pos_q + {29'(split_cap_m1) + 29'd1, 3'b000};
      split_rest_m1_q <= split_rest_m1_q - RestWidth'(split_cap_m1) - RestWidth'(1);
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
  // The limit is compared a cycle late, which is safe because admit_pos only moves forward. A
  // burst is judged as it enters the candidate register, so the compare never waits on a grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_admitted_q <= 1'b0;
    end else if (split_advance) begin
      cand_admitted_q <= pos_before(split_burst.first_pos, admit_pos_i);
    end else if (cand_valid_q) begin
      cand_admitted_q <= cand_admitted_q || pos_before(cand_q.first_pos, admit_pos_i);
    end
  end

  assign cand_admitted = cand_valid_q && cand_admitted_q;
  assign rob_used = alloc_ptr_q - drain_ptr_q;
  assign cand_fits = cand_fits_q;

  // The fit of the candidate is registered, so the grant never waits on a compare. Every
  // outcome of the cycle is compared against the free count of the next cycle, and the grant
  // and the drain only pick one. The free count cannot wrap, because a burst is granted only
  // while it fits.
  assign split_beats_m1 = (RobAddrWidth + 1)'(split_burst.beats_m1);
  assign cand_beats_m1 = (RobAddrWidth + 1)'(cand_q.beats_m1);
  assign both_beats_m1 = split_beats_m1 + cand_beats_m1;

  always_comb begin
    if (split_advance && grant_pay) begin
      cand_fits_d = drain_read ? both_beats_m1 < rob_free_q : both_beats_m1 + 1'b1 < rob_free_q;
    end else if (split_advance) begin
      cand_fits_d = drain_read ? split_beats_m1 <= rob_free_q : split_beats_m1 < rob_free_q;
    end else begin
      cand_fits_d = drain_read ? cand_beats_m1 <= rob_free_q : cand_beats_m1 < rob_free_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_fits_q <= 1'b0;
    end else begin
      cand_fits_q <= cand_fits_d;
    end
  end

  // Free beats of the reorder ring, kept as a register. The four outcomes are summed from flops
  // ahead of the grant and the drain, which only pick one.
  assign cand_size = (RobAddrWidth + 1)'(cand_q.beats_m1) + 1'b1;
  assign rob_free_spent = rob_free_q - cand_size;
  assign rob_free_drained = rob_free_q + 1'b1;
  assign rob_free_both = rob_free_drained - cand_size;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_free_q <= (RobAddrWidth + 1)'(RobBeats);
    end else if (grant_pay) begin
      rob_free_q <= drain_read ? rob_free_both : rob_free_spent;
    end else if (drain_read) begin
      rob_free_q <= rob_free_drained;
    end
  end

  function automatic logic [IdWidth-1:0] lowest_free(input logic [Ids-1:0] busy);
    lowest_free = '0;
    for (int id = Ids - 1; id >= 0; id--) begin
      if (!busy[id]) begin
        lowest_free = IdWidth'(id);
      end
    end
  endfunction

  // The lowest free id and whether one is left are registered for the next cycle, so the grant
  // does not wait on the busy flags. Both outcomes of a grant are encoded ahead of it.
  assign id_released = (rob_write && resp.last) ? Ids'(1) << rob_id : '0;
  assign id_kept = id_busy_q & ~id_released;
  assign id_taken = id_kept | (Ids'(1) << free_id_q);
  assign free_kept = lowest_free(id_kept);
  assign free_taken = lowest_free(id_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_id_q      <= '0;
      id_available_q <= 1'b1;
    end else if (grant_pay) begin
      free_id_q      <= free_taken;
      id_available_q <= !(&id_taken);
    end else begin
      free_id_q      <= free_kept;
      id_available_q <= !(&id_kept);
    end
  end

  assign free_id = free_id_q;
  assign id_available = id_available_q;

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
  assign ar_free = !quiet && ar_push_ready;
  assign pay_want = cand_admitted && cand_fits && id_available;
  assign grant_desc = ar_free && desc_req_valid_q && (!pay_want || !last_grant_desc_q);
  assign grant_pay = ar_free && pay_want && !grant_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_desc_q <= 1'b0;
    end else if (grant_desc || grant_pay) begin
      last_grant_desc_q <= grant_desc;
    end
  end

  always_comb begin
    ar_push.size  = AxiSizeBeat;
    ar_push.burst = AxiBurstIncr;
    ar_push.lock  = 1'b0;
    ar_push.cache = 4'd0;
    ar_push.prot  = 3'b000;
    ar_push.qos   = 4'd0;
    if (grant_desc) begin
      ar_push.id   = AxiIdDescRead;
      ar_push.addr = desc_req_q.addr;
      ar_push.len  = {2'b00, desc_req_q.count - 4'd1, 2'b11};
    end else begin
      ar_push.id   = 4'(free_id);
      ar_push.addr = cand_q.addr;
      ar_push.len  = 8'(cand_q.beats_m1);
    end
  end

  // read address registered at the port, so ar_ready reaches no further than this buffer
  rfdr_skid #(
      .data_t(axi_ax_t)
  ) u_ar_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(grant_desc || grant_pay),
      .ready_o(ar_push_ready),
      .data_i (ar_push),
      .valid_o(ar_valid_o),
      .ready_i(ar_ready_i),
      .data_o (ar_o)
  );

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

  // a beat of no burst in flight is taken and dropped
  assign rob_id = resp.id[IdWidth-1:0];
  assign resp_desc = resp.id == AxiIdDescRead && desc_pending_q != '0;
  assign resp_pay = resp.id < 4'(Ids) && id_busy_q[rob_id];
  assign resp_stray = !resp_desc && !resp_pay;
  assign resp_error = resp.resp[1];
  assign resp_data = resp_error ? '0 : resp.data;
  assign resp_ready = !resp_desc || desc_push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stray_q    <= 1'b0;
      stray_id_q <= '0;
    end else begin
      stray_q <= resp_valid && resp_stray;
      if (resp_valid && resp_stray) begin
        stray_id_q <= resp.id;
      end
    end
  end

  assign stray_o    = stray_q;
  assign stray_id_o = stray_id_q;

  // reorder ring write at the id's base plus the beats it has received, kept as a sum per id so
  // the returned id selects the address with no adder behind it
  assign rob_write = resp_valid && resp_pay;
  assign rob_write_addr = id_write_addr_q[rob_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q     <= '0;
      id_rec_last_q <= '0;
      alloc_ptr_q   <= '0;
      for (int unsigned id = 0; id < Ids; id++) begin
        id_write_addr_q[id] <= '0;
        id_recv_q[id]       <= '0;
        id_beats_m1_q[id]   <= '0;
      end
    end else begin
      if (rob_write) begin
        id_recv_q[rob_id]       <= id_recv_q[rob_id] + 1'b1;
        id_write_addr_q[rob_id] <= id_write_addr_q[rob_id] + 1'b1;
        if (resp.last) begin
          id_busy_q[rob_id] <= 1'b0;
        end
      end

      if (grant_pay) begin
        alloc_ptr_q              <= alloc_ptr_q + (RobAddrWidth + 1)'(cand_q.beats_m1) + 1'b1;
        id_busy_q[free_id]       <= 1'b1;
        id_write_addr_q[free_id] <= alloc_ptr_q[RobAddrWidth-1:0];
        id_recv_q[free_id]       <= '0;
        id_beats_m1_q[free_id]   <= cand_q.beats_m1;
        id_rec_last_q[free_id]   <= cand_q.rec_last;
      end
    end
  end

  // Beat flags, valid from write to drain. A drained flag is cleared a cycle late, to keep the
  // 256 clear enables off the drain decision. Its beat cannot be written again that soon, because
  // the space is granted only after the drain and the burst takes more than a cycle to return.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q       <= '0;
      drain_ptr_q        <= '0;
      drain_clear_q      <= 1'b0;
      drain_clear_addr_q <= '0;
    end else begin
      if (rob_write) begin
        beat_valid_q[rob_write_addr] <= 1'b1;
      end
      if (drain_clear_q) begin
        beat_valid_q[drain_clear_addr_q] <= 1'b0;
      end
      drain_clear_q <= drain_read;
      if (drain_read) begin
        drain_clear_addr_q <= drain_addr;
        drain_ptr_q        <= drain_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rob_write) begin
      beat_err_q[rob_write_addr]  <= resp_error;
      beat_last_q[rob_write_addr] <= resp.last && id_rec_last_q[rob_id];
    end
  end

  // drain in issue order, reads limited by the room left in the output buffer
  assign drain_addr = drain_ptr_q[RobAddrWidth-1:0];
  assign pay_committed = pay_count + PayCountWidth'(pipe_valid_q[0]) +
      PayCountWidth'(pipe_valid_q[1]);
  assign drain_read = head_valid_q && (pay_committed < PayCountWidth'(PayDepth));

  // The flag of the beat at the drain pointer is registered, so the read does not wait on the
  // 256-way select. Both candidate heads are looked up ahead of the drain, with this cycle's write.
  // The delayed clear never hits either head, as it is the beat drained before the current one.
  assign drain_next_addr = drain_addr + 1'b1;

  always_comb begin
    if (drain_read) begin
      head_valid_d = beat_valid_q[drain_next_addr] ||
          (rob_write && rob_write_addr == drain_next_addr);
    end else begin
      head_valid_d = head_valid_q || (rob_write && rob_write_addr == drain_addr);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid_d;
    end
  end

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
    pipe_last_q <= {pipe_last_q[0], beat_last_q[drain_addr]};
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

  // descriptor beats do not count against idle, so the queue count is left open
  /* verilator lint_off PINCONNECTEMPTY */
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
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

  // Idle covers payload reads only, so a mode or scan command is not refused while the next
  // descriptor batch is read. A payload address or beat still in a skid buffer keeps its id busy,
  // so the returned beat itself is left out, and a stray one changes nothing. The flag is a flop
  // that falls with the command taken and rises a cycle after the last beat leaves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !(pay_cmd_valid_i && pay_cmd_ready_o) && !prep_valid_q && !split_valid_q &&
          !cand_valid_q && (id_busy_q == '0) && (rob_free_q == (RobAddrWidth + 1)'(RobBeats)) &&
          (pipe_valid_q == '0) && (pay_count == '0);
    end
  end

  assign idle_o = idle_q;

  // assertions, left out of proofs of the units that use this one
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Ids < 1 || Ids > 2 ** IdWidth) begin : gen_ids_check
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
  assert property (ar_valid_o |-> ar_o.len < 8'(BurstBeats));
  assert property (ar_valid_o |-> {1'b0, ar_o.addr[11:3]} + 10'(ar_o.len) < 10'd512);
  assert property (ar_valid_o |-> ar_o.id == AxiIdDescRead || ar_o.id < 4'(Ids));
  assert property (quiet |-> !ar_valid_o);
  assert property (ar_valid_o && ar_o.id != AxiIdDescRead |-> id_busy_q[ar_o.id[IdWidth-1:0]]);

  // id ownership
  assert property (grant_pay |-> !id_busy_q[free_id]);
  assert property (free_id_q == lowest_free(id_busy_q));
  assert property (id_available_q == !(&id_busy_q));
  assert property (rob_write |-> id_recv_q[rob_id] <= id_beats_m1_q[rob_id]);
  assert property (rob_write |-> resp.last == (id_recv_q[rob_id] == id_beats_m1_q[rob_id]));

  // reorder ring
  assert property (rob_used <= (RobAddrWidth + 1)'(RobBeats));
  assert property (rob_free_q == (RobAddrWidth + 1)'(RobBeats) - rob_used);
  assert property (rob_write && drain_clear_q |-> rob_write_addr != drain_clear_addr_q);
  assert property (rob_write |-> !beat_valid_q[rob_write_addr]);
  assert property (rob_write |-> (rob_write_addr - drain_addr) < rob_used[RobAddrWidth-1:0] ||
                   rob_used == (RobAddrWidth + 1)'(RobBeats));
  assert property (drain_read |-> rob_used != '0);
  assert property (head_valid_q == beat_valid_q[drain_addr]);
  assert property (cand_valid_q |-> cand_fits_q == ((RobAddrWidth + 1)'(cand_q.beats_m1) < rob_free_q));
  assert property (pipe_valid_q[1] |-> pay_push_ready);
  assert property (!resp_valid || !resp_stray || resp_ready);
`endif

endmodule
