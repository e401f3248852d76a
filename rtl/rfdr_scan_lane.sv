module rfdr_scan_lane
  import rfdr_pkg::*;
  import rfdr_scan_pkg::*;
#(
    parameter rfdr_cfg_t   Cfg  = RfdrDefaultCfg,
    parameter int unsigned Lane = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic       [ScanSlots-1:0] slot_wait_i,
    input  logic                       cmd_valid_i,
    output logic                       cmd_ready_o,
    input  scan_rd_t                   cmd_i,
    input  logic                       release_i,
    input  logic                       drop_i,
    output logic                       rd_cmd_valid_o,
    input  logic                       rd_cmd_ready_i,
    output read_cmd_t                  rd_cmd_o,
    input  logic                       rd_valid_i,
    output logic                       rd_ready_o,
    input  fl_beat_t                   rd_i,
    input  logic                       rd_sts_valid_i,
    input  read_sts_t                  rd_sts_i,
    output logic                       stg_valid_o,
    input  logic                       stg_ready_i,
    output scan_line_t                 stg_line_o,
    output logic       [        255:0] stg_data_o,
    output logic                       done_valid_o,
    output scan_unit_t                 done_o,
    output logic                       idle_o
);

  localparam int unsigned TagDepth = 8;
  localparam int unsigned TagBits = 3;
  localparam logic [1:0] LaneIndex = 2'(Lane);

  typedef struct packed {
    logic fail;
    logic crc_ok;
  } unit_sts_t;

  logic                             queue_valid;
  logic                             queue_ready;
  scan_rd_t                         queue_head;

  logic        [         1:0]       queue_count;

  logic                             issue;

  slot_t                            tag_q          [TagDepth];
  logic                             tag_hold_q     [TagDepth];
  logic        [ TagBits-1:0]       tag_index_q    [TagDepth];
  logic        [TagDepth-1:0]       tag_drop_q;
  logic        [ TagBits-1:0]       tag_wr_q;
  logic        [ TagBits-1:0]       tag_beat_q;
  logic        [ TagBits-1:0]       tag_done_q;
  logic        [   TagBits:0]       outstanding_q;

  // copy of the tag entry that the beat pointer names
  slot_t                            beat_slot_q;
  logic                             beat_hold_q;
  logic        [ TagBits-1:0]       beat_index_q;
  logic                             beat_advance;
  logic        [ TagBits-1:0]       beat_tag_next;
  logic        [ TagBits-1:0]       beat_tag_after;

  // read beats after the input skid, and the status of a page held until its last beat is out
  logic                             beat_valid;
  logic                             beat_ready;
  fl_beat_t                         beat;
  logic                             last_in_skid_q;
  logic                             sts_hold_q;
  read_sts_t                        sts_held_q;
  logic                             sts_valid;

  logic        [         9:0]       beat_q;
  logic        [         7:0][31:0] fill_q;
  logic                             beat_fire;
  logic                             line_full;
  logic                             pend_valid_q;
  scan_line_t                       pend_line_q;
  logic                             pend_last_q;
  logic                             pend_fire;

  // held reads, numbered in the order they enter the queue
  logic        [ TagBits-1:0]       hold_in_q;
  logic        [ TagBits-1:0]       hold_issued_q;
  logic        [ TagBits-1:0]       decided_q;
  logic        [TagDepth-1:0]       drop_q;
  logic        [ TagBits-1:0]       undecided;
  logic        [ TagBits-1:0]       beat_index;
  logic                             beat_undecided;
  logic                             beat_drop;
  logic                             drop_last;
  logic                             drop_marked;
  logic                             beat_clear;

  logic        [         1:0]       written_q;
  unit_sts_t                        sts_q          [       2];
  logic                             sts_wr_q;
  logic                             sts_rd_q;
  logic        [         1:0]       sts_count_q;
  logic                             done_fire;

  // body crc word of the last trailer line, whose flags the trailer check looks at instead
  /* verilator lint_off UNUSEDSIGNAL */
  secded_dec_t                      crc_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             trl_line;
  logic                             trl_crc_beat;
  logic        [        31:0]       trl_crc_q;
  logic                             trl_pending_q;

  if (Lane >= Cfg.Lanes) begin : gen_lane_check
    $error("rfdr_scan_lane is placed for a lane that is not built");
  end

  // Read queue. Its free entry takes the command in every cycle, so the issue unit's late valid
  // reaches only the queue's pointers and count.
  rfdr_fifo #(
      .data_t    (scan_rd_t),
      .Depth     (2),
      .WriteAhead(1'b1)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(cmd_valid_i),
      .ready_o(queue_ready),
      .data_i (cmd_i),
      .valid_o(queue_valid),
      .ready_i(rd_cmd_ready_i),
      .data_o (queue_head),
      .count_o(queue_count)
  );

  assign cmd_ready_o    = queue_ready;
  assign rd_cmd_valid_o = queue_valid;
  assign rd_cmd_o       = queue_head.cmd;
  assign issue          = queue_valid && rd_cmd_ready_i;

  // slots of the reads in flight
  always_ff @(posedge clk_i) begin
    if (issue) begin
      tag_q[tag_wr_q]       <= queue_head.slot;
      tag_hold_q[tag_wr_q]  <= queue_head.hold;
      tag_index_q[tag_wr_q] <= hold_issued_q;
    end
  end

  // A held read waits in the flash until it is taken or dropped, in order. A dropped read is
  // still read out, because the flash sends every page it has read, but nothing of it is kept.
  assign undecided = hold_in_q - decided_q;
  assign beat_index = beat_index_q;
  assign beat_undecided = beat_hold_q && ((beat_index - decided_q) < undecided);
  assign drop_marked = beat_hold_q && drop_q[beat_index];
  assign beat_drop = drop_marked && !beat_undecided;

  // The entry at the beat pointer is kept in registers, because the choice out of the tag table
  // sat in front of the ready and the line write. It is taken from the issue when the pointer
  // names the entry being written, and from the table when the pointer moves on.
  // The last beat of a page never waits for a decision, because its first beat did, so the
  // advance leaves the decision out and the count of held reads out of the tag path.
  assign beat_advance = beat_valid && (beat_q == 10'd1023) && beat_clear;
  assign beat_tag_after = tag_beat_q + 1'b1;
  assign beat_tag_next = beat_advance ? beat_tag_after : tag_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_slot_q  <= '0;
      beat_hold_q  <= 1'b0;
      beat_index_q <= '0;
    end else if (issue && (tag_wr_q == beat_tag_next)) begin
      beat_slot_q  <= queue_head.slot;
      beat_hold_q  <= queue_head.hold;
      beat_index_q <= hold_issued_q;
    end else if (beat_advance) begin
      beat_slot_q  <= tag_q[beat_tag_after];
      beat_hold_q  <= tag_hold_q[beat_tag_after];
      beat_index_q <= tag_index_q[beat_tag_after];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_in_q     <= '0;
      hold_issued_q <= '0;
      decided_q     <= '0;
      drop_q        <= '0;
    end else begin
      if (cmd_valid_i && cmd_ready_o && cmd_i.hold) begin
        hold_in_q <= hold_in_q + 1'b1;
      end
      if (issue && queue_head.hold) begin
        hold_issued_q <= hold_issued_q + 1'b1;
      end
      if (drop_i) begin
        for (int k = 0; k < TagDepth; k++) begin
          if ((TagBits'(k) - decided_q) < undecided) drop_q[k] <= 1'b1;
        end
        decided_q <= hold_in_q;
      end else if (release_i) begin
        drop_q[decided_q] <= 1'b0;
        decided_q <= decided_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_q      <= '0;
      tag_done_q    <= '0;
      outstanding_q <= '0;
    end else begin
      if (issue) begin
        tag_wr_q <= tag_wr_q + 1'b1;
      end
      if (done_fire) begin
        tag_done_q <= tag_done_q + 1'b1;
      end
      outstanding_q <= outstanding_q + (TagBits + 1)'(issue) - (TagBits + 1)'(done_fire);
    end
  end

  // The read beats pass a skid, so the ready that the lane engine sees is a register and not the
  // choice of the tag and slot below. A page's status leaves the lane engine after its last beat
  // and can overtake that beat in the skid, so it is held until the beat is out.
  rfdr_skid #(
      .data_t(fl_beat_t)
  ) u_rd_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rd_valid_i),
      .ready_o(rd_ready_o),
      .data_i (rd_i),
      .valid_o(beat_valid),
      .ready_i(beat_ready),
      .data_o (beat)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_in_skid_q <= 1'b0;
      sts_hold_q     <= 1'b0;
    end else begin
      if (rd_valid_i && rd_ready_o && rd_i.last) begin
        last_in_skid_q <= 1'b1;
      end else if (beat_fire && beat.last) begin
        last_in_skid_q <= 1'b0;
      end
      if (rd_sts_valid_i) begin
        sts_hold_q <= 1'b1;
      end else if (sts_valid) begin
        sts_hold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_sts_valid_i) begin
      sts_held_q <= rd_sts_i;
    end
  end

  assign sts_valid = sts_hold_q && !last_in_skid_q;

  // beats into lines, the read pauses while a full line waits for staging
  assign line_full = (beat_q[2:0] == 3'd7);
  assign beat_clear = !pend_valid_q && (tag_beat_q != tag_wr_q) &&
      (drop_marked || !slot_wait_i[beat_slot_q]);
  assign beat_ready = beat_clear && !beat_undecided;
  assign beat_fire = beat_valid && beat_ready;
  assign pend_fire = pend_valid_q && stg_ready_i;
  assign drop_last = beat_advance && drop_marked;

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      fill_q[beat_q[2:0]] <= beat.data;
    end
    if (beat_fire && line_full) begin
      pend_line_q <= {beat_slot_q, LaneIndex, beat_q[9:3]};
      pend_last_q <= (beat_q[9:3] == TrailerLine);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      tag_beat_q   <= '0;
      tag_drop_q   <= '0;
      pend_valid_q <= 1'b0;
    end else begin
      if (beat_fire) begin
        beat_q <= beat_q + 1'b1;
        tag_drop_q[tag_beat_q] <= beat_drop;
        if (beat_advance) begin
          tag_beat_q <= beat_tag_after;
        end
      end
      if (beat_fire && line_full && !beat_drop) begin
        pend_valid_q <= 1'b1;
      end else if (pend_fire) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  assign stg_valid_o = pend_valid_q;
  assign stg_line_o = pend_line_q;
  assign stg_data_o = fill_q;

  // The held status is taken no earlier than the cycle after the last beat, and the trailer's crc
  // word is taken at the beat before that, once both of its halves are in the line.
  assign crc_word = secded_decode({fill_q[5], fill_q[4]});
  assign trl_line = beat_fire && line_full && (beat_q[9:3] == TrailerLine);
  assign trl_crc_beat = beat_fire && (beat_q == {TrailerLine, 3'd6});

  // a unit is reported once its status is in and its last line is in staging
  assign done_fire = (sts_count_q != '0) && (written_q != '0);

  always_ff @(posedge clk_i) begin
    if (trl_crc_beat) begin
      trl_crc_q <= crc_word.data[31:0];
    end
    if (sts_valid) begin
      sts_q[sts_wr_q].fail   <= sts_held_q.fail;
      sts_q[sts_wr_q].crc_ok <= (sts_held_q.body_crc == trl_crc_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sts_wr_q      <= 1'b0;
      sts_rd_q      <= 1'b0;
      sts_count_q   <= '0;
      written_q     <= '0;
      trl_pending_q <= 1'b0;
      done_valid_o  <= 1'b0;
    end else begin
      if (trl_line) begin
        trl_pending_q <= 1'b1;
      end else if (sts_valid) begin
        trl_pending_q <= 1'b0;
      end
      if (sts_valid) begin
        sts_wr_q <= !sts_wr_q;
      end
      if (done_fire) begin
        sts_rd_q <= !sts_rd_q;
      end
      sts_count_q  <= sts_count_q + 2'(sts_valid) - 2'(done_fire);
      written_q    <= written_q + 2'(pend_fire && pend_last_q) + 2'(drop_last) - 2'(done_fire);
      done_valid_o <= done_fire && !tag_drop_q[tag_done_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_fire) begin
      done_o.slot   <= tag_q[tag_done_q];
      done_o.fail   <= sts_q[sts_rd_q].fail;
      done_o.crc_ok <= sts_q[sts_rd_q].crc_ok;
    end
  end

  // reads that wait for a decision do not keep the lane busy
  assign idle_o = ((TagBits + 2)'(outstanding_q) + (TagBits + 2)'(queue_count) ==
                   (TagBits + 2)'(undecided)) && !pend_valid_q;

  // assertions, each one cycle late because the first edge can come before reset
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (1'b1 ##1 (outstanding_q <= (TagBits + 1)'(TagDepth)));
  assert property (1'b1 ##1 (sts_valid) |-> sts_count_q != 2'd2);
  assert property (1'b1 ##1 (sts_valid) |-> outstanding_q != '0);
  assert property (1'b1 ##1 (beat_fire && beat.last) |-> beat_q == 10'd1023);
  // one page's status at a time: the next page's last beat cannot pass the skid before it
  assert property (1'b1 ##1 (rd_sts_valid_i) |-> !sts_hold_q);
  assert property (1'b1 ##1 (rd_valid_i && rd_ready_o && rd_i.last) |-> !last_in_skid_q);
  assert property (1'b1 ##1 (beat_q != '0) && !beat_drop |-> !slot_wait_i[tag_q[tag_beat_q]]);
  assert property (1'b1 ##1 (tag_beat_q != tag_wr_q) |-> beat_slot_q == tag_q[tag_beat_q] &&
                   beat_hold_q == tag_hold_q[tag_beat_q] && beat_index_q == tag_index_q[tag_beat_q]);
  assert property (1'b1 ##1 (beat_q != '0) |-> !beat_undecided);
  assert property (1'b1 ##1 (release_i) |-> (undecided != '0) && !drop_i);
  assert property (1'b1 ##1 (drop_i) |-> !(cmd_valid_i && cmd_i.hold));
  assert property (1'b1 ##1 (pend_fire) |-> !drop_last);
  assert property (1'b1 ##1 (beat_q == 10'd1023) |-> beat_advance == beat_fire);
  assert property (stg_valid_o && !stg_ready_i |=> stg_valid_o && $stable(stg_line_o));
  assert property (stg_valid_o && !stg_ready_i |=> $stable(stg_data_o));
  assert property (rd_cmd_valid_o && !rd_cmd_ready_i |=> rd_cmd_valid_o && $stable(rd_cmd_o));
  assert property (1'b1 ##1 (sts_valid) |-> trl_pending_q);
  assert property (1'b1 ##1 (trl_line) |-> !trl_pending_q || sts_valid);

endmodule
