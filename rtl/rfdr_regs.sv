module rfdr_regs
  import rfdr_pkg::*;
#(
    parameter rfdr_cfg_t Cfg = RfdrDefaultCfg,
    parameter type apb_req_t = rfdr_pkg::apb_req_t,
    parameter type apb_rsp_t = rfdr_pkg::apb_rsp_t,
    localparam int unsigned IdleUnits = 9
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // pprot and pstrb are ignored, every write stores the whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                   apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                   apb_rsp_o,
    output ring_cfg_t                  ring_cfg_o,
    input  ring_sts_t                  ring_sts_i,
    output mode_t                      mode_o,
    input  logic                       mode_set_i,
    input  mode_t                      mode_new_i,
    input  logic                       mode_adopt_i,
    input  lsn_t                       next_lsn_i,
    input  logic                       gen_used_i,
    output logic                       lsn_wr_o,
    output lsn_t                       lsn_wdata_o,
    output logic                       lsn_jump_o,
    input  head_t                      head_i,
    output logic                       head_wr_o,
    output head_t                      head_wdata_o,
    input  ckpt_t                      ckpt_i,
    output logic                       ckpt_wr_o,
    output ckpt_t                      ckpt_wdata_o,
    output logic                       bbt_wr_o,
    output logic       [          1:0] bbt_lane_o,
    output logic       [          3:0] bbt_index_o,
    output bbt_entry_t                 bbt_wdata_o,
    input  bbt_entry_t                 bbt_rdata_i,
    input  logic       [IdleUnits-1:0] unit_idle_i,
    input  logic                       cpl_idle_i,
    input  logic                       desc_idle_i,
    input  logic                       media_fault_i,
    input  logic                       log_full_i,
    input  logic                       scanning_i,
    output logic                       quiesced_o,
    input  logic       [ IrqCount-1:0] irq_event_i,
    input  logic                       err_valid_i,
    input  logic       [          7:0] err_code_i,
    input  addr_t                      err_addr_i,
    output logic                       irq_o
);

  localparam int unsigned WordAddrWidth = 10;
  localparam int unsigned TableWidth = 5;
  localparam int unsigned ReadEntries = 2 ** TableWidth;
  localparam int unsigned GroupWidth = 2;
  localparam int unsigned ReadGroups = 2 ** GroupWidth;
  localparam int unsigned EntryWidth = TableWidth - GroupWidth;
  localparam logic [31:0] IdValue = 32'h5246_4452;
  localparam logic [4:0] MaxSizeLog2 = 5'd15;
  localparam int unsigned QuietCycles = 8;
  localparam int unsigned QuietWidth = $clog2(QuietCycles + 1);
  localparam logic [QuietWidth-1:0] QuietFull = QuietWidth'(QuietCycles);
  localparam int unsigned StartCycles = 3;
  localparam logic [QuietWidth-1:0] StartLimit = QuietWidth'(QuietCycles - StartCycles);
  localparam int unsigned SpaceUnit = 3;

  // word offsets
  localparam logic [WordAddrWidth-1:0] RegId = 10'h000;
  localparam logic [WordAddrWidth-1:0] RegConfig = 10'h001;
  localparam logic [WordAddrWidth-1:0] RegCtrl = 10'h002;
  localparam logic [WordAddrWidth-1:0] RegStatus = 10'h003;
  localparam logic [WordAddrWidth-1:0] RegSqBase = 10'h004;
  localparam logic [WordAddrWidth-1:0] RegSqSize = 10'h005;
  localparam logic [WordAddrWidth-1:0] RegSqTail = 10'h006;
  localparam logic [WordAddrWidth-1:0] RegSqHead = 10'h007;
  localparam logic [WordAddrWidth-1:0] RegCqBase = 10'h008;
  localparam logic [WordAddrWidth-1:0] RegCqSize = 10'h009;
  localparam logic [WordAddrWidth-1:0] RegCqHead = 10'h00A;
  localparam logic [WordAddrWidth-1:0] RegCqTail = 10'h00B;
  localparam logic [WordAddrWidth-1:0] RegMode = 10'h00C;
  localparam logic [WordAddrWidth-1:0] RegGroupCommit = 10'h00D;
  localparam logic [WordAddrWidth-1:0] RegEpoch = 10'h00E;
  localparam logic [WordAddrWidth-1:0] RegNextLsn = 10'h010;
  localparam logic [WordAddrWidth-1:0] RegHead = 10'h011;
  localparam logic [WordAddrWidth-1:0] RegCkptBlock = 10'h014;
  localparam logic [WordAddrWidth-1:0] RegCkptLsn = 10'h015;
  localparam logic [WordAddrWidth-1:0] RegCkptEpoch = 10'h016;
  localparam logic [WordAddrWidth-1:0] RegBbtIndex = 10'h018;
  localparam logic [WordAddrWidth-1:0] RegBbtLogical = 10'h019;
  localparam logic [WordAddrWidth-1:0] RegBbtSpare = 10'h01A;
  localparam logic [WordAddrWidth-1:0] RegIrqStatus = 10'h01C;
  localparam logic [WordAddrWidth-1:0] RegIrqEnable = 10'h01D;
  localparam logic [WordAddrWidth-1:0] RegErrCode = 10'h01E;
  localparam logic [WordAddrWidth-1:0] RegErrAddr = 10'h01F;

  localparam mode_t ResetMode = '{
      lanes: 3'd1,
      segment_kib: 16'd256,
      group_commit: 32'd0,
      epoch: 16'd0
  };

  // interrupt causes that are levels and latch on their rising edge
  localparam logic [IrqCount-1:0] LevelCauses = IrqCount'((1 << IrqLogFull) | (1 << IrqMediaFault));

  logic                           ready_q;
  logic                           start;
  logic                           write;
  logic       [WordAddrWidth-1:0] word_addr;
  logic                           mapped;
  logic                           guarded;
  logic                           ring_register;
  logic                           refused;
  logic                           space_guarded;
  logic                           table_busy;
  logic                           lsn_differs;
  logic                           lsn_behind;
  logic                           lsn_skip;
  logic                           quiet_store;
  logic                           ring_store;
  logic                           read_hit;
  logic                           read_hit_q;
  logic       [             31:0] read_table       [ReadEntries];
  logic       [             31:0] wdata;
  logic       [             31:0] group_data_q     [ ReadGroups];
  logic       [   GroupWidth-1:0] group_select_q;
  logic                           slverr_q;

  logic                           enable_q;
  logic       [             31:5] sq_base_q;
  logic       [              4:0] sq_size_q;
  logic       [             15:0] sq_tail_q;
  logic       [             31:4] cq_base_q;
  logic       [              4:0] cq_size_q;
  logic       [             15:0] cq_head_q;
  logic       [              4:0] size_wdata;
  logic                           sq_restart_q;
  logic                           cq_restart_q;
  mode_t                          mode_q;

  logic                           units_idle;
  logic                           releasing;
  logic                           fetching;
  logic       [   QuietWidth-1:0] unit_quiet_q;
  logic       [   QuietWidth-1:0] desc_quiet_q;
  logic       [   QuietWidth-1:0] ring_quiet_q;
  logic                           fault_q;
  logic                           log_quiesced;
  logic                           write_quiesced;
  logic                           ring_writable;

  lsn_t                           ckpt_lsn_q;
  epoch_t                         ckpt_epoch_q;
  logic       [              1:0] bbt_lane_q;
  logic       [              3:0] bbt_index_q;
  logic                           bbt_valid_q;
  block_t                         bbt_logical_q;
  page_t                          bbt_first_page_q;

  logic                           lsn_wr_q;
  logic                           lsn_jump_q;
  lsn_t                           lsn_wdata_q;
  logic                           head_wr_q;
  head_t                          head_wdata_q;
  logic                           ckpt_wr_q;
  ckpt_t                          ckpt_wdata_q;
  logic                           bbt_wr_q;
  bbt_entry_t                     bbt_wdata_q;

  logic       [     IrqCount-1:0] irq_status_q;
  logic       [     IrqCount-1:0] irq_status_d;
  logic       [     IrqCount-1:0] irq_enable_q;
  logic       [     IrqCount-1:0] irq_level_q;
  logic       [     IrqCount-1:0] irq_set;
  logic       [     IrqCount-1:0] irq_clear;
  logic                           irq_q;
  logic       [              7:0] err_code_q;
  addr_t                          err_addr_q;
  logic                           err_clear;

  // A transfer is decoded in its setup phase, or in the one wait state of a transfer started in
  // reset, because the access phase always completes in the cycle after. Writes land and reads
  // are sampled there, so every response bit comes straight from a flop.
  assign start = apb_req_i.psel && !(apb_req_i.penable && ready_q);
  assign write = start && apb_req_i.pwrite;
  assign word_addr = apb_req_i.paddr[11:2];
  assign wdata = apb_req_i.pwdata;
  assign guarded = (word_addr == RegNextLsn) || (word_addr == RegHead) || (word_addr == RegBbtSpare);
  assign ring_register = (word_addr == RegSqBase) || (word_addr == RegSqSize)
      || (word_addr == RegCqBase) || (word_addr == RegCqSize);
  // A media fault counts as quiesced while the space manager may still take a spare for an erase
  // that fails on another lane, so a table write also waits for the space manager's own flag
  // (bit 3 of unit_idle_i). So does a HEAD write, because it moves the erase pointer that such a
  // remap records as its block. Outside media fault the quiescence already includes the flag.
  assign space_guarded = (word_addr == RegBbtSpare) || (word_addr == RegHead);
  assign table_busy = space_guarded && !unit_idle_i[SpaceUnit];
  assign refused = (guarded && !write_quiesced) || (ring_register && !ring_writable) || table_busy;
  // The pulses and the ring registers take the terms of their own rule rather than refused, so
  // that the idle flags pass few gates on their way to these flops.
  assign quiet_store = write && write_quiesced;
  assign ring_store = write && ring_writable;
  // The scan takes a new LSN only at a generation start, so a NEXT_LSN above the present one is
  // refused once the open generation has programmed a stripe. It reaches only the NEXT_LSN pulses
  // and pslverr, to keep the compare off the enables of the other registers. The sign of the
  // difference comes from a compare of the low 31 bits, because a test of the subtraction's result
  // for zero waits for its whole carry chain.
  assign lsn_differs = wdata != next_lsn_i;
  assign lsn_behind = wdata[31] ^ next_lsn_i[31] ^ (wdata[30:0] < next_lsn_i[30:0]);
  assign lsn_skip = (word_addr == RegNextLsn) && gen_used_i && !fault_q && lsn_differs
      && !lsn_behind;

  always_comb begin
    case (word_addr)
      RegId, RegConfig, RegCtrl, RegStatus, RegSqBase, RegSqSize, RegSqTail, RegSqHead,
      RegCqBase, RegCqSize, RegCqHead, RegCqTail, RegMode, RegGroupCommit, RegEpoch,
      RegNextLsn, RegHead, RegCkptBlock, RegCkptLsn, RegCkptEpoch, RegBbtIndex,
      RegBbtLogical, RegBbtSpare, RegIrqStatus, RegIrqEnable, RegErrCode, RegErrAddr:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // read table
  always_comb begin
    read_table = '{default: '0};
    read_table[TableWidth'(RegId)] = IdValue;
    read_table[TableWidth'(RegConfig)][2:0] = 3'(Cfg.Lanes);
    read_table[TableWidth'(RegConfig)][15:8] = 8'(Cfg.PagesPerBlock);
    read_table[TableWidth'(RegConfig)][23:16] = 8'(Cfg.BarrierSlots);
    read_table[TableWidth'(RegConfig)][31:24] = 8'(Cfg.BbtEntries);
    read_table[TableWidth'(RegCtrl)][0] = enable_q;
    read_table[TableWidth'(RegStatus)][0] = write_quiesced;
    read_table[TableWidth'(RegStatus)][1] = media_fault_i;
    read_table[TableWidth'(RegStatus)][2] = log_full_i;
    read_table[TableWidth'(RegStatus)][3] = scanning_i;
    read_table[TableWidth'(RegStatus)][4] = ring_sts_i.sq_stopped;
    read_table[TableWidth'(RegSqBase)][31:5] = sq_base_q;
    read_table[TableWidth'(RegSqSize)][4:0] = sq_size_q;
    read_table[TableWidth'(RegSqTail)][15:0] = sq_tail_q;
    read_table[TableWidth'(RegSqHead)][15:0] = ring_sts_i.sq_head;
    read_table[TableWidth'(RegCqBase)][31:4] = cq_base_q;
    read_table[TableWidth'(RegCqSize)][4:0] = cq_size_q;
    read_table[TableWidth'(RegCqHead)][15:0] = cq_head_q;
    read_table[TableWidth'(RegCqTail)][15:0] = ring_sts_i.cq_tail;
    read_table[TableWidth'(RegMode)][2:0] = mode_q.lanes;
    read_table[TableWidth'(RegMode)][31:16] = mode_q.segment_kib;
    read_table[TableWidth'(RegGroupCommit)] = mode_q.group_commit;
    read_table[TableWidth'(RegEpoch)][15:0] = head_i.epoch;
    read_table[TableWidth'(RegNextLsn)] = next_lsn_i;
    read_table[TableWidth'(RegHead)][15:0] = head_i.block;
    read_table[TableWidth'(RegHead)][23:16] = head_i.page;
    read_table[TableWidth'(RegCkptBlock)][15:0] = ckpt_i.block;
    read_table[TableWidth'(RegCkptLsn)] = ckpt_i.lsn;
    read_table[TableWidth'(RegCkptEpoch)][15:0] = ckpt_i.epoch;
    read_table[TableWidth'(RegBbtIndex)][3:0] = bbt_index_q;
    read_table[TableWidth'(RegBbtIndex)][9:8] = bbt_lane_q;
    read_table[TableWidth'(RegBbtLogical)][15:0] = bbt_rdata_i.logical;
    read_table[TableWidth'(RegBbtLogical)][23:16] = bbt_rdata_i.first_page;
    read_table[TableWidth'(RegBbtLogical)][31] = bbt_rdata_i.valid;
    read_table[TableWidth'(RegBbtSpare)][15:0] = bbt_rdata_i.spare;
    read_table[TableWidth'(RegIrqStatus)][IrqCount-1:0] = irq_status_q;
    read_table[TableWidth'(RegIrqEnable)][IrqCount-1:0] = irq_enable_q;
    read_table[TableWidth'(RegErrCode)][7:0] = err_code_q;
    read_table[TableWidth'(RegErrAddr)] = err_addr_q;
  end

  // The read is selected in two steps to keep the address decode short. The setup phase loads
  // the register at each group's offset and the access phase picks the group, so prdata passes
  // one 4:1 multiplexer and an AND after its flops. The hit flag alone sees the upper address.
  assign read_hit = start && !apb_req_i.pwrite && (word_addr[WordAddrWidth-1:TableWidth] == '0);

  // apb response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_data_q   <= '{default: '0};
      group_select_q <= '0;
      read_hit_q     <= 1'b0;
      slverr_q       <= 1'b0;
    end else begin
      if (start) begin
        for (int group = 0; group < ReadGroups; group++) begin
          group_data_q[group] <= read_table[{GroupWidth'(group), word_addr[EntryWidth-1:0]}];
        end
        group_select_q <= word_addr[TableWidth-1:EntryWidth];
      end
      read_hit_q <= read_hit;
      slverr_q   <= start && (!mapped || (apb_req_i.pwrite && (refused || lsn_skip)));
    end
  end

  // the reset term holds pready low before the first clock edge applies reset
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = ready_q && rst_ni;
    apb_rsp_o.prdata  = read_hit_q ? group_data_q[group_select_q] : '0;
    apb_rsp_o.pslverr = slverr_q;
  end

  // ready comes up one cycle after reset, so a transfer started in reset waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign size_wdata = (wdata[4:0] > MaxSizeLog2) ? MaxSizeLog2 : wdata[4:0];

  // no rule refuses a write to these, so they load on any write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q         <= 1'b0;
      sq_tail_q        <= '0;
      cq_head_q        <= '0;
      ckpt_lsn_q       <= '0;
      ckpt_epoch_q     <= '0;
      bbt_lane_q       <= '0;
      bbt_index_q      <= '0;
      bbt_valid_q      <= 1'b0;
      bbt_logical_q    <= '0;
      bbt_first_page_q <= '0;
      irq_enable_q     <= '0;
    end else if (write) begin
      case (word_addr)
        RegCtrl:      enable_q <= wdata[0];
        RegSqTail:    sq_tail_q <= wdata[15:0];
        RegCqHead:    cq_head_q <= wdata[15:0];
        RegCkptLsn:   ckpt_lsn_q <= wdata;
        RegCkptEpoch: ckpt_epoch_q <= wdata[15:0];
        RegBbtIndex: begin
          bbt_index_q <= wdata[3:0];
          bbt_lane_q  <= wdata[9:8];
        end
        RegBbtLogical: begin
          bbt_logical_q    <= wdata[15:0];
          bbt_first_page_q <= wdata[23:16];
          bbt_valid_q      <= wdata[31];
        end
        RegIrqEnable: irq_enable_q <= wdata[IrqCount-1:0];
        default:      ;
      endcase
    end
  end

  // ring registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_base_q <= '0;
      sq_size_q <= '0;
      cq_base_q <= '0;
      cq_size_q <= '0;
    end else if (ring_store) begin
      case (word_addr)
        RegSqBase: sq_base_q <= wdata[31:5];
        RegSqSize: sq_size_q <= size_wdata;
        RegCqBase: cq_base_q <= wdata[31:4];
        RegCqSize: cq_size_q <= size_wdata;
        default:   ;
      endcase
    end
  end

  // a new ring base or size restarts that ring's indices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_restart_q <= 1'b0;
      cq_restart_q <= 1'b0;
    end else begin
      sq_restart_q <= ring_store && (((word_addr == RegSqBase) && (wdata[31:5] != sq_base_q))
          || ((word_addr == RegSqSize) && (size_wdata != sq_size_q)));
      cq_restart_q <= ring_store && (((word_addr == RegCqBase) && (wdata[31:4] != cq_base_q))
          || ((word_addr == RegCqSize) && (size_wdata != cq_size_q)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ResetMode;
    end else if (mode_set_i || mode_adopt_i) begin
      mode_q <= mode_new_i;
    end
  end

  // Idle flags are flops and lag the state they describe, so quiescence needs QuietCycles cycles
  // with every flag idle, and a register write also needs them idle in its own setup phase. On a
  // quiesced log only a register write or a descriptor can start work. A CKPT_BLOCK write can
  // release an erase, whose space manager flag drops in the third cycle after the setup phase,
  // and SQ_TAIL and CTRL start descriptor reads, which the rings flag by the fourth. These writes
  // therefore hold the log busy from their setup phase through StartCycles more cycles, by which
  // time a register write sees the flag itself and the count has restarted for the next cycle.
  // A descriptor handed to the sequencer on an idle log is dispatched, dropping its flag, well
  // inside the count after desc_idle_i rises. HEAD ends the generation, and CQ_HEAD only
  // releases completions, which already hold cpl_idle_i low. Mode and scan commands leave out
  // the descriptor terms, because the descriptors behind them may still be read.
  assign units_idle = &unit_idle_i && cpl_idle_i;
  assign releasing  = write && (word_addr == RegCkptBlock);
  assign fetching   = write && ((word_addr == RegSqTail) || (word_addr == RegCtrl));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_quiet_q <= QuietFull;
      desc_quiet_q <= QuietFull;
      ring_quiet_q <= QuietFull;
      fault_q      <= 1'b0;
    end else begin
      fault_q <= media_fault_i;

      if (!units_idle) begin
        unit_quiet_q <= '0;
      end else if (releasing) begin
        unit_quiet_q <= (unit_quiet_q > StartLimit) ? StartLimit : unit_quiet_q;
      end else if (unit_quiet_q != QuietFull) begin
        unit_quiet_q <= unit_quiet_q + 1'b1;
      end

      if (!units_idle || !desc_idle_i) begin
        desc_quiet_q <= '0;
      end else if (releasing || fetching) begin
        desc_quiet_q <= (desc_quiet_q > StartLimit) ? StartLimit : desc_quiet_q;
      end else if (desc_quiet_q != QuietFull) begin
        desc_quiet_q <= desc_quiet_q + 1'b1;
      end

      // A ring moves only with nothing of it in flight, whatever the rest of the log does, so
      // firmware can set up the rings while the bus units drop stray responses after a reset.
      if (!cpl_idle_i || !desc_idle_i) begin
        ring_quiet_q <= '0;
      end else if (fetching) begin
        ring_quiet_q <= (ring_quiet_q > StartLimit) ? StartLimit : ring_quiet_q;
      end else if (ring_quiet_q != QuietFull) begin
        ring_quiet_q <= ring_quiet_q + 1'b1;
      end
    end
  end

  assign log_quiesced   = fault_q || ((unit_quiet_q == QuietFull) && !releasing);
  assign write_quiesced = fault_q || ((desc_quiet_q == QuietFull) && units_idle && desc_idle_i);
  assign ring_writable  = (ring_quiet_q == QuietFull) && cpl_idle_i && desc_idle_i && !enable_q;

  // side-effect pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsn_wr_q   <= 1'b0;
      lsn_jump_q <= 1'b0;
      head_wr_q  <= 1'b0;
      ckpt_wr_q  <= 1'b0;
      bbt_wr_q   <= 1'b0;
    end else begin
      lsn_wr_q   <= quiet_store && (word_addr == RegNextLsn) && !lsn_skip;
      // nothing in a generation's stripes marks a new LSN, so a changed one ends the generation
      lsn_jump_q <= quiet_store && (word_addr == RegNextLsn) && !lsn_skip && lsn_differs;
      head_wr_q  <= quiet_store && (word_addr == RegHead) && !table_busy;
      ckpt_wr_q  <= write && (word_addr == RegCkptBlock);
      bbt_wr_q   <= quiet_store && (word_addr == RegBbtSpare) && !table_busy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      lsn_wdata_q            <= wdata;
      head_wdata_q.block     <= wdata[15:0];
      head_wdata_q.page      <= wdata[23:16];
      head_wdata_q.epoch     <= head_i.epoch;
      ckpt_wdata_q.block     <= wdata[15:0];
      ckpt_wdata_q.lsn       <= ckpt_lsn_q;
      ckpt_wdata_q.epoch     <= ckpt_epoch_q;
      bbt_wdata_q.valid      <= bbt_valid_q;
      bbt_wdata_q.logical    <= bbt_logical_q;
      bbt_wdata_q.first_page <= bbt_first_page_q;
      bbt_wdata_q.spare      <= wdata[15:0];
    end
  end

  // interrupts
  assign irq_clear = (write && (word_addr == RegIrqStatus)) ? wdata[IrqCount-1:0] : '0;
  assign irq_set = (irq_event_i & ~LevelCauses) | (irq_event_i & ~irq_level_q & LevelCauses);
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_level_q  <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_level_q  <= irq_event_i & LevelCauses;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  // first error since cleared
  assign err_clear = write && (word_addr == RegErrCode);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_code_q <= '0;
      err_addr_q <= '0;
    end else if (err_valid_i && (err_clear || (err_code_q == '0))) begin
      err_code_q <= err_code_i;
      err_addr_q <= err_addr_i;
    end else if (err_clear) begin
      err_code_q <= '0;
      err_addr_q <= '0;
    end
  end

  // outputs
  always_comb begin
    ring_cfg_o              = '0;
    ring_cfg_o.enable       = enable_q;
    ring_cfg_o.sq_base      = {sq_base_q, 5'd0};
    ring_cfg_o.sq_size_log2 = sq_size_q;
    ring_cfg_o.sq_tail      = sq_tail_q;
    ring_cfg_o.sq_restart   = sq_restart_q;
    ring_cfg_o.cq_base      = {cq_base_q, 4'd0};
    ring_cfg_o.cq_size_log2 = cq_size_q;
    ring_cfg_o.cq_head      = cq_head_q;
    ring_cfg_o.cq_restart   = cq_restart_q;
  end

  assign mode_o       = mode_q;
  assign quiesced_o   = log_quiesced;
  assign lsn_wr_o     = lsn_wr_q;
  assign lsn_wdata_o  = lsn_wdata_q;
  assign lsn_jump_o   = lsn_jump_q;
  assign head_wr_o    = head_wr_q;
  assign head_wdata_o = head_wdata_q;
  assign ckpt_wr_o    = ckpt_wr_q;
  assign ckpt_wdata_o = ckpt_wdata_q;
  assign bbt_wr_o     = bbt_wr_q;
  assign bbt_lane_o   = bbt_lane_q;
  assign bbt_index_o  = bbt_index_q;
  assign bbt_wdata_o  = bbt_wdata_q;
  assign irq_o        = irq_q;

  // assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready);
  assert property (start |=> apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready);
  assert property (start |=> $stable(apb_req_i.paddr) && $stable(apb_req_i.pwrite));
  assert property (apb_rsp_o.pslverr || apb_rsp_o.prdata != '0 |-> $past(start));
  assert property (start && !read_hit |=> apb_rsp_o.prdata == '0);
  assert property (apb_req_i.psel && apb_req_i.penable && !ready_q |=> apb_req_i.psel);
  assert property (apb_req_i.psel && apb_req_i.penable && !ready_q |=> $stable(apb_req_i.paddr));
  assert property (lsn_wr_o || head_wr_o || bbt_wr_o |-> $past(write_quiesced));
  assert property (lsn_jump_o |-> lsn_wr_o);
  assert property (write && (guarded || ring_register)
                   |-> refused == !(ring_register ? ring_store : quiet_store && !table_busy));
  assert property (lsn_wr_o |-> $past(!gen_used_i || fault_q || $signed(wdata - next_lsn_i) <= 0));
  assert property (bbt_wr_o |-> $past(unit_idle_i[SpaceUnit]));
  assert property (head_wr_o |-> $past(unit_idle_i[SpaceUnit]));
  assert property (ring_cfg_o.sq_restart || ring_cfg_o.cq_restart |-> $past(
      ring_writable
  ) && !ring_cfg_o.enable);
  assert property (write_quiesced |-> log_quiesced || releasing);
  assert property (releasing |-> !log_quiesced || fault_q);

  assert property (lsn_wr_o |=> !lsn_wr_o);
  assert property (ckpt_wr_o |=> !ckpt_wr_o);
  assert property (bbt_wr_o |=> !bbt_wr_o);
  assert property ((irq_status_q & ~$past(irq_status_q) & ~$past(irq_event_i)) == '0);
  assert property (($past(irq_set) & ~irq_status_q) == '0);
  assert property (irq_o == $past(|(irq_status_q & irq_enable_q)));
  assert property (err_code_q != '0 && !err_clear |=> $stable(err_code_q) && $stable(err_addr_q));

`ifndef SYNTHESIS
  // two-step read against the whole table
  logic [31:0] read_entry;

  assign read_entry = read_table[word_addr[TableWidth-1:0]];

  assert property (read_hit |=> apb_rsp_o.prdata == $past(read_entry));

  // no quiesced-only decision within StartCycles of a write that can start work
  logic [StartCycles-1:0] started_q;
  logic [StartCycles-1:0] released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= '0;
      released_q <= '0;
    end else begin
      started_q  <= {started_q[StartCycles-2:0], releasing || fetching};
      released_q <= {released_q[StartCycles-2:0], releasing};
    end
  end

  assert property (started_q != '0 && !fault_q |-> !write_quiesced);
  assert property ((released_q != '0 || releasing) && !fault_q |-> !log_quiesced);
`endif

endmodule
