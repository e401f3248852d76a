module rfdr_lane_engine
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg,
    parameter int unsigned Lane = 0,
    parameter type flash_req_t = rfdr_pkg::flash_req_t,
    parameter type flash_rsp_t = rfdr_pkg::flash_rsp_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    output flash_req_t         flash_req_o,
    input  flash_rsp_t         flash_rsp_i,
    input  logic               prog_valid_i,
    output logic               prog_ready_o,
    input  prog_cmd_t          prog_i,
    input  logic               prog_go_i,
    input  logic               prog_drop_i,
    input  logic               wdata_valid_i,
    output logic               wdata_ready_o,
    input  logic        [31:0] wdata_i,
    output logic               done_valid_o,
    output prog_done_t         done_o,
    output logic               replay_req_o,
    output logic               map_req_valid_o,
    output map_req_t           map_req_o,
    input  logic               map_rsp_valid_i,
    input  block_t             map_rsp_block_i,
    output logic               spare_req_valid_o,
    output map_req_t           spare_req_o,
    input  logic               spare_rsp_valid_i,
    input  spare_rsp_t         spare_rsp_i,
    input  logic               erase_valid_i,
    output logic               erase_ready_o,
    input  block_t             erase_block_i,
    output logic               erase_done_valid_o,
    output erase_done_t        erase_done_o,
    input  logic               rd_cmd_valid_i,
    output logic               rd_cmd_ready_o,
    input  read_cmd_t          rd_cmd_i,
    output logic               rd_valid_o,
    input  logic               rd_ready_i,
    output fl_beat_t           rd_o,
    output logic               rd_sts_valid_o,
    output read_sts_t          rd_sts_o,
    output logic               idle_o
);

  localparam int unsigned BeatWidth = $clog2(UnitBeats);
  localparam logic [BeatWidth-1:0] LastBeat = BeatWidth'(UnitBeats - 1);
  localparam logic [BeatWidth-1:0] LastBodyBeat = BeatWidth'(BodyBeats - 1);
  localparam logic [1:0] MaxSpares = 2'd2;
  localparam int unsigned ReadsAhead = 2;

  typedef enum logic [2:0] {
    PgIdle,
    PgStart,
    PgCmd,
    PgData,
    PgStatus,
    PgSpare
  } prog_state_e;

  typedef enum logic [1:0] {
    HoldEmpty,
    HoldMap,
    HoldMapWait,
    HoldReady
  } hold_state_e;

  typedef enum logic [1:0] {
    RdIdle,
    RdMap,
    RdMapWait,
    RdIssue
  } read_state_e;

  // flash command register, shared by program, erase and read
  logic                              cmd_valid_q;
  fl_cmd_t                           cmd_q;
  logic                              cmd_fire;
  logic                              cmd_free;
  logic                              cmd_load_prog;
  logic                              cmd_load_erase;
  logic                              cmd_load_read;
  logic                              sts_ready_q;
  logic                              sts_valid_q;
  fl_sts_t                           sts_q;
  logic                              sts_prog;
  logic                              sts_erase;
  logic                              sts_read;

  // space manager lookups
  logic                              map_req_valid_q;
  map_req_t                          map_req_q;
  logic                              map_wait_q;
  logic                              map_for_read_q;
  logic                              map_busy;
  logic                              map_hold;
  logic                              map_read;
  logic                              spare_req_valid_q;

  // command taken and not started
  hold_state_e                       hold_state_q;
  trl_fields_t                       hold_fields_q;
  logic        [          9:0]       hold_body_beats_q;
  logic        [          1:0]       hold_tail_q;
  block_t                            hold_block_q;
  logic                              hold_mapped;
  logic                              go_q;

  // program
  prog_state_e                       pg_state_q;
  logic                              prog_ready_q;
  logic                              prog_fire;
  logic                              prog_start;
  logic                              prog_retry;
  logic                              prog_fail_sts;
  trl_fields_t                       fields_q;
  logic        [          9:0]       body_beats_q;
  logic        [          1:0]       body_tail_q;
  block_t                            prog_block_q;
  logic        [          1:0]       spares_used_q;
  logic        [BeatWidth-1:0]       beat_q;
  logic        [  BeatWidth:0]       sent_q;
  logic        [          3:0][63:0] trailer_q;
  trl_fields_t                       trailer_source;
  logic        [          3:0][55:0] trailer_words;
  logic                              unit_fed_q;
  fl_beat_t                          beat_next;
  logic                              wr_room;
  logic                              wr_valid;
  fl_beat_t                          wr_beat;
  logic        [          1:0]       wr_count;
  logic                              wr_fire;
  logic                              from_wdata;
  logic                              load_slot;
  logic                              load;
  logic        [         31:0]       beat_data;
  logic                              done_valid_q;
  logic                              done_fail_q;
  logic                              sts_done;
  logic                              replay_q;
  logic                              pack_q;
  logic                              prog_crc_last_q;
  logic                              prog_crc_done_q;

  // erase
  logic                              erase_ready_q;
  logic                              erase_held_q;
  logic                              erase_busy_q;
  block_t                            erase_block_q;
  logic                              erase_done_valid_q;
  logic                              erase_fail_q;

  // read
  read_state_e                       rd_state_q;
  logic                              rd_cmd_ready_q;
  map_req_t                          rd_cmd_q;
  block_t                            rd_block_q;
  logic        [          1:0]       rd_out_q;
  logic        [          1:0]       rd_array_q;
  logic                              rd_issue_ok;
  logic                              rd_in_valid;
  logic                              rd_in_ready;
  logic                              rd_in_fire;
  logic        [BeatWidth-1:0]       rd_in_beat_q;
  logic                              rd_out_fire;
  logic        [BeatWidth-1:0]       rd_beat_q;
  logic                              rd_last_out_q;
  logic                              rd_crc_last_q;
  logic                              rd_crc_done_q;
  logic        [         31:0]       rd_crc_q;
  logic                              rd_fail_valid;
  logic                              rd_fail_head;
  logic                              rd_fail_pop;
  logic        [          1:0]       rd_fail_count;
  logic                              rd_fail_ready;
  logic                              rd_sts_valid_q;
  read_sts_t                         rd_sts_q;

  // body crc, shared because programs and reads never overlap
  logic                              crc_init;
  logic                              crc_valid;
  logic        [         31:0]       crc_data;
  logic                              crc_init_q;
  logic                              crc_valid_q;
  logic        [         31:0]       crc_data_q;
  logic        [         31:0]       crc;

  logic                              idle_q;

  // command arbitration, program first, then erase, then read
  assign cmd_fire = cmd_valid_q && flash_rsp_i.cmd_ready;
  assign cmd_free = !cmd_valid_q;
  assign prog_start = cmd_free && (pg_state_q == PgIdle) && (hold_state_q == HoldReady) &&
      (go_q || prog_go_i) && !prog_drop_i && (rd_out_q == '0);
  assign prog_retry = cmd_free && (pg_state_q == PgStart) && (rd_out_q == '0) &&
      (wdata_valid_i || body_beats_q == '0);
  assign cmd_load_prog = prog_start || prog_retry;
  assign cmd_load_erase = cmd_free && !cmd_load_prog && erase_held_q;
  assign cmd_load_read = cmd_free && !cmd_load_prog && !cmd_load_erase &&
      (rd_state_q == RdIssue) && rd_issue_ok;

  // one read in array time at a time, the next one issued once data is coming
  assign rd_issue_ok = (pg_state_q == PgIdle) && (hold_state_q == HoldEmpty) &&
      (rd_array_q == '0) && (rd_out_q < 2'(ReadsAhead));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
      sts_ready_q <= 1'b0;
    end else begin
      sts_ready_q <= 1'b1;
      if (cmd_fire) begin
        cmd_valid_q <= 1'b0;
      end
      if (prog_start) begin
        cmd_valid_q <= 1'b1;
        cmd_q       <= '{op: FlProgram, block: hold_block_q, page: hold_fields_q.page};
      end else if (prog_retry) begin
        cmd_valid_q <= 1'b1;
        cmd_q       <= '{op: FlProgram, block: prog_block_q, page: fields_q.page};
      end else if (cmd_load_erase) begin
        cmd_valid_q <= 1'b1;
        cmd_q       <= '{op: FlErase, block: erase_block_q, page: '0};
      end else if (cmd_load_read) begin
        cmd_valid_q <= 1'b1;
        cmd_q       <= '{op: FlRead, block: rd_block_q, page: rd_cmd_q.page};
      end
    end
  end

  // status taken at the port and decoded a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sts_valid_q <= 1'b0;
      sts_q       <= '0;
    end else begin
      sts_valid_q <= flash_rsp_i.sts_valid && sts_ready_q;
      sts_q       <= flash_rsp_i.sts;
    end
  end

  assign sts_prog  = sts_valid_q && sts_q.op == FlProgram;
  assign sts_erase = sts_valid_q && sts_q.op == FlErase;
  assign sts_read  = sts_valid_q && sts_q.op == FlRead;

  // map port, held command first. No lookup is made while a spare is being taken, because the
  // spare can remap the held page.
  assign map_busy  = map_req_valid_q || map_wait_q;
  assign map_hold  = !map_busy && (hold_state_q == HoldMap) && (pg_state_q != PgSpare);
  assign map_read  = !map_busy && !map_hold && (rd_state_q == RdMap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_req_valid_q <= 1'b0;
      map_req_q       <= '0;
      map_wait_q      <= 1'b0;
      map_for_read_q  <= 1'b0;
    end else begin
      map_req_valid_q <= map_hold || map_read;
      if (map_hold) begin
        map_req_q      <= '{block: hold_fields_q.block, page: hold_fields_q.page};
        map_for_read_q <= 1'b0;
      end else if (map_read) begin
        map_req_q      <= rd_cmd_q;
        map_for_read_q <= 1'b1;
      end
      if (map_req_valid_q) begin
        map_wait_q <= 1'b1;
      end
      if (map_rsp_valid_i) begin
        map_wait_q <= 1'b0;
      end
    end
  end

  // held command
  assign prog_fire = prog_valid_i && prog_ready_q;
  assign hold_mapped = (hold_state_q == HoldMapWait) && map_rsp_valid_i && !map_for_read_q;
  assign prog_fail_sts = (pg_state_q == PgStatus) && sts_prog && sts_q.fail;

  // A program status is reported in the cycle it is decoded, so the stripe writer can start the
  // held program a cycle sooner. The decode uses only the status register and the state, and a
  // refused spare is reported a cycle after its response.
  assign sts_done = (pg_state_q == PgStatus) && sts_prog &&
      (!sts_q.fail || spares_used_q == MaxSpares);

  // A fail of the running program sends the held command back to its lookup, and a lookup still
  // in flight is then ignored. The spare taken next can remap the held page.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_state_q      <= HoldEmpty;
      go_q              <= 1'b0;
      prog_ready_q      <= 1'b0;
      hold_body_beats_q <= '0;
    end else begin
      go_q         <= (go_q || prog_go_i) && !prog_start && !prog_drop_i;
      prog_ready_q <= prog_drop_i || prog_start || (hold_state_q == HoldEmpty && !prog_fire);
      if (prog_ready_q) begin
        hold_body_beats_q <= 10'((prog_i.body_bytes + 13'd3) >> 2);
      end

      case (hold_state_q)
        HoldEmpty: begin
          if (prog_fire) begin
            hold_state_q <= HoldMap;
          end
        end
        HoldMap: begin
          if (map_hold) begin
            hold_state_q <= HoldMapWait;
          end
        end
        HoldMapWait: begin
          if (hold_mapped) begin
            hold_state_q <= HoldReady;
          end
        end
        HoldReady: begin
          if (prog_start) begin
            hold_state_q <= HoldEmpty;
          end
        end
        default: hold_state_q <= HoldEmpty;
      endcase

      if (prog_fail_sts && hold_state_q != HoldEmpty) begin
        hold_state_q <= HoldMap;
      end
      if (prog_drop_i) begin
        hold_state_q <= HoldEmpty;
      end
    end
  end

  // the command is captured while the engine is ready, so the last copy is the one taken
  always_ff @(posedge clk_i) begin
    if (prog_ready_q) begin
      hold_fields_q <= prog_i.trailer;
      hold_tail_q   <= prog_i.body_bytes[1:0];
    end
    if (hold_mapped) begin
      hold_block_q <= map_rsp_block_i;
    end
  end

  // program sequence
  assign wr_fire = wr_valid && flash_rsp_i.wr_ready;
  assign from_wdata = {1'b0, beat_q} < {1'b0, body_beats_q};
  assign load_slot = (pg_state_q == PgData) && !unit_fed_q && wr_room;
  assign load = load_slot && (!from_wdata || wdata_valid_i);
  assign wdata_ready_o = load_slot && from_wdata;

  // unit bytes past the body count in the last body beat are fill
  always_comb begin
    beat_data = '1;
    if (from_wdata) begin
      beat_data = wdata_i;
      if ({1'b0, beat_q} == {1'b0, body_beats_q} - 11'd1 && body_tail_q != '0) begin
        for (int unsigned b = 1; b < 4; b++) begin
          if (2'(b) >= body_tail_q) begin
            beat_data[8*b+:8] = FillByte;
          end
        end
      end
    end else if (beat_q > LastBodyBeat) begin
      beat_data = beat_q[0] ? trailer_q[beat_q[2:1]][63:32] : trailer_q[beat_q[2:1]][31:0];
    end
  end

  // Packed from the fields a cycle after the program starts, and word 2 again once the body crc is
  // known. The crc is not yet valid at the first packing, and word 2 leaves only after the body.
  always_comb begin
    trailer_source = fields_q;
    trailer_source.body_crc = crc;
    trailer_words = trailer_pack(trailer_source);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pg_state_q        <= PgIdle;
      spares_used_q     <= '0;
      beat_q            <= '0;
      sent_q            <= '0;
      unit_fed_q        <= 1'b0;
      done_valid_q      <= 1'b0;
      done_fail_q       <= 1'b0;
      replay_q          <= 1'b0;
      spare_req_valid_q <= 1'b0;
      pack_q            <= 1'b0;
      prog_crc_last_q   <= 1'b0;
      prog_crc_done_q   <= 1'b0;
      body_beats_q      <= '0;
    end else begin
      done_valid_q      <= 1'b0;
      replay_q          <= 1'b0;
      spare_req_valid_q <= 1'b0;
      pack_q            <= prog_start;
      prog_crc_last_q   <= load && beat_q == LastBodyBeat;
      prog_crc_done_q   <= prog_crc_last_q;

      if (wr_fire) begin
        sent_q <= sent_q + 1'b1;
      end
      if (load) begin
        beat_q     <= beat_q + 1'b1;
        unit_fed_q <= beat_q == LastBeat;
      end

      case (pg_state_q)
        PgIdle: begin
          spares_used_q <= '0;
          body_beats_q  <= hold_body_beats_q;
          sent_q        <= '0;
          unit_fed_q    <= 1'b0;
          if (prog_start) begin
            pg_state_q <= PgCmd;
          end
        end
        PgStart: begin
          if (prog_retry) begin
            pg_state_q <= PgCmd;
            beat_q     <= '0;
            sent_q     <= '0;
            unit_fed_q <= 1'b0;
          end
        end
        PgCmd: begin
          if (cmd_fire) begin
            pg_state_q <= PgData;
          end
        end
        PgData: begin
          if (unit_fed_q && !wr_valid) begin
            pg_state_q <= PgStatus;
          end
        end
        PgStatus: begin
          if (sts_prog) begin
            if (!sts_q.fail || spares_used_q == MaxSpares) begin
              pg_state_q <= PgIdle;
            end else begin
              pg_state_q        <= PgSpare;
              spare_req_valid_q <= 1'b1;
            end
          end
        end
        PgSpare: begin
          if (spare_rsp_valid_i) begin
            if (spare_rsp_i.ok) begin
              pg_state_q    <= PgStart;
              spares_used_q <= spares_used_q + 1'b1;
              replay_q      <= 1'b1;
            end else begin
              pg_state_q   <= PgIdle;
              done_valid_q <= 1'b1;
              done_fail_q  <= 1'b1;
            end
          end
        end
        default: pg_state_q <= PgIdle;
      endcase
    end
  end

  // The held command is copied in every idle cycle, so that the start, which depends on the go
  // from the stripe writer, enables only the command register and the states.
  always_ff @(posedge clk_i) begin
    if (pg_state_q == PgIdle) begin
      fields_q     <= hold_fields_q;
      body_tail_q  <= hold_tail_q;
      prog_block_q <= hold_block_q;
    end
    if (pack_q) begin
      for (int unsigned w = 0; w < 4; w++) begin
        trailer_q[w] <= {secded_check(trailer_words[w]), trailer_words[w]};
      end
    end
    if (prog_crc_done_q) begin
      trailer_q[2] <= {secded_check(trailer_words[2]), trailer_words[2]};
    end
    if (pg_state_q == PgSpare && spare_rsp_valid_i && spare_rsp_i.ok) begin
      prog_block_q <= spare_rsp_i.spare;
    end
  end

  // The channel's wr_ready is a late input with a long route, so it drives only the pointer and
  // count of this two-entry queue, whose own ready is registered.
  assign beat_next = '{data: beat_data, last: beat_q == LastBeat};

  rfdr_fifo #(
      .data_t(fl_beat_t),
      .Depth (2)
  ) u_wr_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(load),
      .ready_o(wr_room),
      .data_i (beat_next),
      .valid_o(wr_valid),
      .ready_i(flash_rsp_i.wr_ready),
      .data_o (wr_beat),
      .count_o(wr_count)
  );

  // erase beside a program or read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_ready_q      <= 1'b0;
      erase_held_q       <= 1'b0;
      erase_busy_q       <= 1'b0;
      erase_block_q      <= '0;
      erase_done_valid_q <= 1'b0;
      erase_fail_q       <= 1'b0;
    end else begin
      erase_done_valid_q <= 1'b0;
      if (erase_valid_i && erase_ready_q) begin
        erase_held_q  <= 1'b1;
        erase_block_q <= erase_block_i;
      end else if (cmd_load_erase) begin
        erase_held_q <= 1'b0;
        erase_busy_q <= 1'b1;
      end
      if (sts_erase) begin
        erase_busy_q       <= 1'b0;
        erase_done_valid_q <= 1'b1;
        erase_fail_q       <= sts_q.fail;
      end
      erase_ready_q <= !(erase_valid_i && erase_ready_q) && !erase_held_q && !erase_busy_q &&
          !cmd_load_erase;
    end
  end

  // read commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q     <= RdIdle;
      rd_cmd_ready_q <= 1'b0;
      rd_cmd_q       <= '0;
      rd_block_q     <= '0;
      rd_out_q       <= '0;
      rd_array_q     <= '0;
    end else begin
      rd_cmd_ready_q <= 1'b0;
      case (rd_state_q)
        RdIdle: begin
          rd_cmd_ready_q <= 1'b1;
          if (rd_cmd_valid_i && rd_cmd_ready_q) begin
            rd_cmd_ready_q <= 1'b0;
            rd_cmd_q       <= '{block: rd_cmd_i.block, page: rd_cmd_i.page};
            rd_block_q     <= rd_cmd_i.block;
            rd_state_q     <= rd_cmd_i.physical ? RdIssue : RdMap;
          end
        end
        RdMap: begin
          if (map_read) begin
            rd_state_q <= RdMapWait;
          end
        end
        RdMapWait: begin
          if (map_rsp_valid_i && map_for_read_q) begin
            rd_block_q <= map_rsp_block_i;
            rd_state_q <= RdIssue;
          end
        end
        RdIssue: begin
          if (cmd_load_read) begin
            rd_state_q     <= RdIdle;
            rd_cmd_ready_q <= 1'b1;
          end
        end
        default: rd_state_q <= RdIdle;
      endcase

      rd_out_q   <= rd_out_q + 2'(cmd_load_read) - 2'(rd_sts_valid_q);
      rd_array_q <= rd_array_q + 2'(cmd_load_read) - 2'(rd_in_fire && rd_in_beat_q == '0);
    end
  end

  // read data, registered toward the scanner
  assign rd_in_valid = flash_rsp_i.rd_valid;
  assign rd_in_fire  = rd_in_valid && rd_in_ready;

  rfdr_skid #(
      .data_t(fl_beat_t)
  ) u_rd_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rd_in_valid),
      .ready_o(rd_in_ready),
      .data_i (flash_rsp_i.rd),
      .valid_o(rd_valid_o),
      .ready_i(rd_ready_i),
      .data_o (rd_o)
  );

  assign rd_out_fire = rd_valid_o && rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_in_beat_q   <= '0;
      rd_beat_q      <= '0;
      rd_last_out_q  <= 1'b0;
      rd_crc_last_q  <= 1'b0;
      rd_crc_done_q  <= 1'b0;
      rd_sts_valid_q <= 1'b0;
      rd_sts_q       <= '0;
      rd_crc_q       <= '0;
    end else begin
      if (rd_in_fire) begin
        rd_in_beat_q <= rd_in_beat_q + 1'b1;
      end
      if (rd_out_fire) begin
        rd_beat_q <= rd_beat_q + 1'b1;
      end
      rd_crc_last_q <= rd_out_fire && rd_beat_q == LastBodyBeat;
      rd_crc_done_q <= rd_crc_last_q;
      if (rd_crc_done_q) begin
        rd_crc_q <= crc;
      end

      rd_sts_valid_q <= 1'b0;
      if (rd_out_fire && rd_beat_q == LastBeat) begin
        rd_last_out_q <= 1'b1;
      end else if (rd_last_out_q && rd_fail_valid) begin
        rd_last_out_q     <= 1'b0;
        rd_sts_valid_q    <= 1'b1;
        rd_sts_q.fail     <= rd_fail_head;
        rd_sts_q.body_crc <= rd_crc_q;
      end
    end
  end

  assign rd_fail_pop = rd_last_out_q && rd_fail_valid;

  rfdr_fifo #(
      .data_t(logic),
      .Depth (ReadsAhead)
  ) u_rd_fail_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(sts_read),
      .ready_o(rd_fail_ready),
      .data_i (sts_q.fail),
      .valid_o(rd_fail_valid),
      .ready_i(rd_fail_pop),
      .data_o (rd_fail_head),
      .count_o(rd_fail_count)
  );

  // body crc over the beats as they leave, a cycle behind them
  always_comb begin
    if (pg_state_q != PgIdle) begin
      crc_valid = load && beat_q <= LastBodyBeat;
      crc_init  = load && beat_q == '0;
      crc_data  = beat_data;
    end else begin
      crc_valid = rd_out_fire && rd_beat_q <= LastBodyBeat;
      crc_init  = rd_out_fire && rd_beat_q == '0;
      crc_data  = rd_o.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_init_q  <= 1'b0;
      crc_valid_q <= 1'b0;
      crc_data_q  <= '0;
    end else begin
      crc_init_q  <= crc_init;
      crc_valid_q <= crc_valid;
      crc_data_q  <= crc_data;
    end
  end

  rfdr_crc32 #(
      .Bytes(4)
  ) u_crc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .init_i  (crc_init_q),
      .valid_i (crc_valid_q),
      .data_i  (crc_data_q),
      .nbytes_i(3'd4),
      .crc_o   (crc)
  );

  // outputs
  always_comb begin
    flash_req_o           = '0;
    flash_req_o.cmd_valid = cmd_valid_q;
    flash_req_o.cmd       = cmd_q;
    flash_req_o.wr_valid  = wr_valid;
    flash_req_o.wr        = wr_beat;
    flash_req_o.rd_ready  = rd_in_ready;
    flash_req_o.sts_ready = sts_ready_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= (pg_state_q == PgIdle) && (hold_state_q == HoldEmpty) && (rd_state_q == RdIdle) &&
          (rd_out_q == '0) && !erase_held_q && !erase_busy_q && !cmd_valid_q && !wr_valid &&
          !rd_valid_o && !rd_last_out_q && !rd_sts_valid_q && !done_valid_q;
    end
  end

  assign prog_ready_o       = prog_ready_q;
  assign done_valid_o       = sts_done || done_valid_q;
  assign done_o.fail        = sts_done ? sts_q.fail : done_fail_q;
  assign replay_req_o       = replay_q;
  assign map_req_valid_o    = map_req_valid_q;
  assign map_req_o          = map_req_q;
  assign spare_req_valid_o  = spare_req_valid_q;
  assign spare_req_o        = '{block: fields_q.block, page: fields_q.page};
  assign erase_ready_o      = erase_ready_q;
  assign erase_done_valid_o = erase_done_valid_q;
  assign erase_done_o.fail  = erase_fail_q;
  assign rd_cmd_ready_o     = rd_cmd_ready_q;
  assign rd_sts_valid_o     = rd_sts_valid_q;
  assign rd_sts_o           = rd_sts_q;
  assign idle_o             = idle_q;

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // channel handshakes
  assert property (cmd_valid_q && !flash_rsp_i.cmd_ready |=> cmd_valid_q && $stable(cmd_q));
  assert property (wr_valid && !flash_rsp_i.wr_ready |=> wr_valid && $stable(wr_beat));
  assert property (cmd_valid_q |-> !cmd_load_prog && !cmd_load_erase && !cmd_load_read);
  assert property (prog_fire |-> prog_i.trailer.lane == 2'(Lane));
  assert property (prog_fire |-> prog_i.body_bytes <= 13'(UnitBodyBytes));
  assert property (prog_fire |-> 32'(prog_i.trailer.page) < Cfg.PagesPerBlock);
  assert property (rd_cmd_valid_i |-> 32'(rd_cmd_i.page) < Cfg.PagesPerBlock);
  assert property (erase_valid_i |-> 32'(erase_block_i) < Cfg.BlocksPerLane);
  assert property (wdata_valid_i && wdata_ready_o |-> pg_state_q == PgData && from_wdata);

  // exactly one unit of beats per program and per read
  assert property (wr_fire |-> pg_state_q == PgData && sent_q < (BeatWidth + 1)'(UnitBeats));
  assert property (wr_fire |-> wr_beat.last == (sent_q == (BeatWidth + 1)'(UnitBeats - 1)));
  assert property (wr_count != '0 |-> pg_state_q == PgData);
  assert property (unit_fed_q && pg_state_q == PgData |-> beat_q == '0);
  assert property (sts_prog |-> pg_state_q == PgStatus && sent_q == (BeatWidth + 1)'(UnitBeats));
  assert property (pg_state_q == PgStatus |-> beat_q == '0 && unit_fed_q && !wr_valid);
  assert property (pg_state_q == PgIdle |-> beat_q == '0 && !wr_valid);
  assert property (rd_in_fire |-> flash_rsp_i.rd.last == (rd_in_beat_q == LastBeat));
  assert property (rd_in_fire |-> rd_out_q != '0 && pg_state_q == PgIdle);
  assert property (rd_out_fire |-> rd_o.last == (rd_beat_q == LastBeat));

  // one erase at a time, statuses only for commands in flight
  assert property (cmd_load_erase |-> !erase_busy_q);
  assert property (sts_erase |-> erase_busy_q);
  assert property (sts_read |-> rd_out_q != '0 && rd_fail_ready);
  assert property (rd_fail_count <= rd_out_q);
  assert property (rd_out_q <= 2'(ReadsAhead) && rd_array_q <= rd_out_q);
  assert property (cmd_load_prog |-> rd_out_q == '0);
  assert property (map_rsp_valid_i |-> map_wait_q);
  assert property (spare_rsp_valid_i |-> pg_state_q == PgSpare);
  assert property (replay_req_o |-> spares_used_q <= MaxSpares);

  // go and drop, at most one command held
  assert property (prog_go_i |-> hold_state_q != HoldEmpty && !go_q);
  assert property (go_q |-> hold_state_q != HoldEmpty);
  assert property (prog_drop_i |=> hold_state_q == HoldEmpty && !go_q);
  assert property (prog_ready_q |-> hold_state_q == HoldEmpty);
  assert property (prog_start |-> (go_q || prog_go_i) && !prog_drop_i && hold_state_q == HoldReady);
  assert property (cmd_valid_q && cmd_q.op == FlProgram |-> pg_state_q == PgCmd);
  assert property (pg_state_q == PgCmd |=> pg_state_q inside {PgCmd, PgData});
  assert property (hold_state_q inside {HoldMapWait, HoldReady} |-> pg_state_q != PgSpare);

endmodule
