module rfdr_sequencer_dispatch
  import rfdr_pkg::*;
  import rfdr_sequencer_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            lsn_wr_i,
    input  logic            head_valid_i,
    // only the kind, flags, payload length and tail of the head are used here
    // verilator lint_off UNUSEDSIGNAL
    input  decoded_t        head_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            head_load_i,
    input  logic      [2:0] lanes_i,
    input  logic            next_durable_i,
    input  logic            stepping_i,
    input  logic            scan_wait_i,
    input  logic            mode_wait_i,
    input  logic            mode_done_i,
    input  logic            mode_hold_i,
    input  logic            gen_adopt_i,
    input  logic            settled_i,
    input  logic            eob_owed_i,
    input  logic            marker_open_i,
    input  logic            host_open_i,
    input  logic            durable_open_i,
    input  logic            commit_req_i,
    input  logic            commit_done_i,
    input  logic            abort_valid_i,
    input  logic            media_fault_i,
    input  logic            quiesced_i,
    input  logic            writer_idle_i,
    input  logic            idle_i,
    input  logic            scan_valid_i,
    input  logic            rec_space_i,
    input  logic            pay_space_i,
    input  logic            cpl_space_i,
    input  logic            flush_space_i,
    input  logic            barrier_space_i,
    input  logic            tight_i,
    input  logic            idle_close_i,
    input  logic            commit_close_i,
    input  logic            header_ok_i,
    input  logic            gen_closed_i,
    input  logic            window_ok_i,
    input  logic            window_fresh_i,
    input  logic            barrier_full_i,
    output dispatch_t       dispatch_o,
    output logic            dispatch_none_o,
    output logic      [7:0] status_o
);

  action_e         chosen;
  logic      [7:0] chosen_status;
  dispatch_t       dispatch_q;
  logic            none_q;
  logic      [7:0] status_q;
  logic            fresh_q;
  logic            cover_next_q;
  logic            no_commit_room_q;
  logic      [1:0] placed_q;
  logic            window_wait_q;
  logic            closes_stripe;

  // The stripe is closed before a record that does not fit in it on an idle log, or when a
  // durable barrier follows the record, because a cover that spills a few bytes into the next
  // stripe holds back the stripe before it. It is also closed before a record that would end
  // where its commit cannot follow. On an idle log a record that leaves no room for its commit
  // even from an empty stripe is placed behind the open stripe, because a close would add a
  // program time ahead of the two that such a record needs anyway.
  assign closes_stripe = idle_close_i && (writer_idle_i ? !no_commit_room_q : cover_next_q) ||
      commit_close_i;

  function automatic dispatch_t dispatch_of(input action_e action);
    dispatch_t flags;
    flags = '0;
    case (action)
      ActEob: flags.eob = 1'b1;
      ActCommit: flags.commit = 1'b1;
      ActAbort: flags.abort_marker = 1'b1;
      ActAppend: flags.append = 1'b1;
      ActBarrier: flags.barrier = 1'b1;
      ActComplete: flags.complete = 1'b1;
      ActMode: flags.mode = 1'b1;
      ActScan: flags.scan = 1'b1;
      default: flags = '0;
    endcase
    return flags;
  endfunction

  // The decision is made once for each value of the media fault and the fault picks one at the
  // end, because the fault fans out across the block and would otherwise start the longest chain.
  for (genvar fault = 0; fault < 2; fault++) begin : g_decide
    logic          media_fault;
    logic          mode_adopt;
    logic          no_generation;
    action_e       decision;
    logic    [7:0] decision_status;
    logic          refuse;

    assign media_fault   = fault != 0;
    assign mode_adopt    = gen_adopt_i && !media_fault;
    assign no_generation = gen_closed_i && !media_fault;

    always_comb begin
      decision = ActNone;
      decision_status = StsOk;
      refuse = 1'b0;
      if (lsn_wr_i || !fresh_q) begin
        decision = ActNone;
      end else if (eob_owed_i) begin
        if (rec_space_i) decision = ActEob;
      end else if (mode_wait_i) begin
        if (mode_done_i && cpl_space_i) decision = ActComplete;
      end else if (scan_wait_i || stepping_i) begin
        decision = ActNone;
      end else if (commit_req_i && !commit_done_i && (flush_space_i || !no_generation)) begin
        // With no generation open the stripes closed by commits are not programmed, so once the
        // flushed stripes fill their queue a commit waits for the generation and the commands
        // behind it go on. No append fits the window by then.
        if (rec_space_i && flush_space_i) decision = ActCommit;
      end else if (window_wait_q) begin
        decision = ActNone;
      end else if (abort_valid_i) begin
        if (rec_space_i) decision = ActAbort;
      end else if (marker_open_i && !durable_open_i &&
                   (!head_valid_i || head_i.kind inside {KindMode, KindScan})) begin
        if (rec_space_i && flush_space_i) decision = ActEob;
      end else if (host_open_i && !durable_open_i && mode_hold_i && head_valid_i &&
                   head_i.kind == KindMode && head_i.mode_ok) begin
        // A mode command held for records that wait for a generation closes their open stripe
        // where no commit will, or it would wait for good.
        if (rec_space_i && flush_space_i) decision = ActEob;
      end else if (head_valid_i) begin
        case (head_i.kind)
          KindAppend: begin
            if (head_i.reserved) begin
              decision_status = StsReservedType;
              refuse = 1'b1;
            end else if (media_fault) begin
              decision_status = StsMediaError;
              refuse = 1'b1;
            end else if (no_generation && !(window_fresh_i && window_ok_i)) begin
              // with no generation open the record must end inside the staging window
              if (window_fresh_i) decision_status = StsNoGeneration;
              refuse = window_fresh_i;
            end else if (durable_open_i && tight_i) begin
              decision = ActNone;
            end else if (closes_stripe) begin
              if (rec_space_i && flush_space_i) decision = ActEob;
            end else if (header_ok_i && rec_space_i &&
                         (head_i.desc.w1[15:0] == '0 || pay_space_i)) begin
              decision = ActAppend;
            end
          end
          KindDurable, KindLazy: begin
            if (barrier_space_i) begin
              decision = ActBarrier;
            end else if (no_generation && barrier_full_i) begin
              // a full tracker with no generation open would keep the mode command out
              decision_status = StsNoGeneration;
              refuse = 1'b1;
            end
          end
          // in media fault the log counts as quiesced while this unit may still be draining, so
          // an accepted mode or scan also waits for the own idle flag. A mode command held for
          // records that wait for a generation stays until the log is quiesced.
          KindMode: begin
            if (!quiesced_i && !(mode_hold_i && head_i.mode_ok)) begin
              decision_status = StsNotQuiesced;
            end else if (!head_i.mode_ok) begin
              decision_status = StsBadMode;
            end
            if (settled_i && cpl_space_i) begin
              if (decision_status != StsOk) begin
                decision = ActComplete;
              end else if (idle_i && quiesced_i) begin
                decision = mode_adopt ? ActComplete : ActMode;
              end
            end
          end
          KindScan: begin
            if (settled_i && !quiesced_i) begin
              decision_status = StsNotQuiesced;
              refuse = 1'b1;
            end else if (settled_i && idle_i && !scan_valid_i) begin
              decision = ActScan;
            end
          end
          default: begin
            decision_status = StsBadOpcode;
            refuse = 1'b1;
          end
        endcase
      end

      // a refused command completes with its status once the completion queue has room
      if (refuse && cpl_space_i) decision = ActComplete;
    end
  end

  assign chosen        = media_fault_i ? g_decide[1].decision : g_decide[0].decision;
  assign chosen_status = media_fault_i ? g_decide[1].decision_status : g_decide[0].decision_status;

  // A dispatch is decided from the state as it stood for a whole cycle and carried out in the
  // next, one flag per action, so the wide loads behind it start from a flop and need no decode.
  // Nothing it was decided on can move in between, because only a dispatch moves the state. A
  // next-lsn write comes only while the log is quiesced, when no dispatch waits to be carried
  // out, and no dispatch is decided in the cycle it arrives, so no record carries a field from
  // either side of the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_q   <= '0;
      none_q       <= 1'b1;
      status_q     <= StsOk;
      fresh_q      <= 1'b0;
      cover_next_q <= 1'b0;
    end else begin
      dispatch_q <= dispatch_of(chosen);
      none_q <= dispatch_of(chosen) == '0;
      status_q <= chosen_status;
      fresh_q <= dispatch_q == '0 && chosen == ActNone && !head_load_i && !stepping_i && !lsn_wr_i;
      cover_next_q <= next_durable_i;
    end
  end

  // head record against an empty stripe, read a cycle after the head loads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_commit_room_q <= 1'b0;
    end else begin
      no_commit_room_q <= head_i.tail == '0 ||
          head_i.tail > room_t'(32'(lanes_i) * UnitBodyBytes - RecOverhead);
    end
  end

  // A record placed while a durable barrier waits reaches the tracker's commit request four
  // cycles after it is carried out, and nothing is placed before then. Otherwise the record
  // behind the one that fills the group-commit window would land ahead of the commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q      <= '0;
      window_wait_q <= 1'b0;
    end else begin
      placed_q <= {
        placed_q[0],
        durable_open_i && (dispatch_q.append || dispatch_q.abort_marker || dispatch_q.eob)
      };
      window_wait_q <= placed_q[0] || placed_q[1];
    end
  end

  // The idle flag to the register file takes the empty dispatch from its own flop, because the
  // reduction of the dispatch flags fanned out into every register write of the block.
  assign dispatch_o      = dispatch_q;
  assign dispatch_none_o = none_q;
  assign status_o        = status_q;

  // assertions
`ifndef FORMAL
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property ($onehot0(dispatch_q));
  assert property (none_q == (dispatch_q == '0));
  assert property (chosen != ActNone |-> dispatch_q == '0);
  assert property (dispatch_q != '0 |-> $past(fresh_q));
  assert property (dispatch_q.append |-> $past(rec_space_i && header_ok_i) && rec_space_i);
`endif

endmodule
