module tb_stripe_flash
  import rfdr_pkg::*;
  import tb_stripe_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  flash_req_t  req_i,
    output flash_rsp_t  rsp_o,
    input  int unsigned program_tail_i,
    input  int unsigned read_time_i,
    input  int unsigned erase_time_i
);

  typedef struct {
    int unsigned key;
    longint      data_cycle;
  } read_job_t;

  longint      cycle;

  // program
  bit          prog_busy;
  bit          prog_collect;
  int unsigned prog_key;
  int unsigned prog_beats;
  longint      prog_cmd_cycle;
  longint      prog_last_cycle;
  longint      prog_done_cycle;
  bit          prog_fail;
  unit_t       prog_words;

  // read
  read_job_t   read_jobs[$];
  int unsigned read_beat;

  // erase
  bit          erase_busy;
  int unsigned erase_block;
  longint      erase_done_cycle;

  fl_sts_t     status_queue[$];

  function automatic bit read_in_array();
    foreach (read_jobs[i]) begin
      if (read_jobs[i].data_cycle > cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] stored_word(int unsigned key, int unsigned beat);
    if (flash_pages.exists(key)) return flash_pages[key][beat];
    return '1;
  endfunction

  // command acceptance follows the channel rules, one program or read and one erase
  always_comb begin
    rsp_o = '0;
    unique case (req_i.cmd.op)
      FlProgram: rsp_o.cmd_ready = !prog_busy && read_jobs.size() == 0;
      FlRead: rsp_o.cmd_ready = !prog_busy && !read_in_array() && read_jobs.size() < 2;
      default: rsp_o.cmd_ready = !erase_busy;
    endcase
    rsp_o.wr_ready  = prog_collect;
    rsp_o.rd_valid  = read_jobs.size() != 0 && read_jobs[0].data_cycle <= cycle;
    rsp_o.rd.data   = read_jobs.size() != 0 ? stored_word(read_jobs[0].key, read_beat) : '0;
    rsp_o.rd.last   = read_beat == UnitWords - 1;
    rsp_o.sts_valid = status_queue.size() != 0;
    rsp_o.sts       = status_queue.size() != 0 ? status_queue[0] : '0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle        <= 0;
      prog_busy    <= 1'b0;
      prog_collect <= 1'b0;
      erase_busy   <= 1'b0;
      read_jobs.delete();
      status_queue.delete();
      read_beat    <= 0;
    end else begin
      cycle <= cycle + 1;

      // commands
      if (req_i.cmd_valid && rsp_o.cmd_ready) begin
        unique case (req_i.cmd.op)
          FlProgram: begin
            prog_busy      <= 1'b1;
            prog_collect   <= 1'b1;
            prog_key       <= page_key(Lane, 32'(req_i.cmd.block), 32'(req_i.cmd.page));
            prog_beats     <= 0;
            prog_cmd_cycle <= cycle;
          end
          FlRead: begin
            read_jobs.push_back('{
                key: page_key(Lane, 32'(req_i.cmd.block), 32'(req_i.cmd.page)),
                data_cycle: cycle + longint'(read_time_i)
            });
          end
          default: begin
            erase_busy       <= 1'b1;
            erase_block      <= 32'(req_i.cmd.block);
            erase_done_cycle <= cycle + longint'(erase_time_i);
          end
        endcase
      end

      // program data, counting every cycle the lane leaves the channel without a beat
      if (prog_collect) begin
        if (req_i.wr_valid) begin
          prog_words[prog_beats] = req_i.wr.data;
          if (req_i.wr.last != (prog_beats == UnitWords - 1)) begin
            $display("flash %0d: last flag on beat %0d", Lane, prog_beats);
            model_errors++;
          end
          if (prog_beats == 0) begin
            if (cycle - prog_cmd_cycle > longint'(max_start_delay[Lane])) begin
              max_start_delay[Lane] = int'(cycle - prog_cmd_cycle);
            end
          end else if (cycle != prog_last_cycle + 1) begin
            gap_cycles[Lane] += int'(cycle - prog_last_cycle - 1);
          end
          prog_last_cycle <= cycle;
          prog_beats      <= prog_beats + 1;
          if (prog_beats == UnitWords - 1) begin
            prog_collect    <= 1'b0;
            prog_done_cycle <= cycle + longint'(program_tail_i);
            prog_fail       <= fail_set.exists(prog_key);
          end
        end
      end else if (req_i.wr_valid) begin
        $display("flash %0d: write beat outside a program", Lane);
        model_errors++;
      end

      // a held status comes once released, with any fail set after the last beat
      if (prog_busy && !prog_collect && cycle >= prog_done_cycle && !status_hold.exists(prog_key))
      begin
        bit failed;
        failed = prog_fail || fail_late.exists(prog_key);
        prog_busy <= 1'b0;
        status_queue.push_back('{op: FlProgram, fail: failed});
        if (failed) begin
          fail_set.delete(prog_key);
          fail_late.delete(prog_key);
        end else begin
          flash_pages[prog_key] = prog_words;
          units_programmed[Lane]++;
        end
      end

      // read data
      if (rsp_o.rd_valid && req_i.rd_ready) begin
        if (read_beat == UnitWords - 1) begin
          read_beat <= 0;
          void'(read_jobs.pop_front());
          status_queue.push_back('{op: FlRead, fail: 1'b0});
        end else begin
          read_beat <= read_beat + 1;
        end
      end

      // erase
      if (erase_busy && cycle == erase_done_cycle) begin
        erase_busy <= 1'b0;
        for (int unsigned page = 0; page < PagesPerBlock; page++) begin
          flash_pages.delete(page_key(Lane, erase_block, page));
        end
        status_queue.push_back('{op: FlErase, fail: 1'b0});
      end

      if (rsp_o.sts_valid && req_i.sts_ready) begin
        void'(status_queue.pop_front());
      end
    end
  end

endmodule
