module tb_rfdr_regs_header;
  import rfdr_regs_pkg::*;

  import "DPI-C" function int rfdr_header_value(input string name, output int unsigned value);
  import "DPI-C" function int rfdr_header_count();

  typedef struct {
    string name;
    int unsigned value;
  } entry_t;

  entry_t expected[$];
  int unsigned errors;

  function automatic void add(string name, int unsigned value);
    expected.push_back('{name: name, value: value});
  endfunction

  initial begin
    // offsets
    add("ID", 32'(RegId));
    add("CONFIG", 32'(RegConfig));
    add("CTRL", 32'(RegCtrl));
    add("STATUS", 32'(RegStatus));
    add("SQ_BASE", 32'(RegSqBase));
    add("SQ_SIZE", 32'(RegSqSize));
    add("SQ_TAIL", 32'(RegSqTail));
    add("SQ_HEAD", 32'(RegSqHead));
    add("CQ_BASE", 32'(RegCqBase));
    add("CQ_SIZE", 32'(RegCqSize));
    add("CQ_HEAD", 32'(RegCqHead));
    add("CQ_TAIL", 32'(RegCqTail));
    add("MODE", 32'(RegMode));
    add("GROUP_COMMIT", 32'(RegGroupCommit));
    add("EPOCH", 32'(RegEpoch));
    add("NEXT_LSN", 32'(RegNextLsn));
    add("HEAD", 32'(RegHead));
    add("CKPT_BLOCK", 32'(RegCkptBlock));
    add("CKPT_LSN", 32'(RegCkptLsn));
    add("CKPT_EPOCH", 32'(RegCkptEpoch));
    add("BBT_INDEX", 32'(RegBbtIndex));
    add("BBT_LOGICAL", 32'(RegBbtLogical));
    add("BBT_SPARE", 32'(RegBbtSpare));
    add("IRQ_STATUS", 32'(RegIrqStatus));
    add("IRQ_ENABLE", 32'(RegIrqEnable));
    add("ERR_CODE", 32'(RegErrCode));
    add("ERR_ADDR", 32'(RegErrAddr));

    // values and bits
    add("ID_VALUE", 32'(IdValue));
    add("CTRL_ENABLE", 32'(1 << CtrlEnable));
    add("STATUS_QUIESCED", 32'(1 << StatusQuiesced));
    add("STATUS_MEDIA_FAULT", 32'(1 << StatusMediaFault));
    add("STATUS_LOG_FULL", 32'(1 << StatusLogFull));
    add("STATUS_SCANNING", 32'(1 << StatusScanning));
    add("STATUS_SQ_STOPPED", 32'(1 << StatusSqStopped));
    add("IRQ_COMPLETION", 32'(1 << IrqCompletion));
    add("IRQ_DESC_ERROR", 32'(1 << IrqDescError));
    add("IRQ_WRITE_ERROR", 32'(1 << IrqWriteError));
    add("IRQ_LOG_FULL", 32'(1 << IrqLogFull));
    add("IRQ_MEDIA_FAULT", 32'(1 << IrqMediaFault));
    add("IRQ_BAD_BLOCK", 32'(1 << IrqBadBlock));
    add("IRQ_CKPT_REFUSED", 32'(1 << IrqCkptRefused));
    add("IRQ_SCAN_DONE", 32'(1 << IrqScanDone));
    add("ERR_DESC_READ", 32'(ErrDescRead));
    add("ERR_HOST_WRITE", 32'(ErrHostWrite));

    // every mapped register of the package is named above
    foreach (MappedOffsets[i]) begin
      automatic bit named = 1'b0;
      foreach (expected[e]) if (expected[e].value == 32'(MappedOffsets[i]) && e < 27) named = 1'b1;
      if (!named) begin
        $display("ERROR mapped offset 0x%03x has no header name", MappedOffsets[i]);
        errors++;
      end
    end

    foreach (expected[e]) begin
      int unsigned value;
      if (rfdr_header_value(expected[e].name, value) == 0) begin
        $display("ERROR header has no %s", expected[e].name);
        errors++;
      end else if (value != expected[e].value) begin
        $display("ERROR %s is 0x%08x in the header, 0x%08x in the package", expected[e].name, value,
                 expected[e].value);
        errors++;
      end
    end
    if (rfdr_header_count() != expected.size()) begin
      $display("ERROR header table has %0d names, package %0d", rfdr_header_count(),
               expected.size());
      errors++;
    end

    $display("%0d header values compared, %0d mismatches", expected.size(), errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
