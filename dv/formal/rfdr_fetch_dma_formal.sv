module rfdr_fetch_dma_formal
  import rfdr_pkg::*;
#(
    parameter int unsigned Ids = 8
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                desc_rd_valid_i,
    input desc_rd_req_t        desc_rd_i,
    input logic                desc_beat_ready_i,
    input logic                pay_cmd_valid_i,
    input pay_cmd_t            pay_cmd_i,
    input pos_t                admit_pos_i,
    input logic                pay_ready_i,
    input logic                ar_ready_i,
    input logic                r_offer_i,
    input logic         [ 3:0] r_id_i,
    input logic         [63:0] r_data_i,
    input logic         [ 1:0] r_resp_i,
    input logic                r_last_i
);

  localparam int unsigned IdSlots = 8;
  localparam rfdr_cfg_t FormalCfg = '{
      Lanes: 32'd4,
      PagesPerBlock: 32'd64,
      BlocksPerLane: 32'd256,
      SpareBlocks: 32'd16,
      BbtEntries: 32'd8,
      StagingLines: 32'd2048,
      BurstsInFlight: Ids,
      BarrierSlots: 32'd16,
      AddrWidth: 32'd32
  };

  // beat numbers of the payload stream, counted from reset
  typedef logic [15:0] index_t;
  typedef logic [31:3] word_t;

  logic         desc_rd_ready;
  logic         desc_beat_valid;
  rd_beat_t     desc_beat;
  logic         pay_cmd_ready;
  logic         pay_valid;
  rd_beat_t     pay;
  logic         ar_valid;
  axi_ax_t      ar;
  logic         r_valid;
  logic         r_ready;
  axi_r_t       r;
  logic         stray;
  logic   [3:0] stray_id;
  logic         idle;

  rfdr_fetch_dma #(
      .Cfg(FormalCfg)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .desc_rd_valid_i  (desc_rd_valid_i),
      .desc_rd_ready_o  (desc_rd_ready),
      .desc_rd_i        (desc_rd_i),
      .desc_beat_valid_o(desc_beat_valid),
      .desc_beat_ready_i(desc_beat_ready_i),
      .desc_beat_o      (desc_beat),
      .pay_cmd_valid_i  (pay_cmd_valid_i),
      .pay_cmd_ready_o  (pay_cmd_ready),
      .pay_cmd_i        (pay_cmd_i),
      .admit_pos_i      (admit_pos_i),
      .pay_valid_o      (pay_valid),
      .pay_ready_i      (pay_ready_i),
      .pay_o            (pay),
      .ar_valid_o       (ar_valid),
      .ar_ready_i       (ar_ready_i),
      .ar_o             (ar),
      .r_valid_i        (r_valid),
      .r_ready_o        (r_ready),
      .r_i              (r),
      .stray_o          (stray),
      .stray_id_o       (stray_id),
      .idle_o           (idle)
  );

  // reset and quiet counter
  logic first_cycle;
  logic reset_seen;

  rfdr_formal_reset u_reset (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_cycle_o(first_cycle),
      .reset_seen_o (reset_seen)
  );

  rfdr_formal_quiet u_quiet (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .running_i(dut.running_q),
      .quiet_i  (dut.quiet)
  );

  // clients: nonzero payloads, descriptor batches of 1 to 8 within a 4 KiB page, as the rings
  // proof asserts of the rings
  always_comb begin
    if (pay_cmd_valid_i) assume (pay_cmd_i.len != '0);
    if (desc_rd_valid_i) begin
      assume (desc_rd_i.count >= 4'd1 && desc_rd_i.count <= 4'd8);
      assume (desc_rd_i.addr[2:0] == 3'b000);
      assume (10'(desc_rd_i.addr[11:3]) + 10'({desc_rd_i.count, 2'b00}) <= 10'd512);
    end
  end

  // stream bookkeeping
  logic   cmd_take;
  logic   ar_take;
  logic   ar_payload;
  logic   r_take;
  logic   r_payload;
  logic   pay_take;
  index_t cmd_beats;
  index_t commanded_q;
  index_t granted_q;
  index_t issued_q;
  index_t drained_q;
  index_t delivered_q;

  assign cmd_take = pay_cmd_valid_i && pay_cmd_ready;
  assign ar_take = ar_valid && ar_ready_i;
  assign ar_payload = ar.id < 4'(Ids);
  assign r_take = r_valid && r_ready;
  assign r_payload = r_id_i < 4'(Ids);
  assign pay_take = pay_valid && pay_ready_i;

  // beats a payload touches, from its first and last byte
  assign cmd_beats = index_t'((33'(pay_cmd_i.addr) + 33'(pay_cmd_i.len) - 33'd1) >> 3) -
      index_t'(pay_cmd_i.addr[31:3]) + index_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commanded_q <= '0;
      granted_q   <= '0;
      issued_q    <= '0;
      drained_q   <= '0;
      delivered_q <= '0;
    end else begin
      if (cmd_take) commanded_q <= commanded_q + cmd_beats;
      if (dut.grant_pay) granted_q <= granted_q + index_t'(dut.cand_q.beats_m1) + index_t'(1);
      if (ar_take && ar_payload) issued_q <= issued_q + index_t'(ar.len) + index_t'(1);
      if (dut.drain_read) drained_q <= drained_q + index_t'(1);
      if (pay_take) delivered_q <= delivered_q + index_t'(1);
    end
  end

  // slave: one burst per id, beats of an id in order, ids in any order
  logic   [IdSlots-1:0]      slave_busy_q;
  logic   [IdSlots-1:0][4:0] slave_len_q;
  logic   [IdSlots-1:0][5:0] slave_sent_q;
  index_t [IdSlots-1:0]      first_q;
  logic   [        2:0]      r_slot;

  assign r_slot = r_id_i[2:0];

  always_comb begin
    r_valid = r_offer_i && (!r_payload || slave_busy_q[r_slot]);
    r.id    = r_id_i;
    r.data  = r_data_i;
    r.resp  = r_resp_i;
    r.last  = r_payload ? (slave_sent_q[r_slot] == 6'(slave_len_q[r_slot])) : r_last_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slave_busy_q <= '0;
      slave_len_q  <= '0;
      slave_sent_q <= '0;
      first_q      <= '0;
    end else begin
      if (dut.grant_pay) first_q[dut.free_id] <= granted_q;
      if (ar_take && ar_payload) begin
        slave_busy_q[ar.id[2:0]] <= 1'b1;
        slave_len_q[ar.id[2:0]]  <= ar.len[4:0];
        slave_sent_q[ar.id[2:0]] <= '0;
      end
      if (r_take && r_payload) begin
        slave_sent_q[r_slot] <= slave_sent_q[r_slot] + 6'd1;
        if (r.last) slave_busy_q[r_slot] <= 1'b0;
      end
    end
  end

  // One beat of the stream, at an index the solver picks once, is followed from its payload
  // command to the framer. The ring models keep the word of its slot only.
  logic         watch_q;
  index_t       watch_index_q;
  word_t        watch_addr_q;
  logic         watch_last_q;
  logic         watch_granted_q;
  logic         watch_issued_q;
  logic         watch_sent_q;
  logic         watch_written_q;
  logic         watch_drained_q;
  logic   [2:0] watch_id_q;
  logic  [63:0] watch_data_q;
  logic         watch_err_q;
  logic  [63:0] watch_word;
  logic  [ 7:0] watch_slot;
  index_t       watch_offset;
  rd_beat_t     watch_beat;

  always_ff @(posedge clk_i) begin
    watch_index_q <= watch_index_q;
  end

  assign watch_slot = watch_index_q[7:0];
  assign watch_offset = watch_index_q - commanded_q;
  assign watch_word = watch_err_q ? '0 : watch_data_q;
  assign watch_beat = '{data: watch_word, err: watch_err_q, last: watch_last_q};

  always_comb begin
    assume (dut.g_rob_ram[0].u_ram.u_macro.watch_addr_q == watch_slot);
    assume (dut.g_rob_ram[1].u_ram.u_macro.watch_addr_q == watch_slot);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q         <= 1'b0;
      watch_addr_q    <= '0;
      watch_last_q    <= 1'b0;
      watch_granted_q <= 1'b0;
      watch_issued_q  <= 1'b0;
      watch_sent_q    <= 1'b0;
      watch_written_q <= 1'b0;
      watch_drained_q <= 1'b0;
      watch_id_q      <= '0;
      watch_data_q    <= '0;
      watch_err_q     <= 1'b0;
    end else begin
      if (cmd_take && !watch_q && watch_offset < cmd_beats) begin
        watch_q         <= 1'b1;
        watch_addr_q    <= pay_cmd_i.addr[31:3] + 29'(watch_offset);
        watch_last_q    <= watch_offset + index_t'(1) == cmd_beats;
        watch_granted_q <= 1'b0;
        watch_issued_q  <= 1'b0;
        watch_sent_q    <= 1'b0;
        watch_written_q <= 1'b0;
        watch_drained_q <= 1'b0;
      end
      if (watch_q && dut.grant_pay && !watch_granted_q &&
          watch_index_q - granted_q <= index_t'(dut.cand_q.beats_m1)) begin
        watch_granted_q <= 1'b1;
        watch_id_q      <= dut.free_id;
      end
      if (watch_q && watch_granted_q && ar_take && ar_payload && ar.id[2:0] == watch_id_q) begin
        watch_issued_q <= 1'b1;
      end
      if (watch_q && watch_issued_q && !watch_sent_q && r_take && r_payload && r_slot == watch_id_q &&
          first_q[watch_id_q] + index_t'(slave_sent_q[watch_id_q]) == watch_index_q) begin
        watch_sent_q <= 1'b1;
        watch_data_q <= r_data_i;
        watch_err_q  <= r_resp_i[1];
      end
      if (watch_q && watch_sent_q && dut.rob_write && dut.rob_id == watch_id_q &&
          first_q[watch_id_q] + index_t'(dut.id_recv_q[watch_id_q]) == watch_index_q) begin
        watch_written_q <= 1'b1;
      end
      if (watch_q && watch_written_q && dut.drain_read && drained_q == watch_index_q) begin
        watch_drained_q <= 1'b1;
      end
      if (watch_q && watch_drained_q && pay_take && delivered_q == watch_index_q) begin
        watch_q <= 1'b0;
      end
    end
  end

  // properties
  logic [2:0] lowest_free;

  always_comb begin
    lowest_free = '0;
    for (int id = Ids - 1; id >= 0; id--) begin
      if (!dut.id_busy_q[id]) lowest_free = 3'(id);
    end
  end

  rfdr_axi_burst_check u_ar_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ar_valid),
      .ready_i(ar_ready_i),
      .ax_i   (ar)
  );

  always_comb begin
    if (rst_ni) begin
      // ids 0 to Ids - 1 and 8
      if (ar_valid) begin
        assert (ar_payload || ar.id == AxiIdDescRead);
        assert (!dut.quiet);
      end

      // a payload burst goes out only on an id with no burst in flight, so at most Ids fly
      if (ar_take && ar_payload) assert (!slave_busy_q[ar.id[2:0]]);
      assert ($countones(slave_busy_q) <= Ids);

      // idle means no payload burst waits for its address or is open at the slave
      if (ar_valid && ar_payload) assert (dut.id_busy_q[ar.id[2:0]]);
      if (idle) assert (slave_busy_q == '0 && !(ar_valid && ar_payload));

      // the watched beat is read from its own address
      if (watch_q && ar_take && ar_payload && watch_index_q - issued_q <= index_t'(ar.len)) begin
        assert (ar.addr[31:3] + 29'(index_t'(watch_index_q - issued_q)) == watch_addr_q);
      end

      // the watched beat reaches the framer once, as the beat of its place in the stream
      if (pay_take && watch_q && delivered_q == watch_index_q) assert (pay == watch_beat);
      if (pay_valid) assert (delivered_q != commanded_q);

      // the registered id choice and drain head follow the flags they stand for
      assert (dut.free_id_q == lowest_free);
      assert (dut.id_available_q == !(&dut.id_busy_q));
      assert (dut.head_valid_q == dut.beat_valid_q[dut.drain_addr]);

      // the watched beat's ring entry is neither written nor cleared again before its drain
      if (watch_q && watch_written_q && !watch_drained_q) begin
        assert (!(dut.rob_write && dut.rob_write_addr == watch_slot));
        assert (!(dut.drain_clear_q && dut.drain_clear_addr_q == watch_slot));
      end
    end
  end

  // idle falls only with a payload command taken, whatever beats the bus returns
  always_ff @(posedge clk_i) begin
    if (!first_cycle && rst_ni && $past(rst_ni)) begin
      if ($past(idle && !cmd_take)) assert (idle);
    end
  end

  // reachability of the cases the properties are about
  logic later_first;

  always_comb begin
    later_first = 1'b0;
    for (int unsigned id = 0; id < Ids; id++) begin
      if (r_take && r_payload && r.last && slave_busy_q[id] && 3'(id) != r_slot &&
          first_q[r_slot] - first_q[id] < 16'h8000) begin
        later_first = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (ar_take && ar_payload && watch_q && watch_index_q - issued_q <= index_t'(ar.len) &&
             ar.len != '0);
      cover (ar_valid && ar_payload && 10'(ar.addr[11:3]) + 10'(ar.len) == 10'd511 &&
             ar.len < 8'd31);
      cover (ar_valid && !ar_ready_i && ar_payload);
      cover ($countones(slave_busy_q) == Ids);
      cover (later_first);
      cover (pay_take && watch_q && delivered_q == watch_index_q && watch_last_q);
      cover (pay_take && watch_q && delivered_q == watch_index_q && watch_err_q);
      cover (pay_take && watch_q && delivered_q == watch_index_q && reset_seen);
      cover (watch_q && watch_written_q && !watch_drained_q && dut.rob_write);
      cover (idle && dut.resp_valid && dut.resp_desc);
      cover (idle && dut.resp_valid && dut.resp_stray);
    end
  end

endmodule
