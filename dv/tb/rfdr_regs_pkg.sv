package rfdr_regs_pkg;

  // register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegSqBase = 12'h010;
  localparam logic [11:0] RegSqSize = 12'h014;
  localparam logic [11:0] RegSqTail = 12'h018;
  localparam logic [11:0] RegSqHead = 12'h01C;
  localparam logic [11:0] RegCqBase = 12'h020;
  localparam logic [11:0] RegCqSize = 12'h024;
  localparam logic [11:0] RegCqHead = 12'h028;
  localparam logic [11:0] RegCqTail = 12'h02C;
  localparam logic [11:0] RegMode = 12'h030;
  localparam logic [11:0] RegGroupCommit = 12'h034;
  localparam logic [11:0] RegEpoch = 12'h038;
  localparam logic [11:0] RegNextLsn = 12'h040;
  localparam logic [11:0] RegHead = 12'h044;
  localparam logic [11:0] RegCkptBlock = 12'h050;
  localparam logic [11:0] RegCkptLsn = 12'h054;
  localparam logic [11:0] RegCkptEpoch = 12'h058;
  localparam logic [11:0] RegBbtIndex = 12'h060;
  localparam logic [11:0] RegBbtLogical = 12'h064;
  localparam logic [11:0] RegBbtSpare = 12'h068;
  localparam logic [11:0] RegIrqStatus = 12'h070;
  localparam logic [11:0] RegIrqEnable = 12'h074;
  localparam logic [11:0] RegErrCode = 12'h078;
  localparam logic [11:0] RegErrAddr = 12'h07C;

  // reset values
  localparam logic [31:0] IdValue = 32'h5246_4452;
  localparam logic [31:0] StatusReset = 32'h0000_0001;
  localparam logic [31:0] ModeReset = 32'h0100_0001;

  // CTRL
  localparam int unsigned CtrlEnable = 0;

  // STATUS
  localparam int unsigned StatusQuiesced = 0;
  localparam int unsigned StatusMediaFault = 1;
  localparam int unsigned StatusLogFull = 2;
  localparam int unsigned StatusScanning = 3;
  localparam int unsigned StatusSqStopped = 4;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqDescError = 1;
  localparam int unsigned IrqWriteError = 2;
  localparam int unsigned IrqLogFull = 3;
  localparam int unsigned IrqMediaFault = 4;
  localparam int unsigned IrqBadBlock = 5;
  localparam int unsigned IrqCkptRefused = 6;
  localparam int unsigned IrqScanDone = 7;

  // ERR_CODE
  localparam logic [7:0] ErrDescRead = 8'd1;
  localparam logic [7:0] ErrHostWrite = 8'd2;
  localparam logic [7:0] ErrStray = 8'd3;

  // every mapped offset, for the unmapped-offset sweep
  localparam logic [11:0] MappedOffsets[27] = '{
      RegId,
      RegConfig,
      RegCtrl,
      RegStatus,
      RegSqBase,
      RegSqSize,
      RegSqTail,
      RegSqHead,
      RegCqBase,
      RegCqSize,
      RegCqHead,
      RegCqTail,
      RegMode,
      RegGroupCommit,
      RegEpoch,
      RegNextLsn,
      RegHead,
      RegCkptBlock,
      RegCkptLsn,
      RegCkptEpoch,
      RegBbtIndex,
      RegBbtLogical,
      RegBbtSpare,
      RegIrqStatus,
      RegIrqEnable,
      RegErrCode,
      RegErrAddr
  };

endpackage
