-- cycle-level model of the sequencer, barrier tracker and commit pipeline.
-- one rule is one clock cycle: every register takes its next value from the
-- current state. descriptors arrive at random; a closed commit stripe is
-- programmed after a random number of cycles.

const
  Appends: 3;
  Durables: 2;
  Lazies: 1;
  InputDepth: 2;
  BarrierSlots: 2;
  MaxSeq: 8;

type
  kind_t: enum { KindAppend, KindDurable, KindLazy };
  seq_t: 0 .. MaxSeq;
  slot_t: 0 .. BarrierSlots - 1;
  count_t: 0 .. BarrierSlots;

  desc_t: record
    kind: kind_t;
  end;

  entry_t: record
    durable: boolean;
    cover_lsn: seq_t;
    order: seq_t;
    bound: boolean;
    commit: seq_t;
  end;

var
  -- descriptors still to arrive
  appends_left: 0 .. Appends;
  durables_left: 0 .. Durables;
  lazies_left: 0 .. Lazies;

  -- sequencer input fifo
  fifo: array [0 .. InputDepth - 1] of desc_t;
  fifo_count: 0 .. InputDepth;

  -- sequencer state: order counts every sequenced item
  order: seq_t;
  last_lsn: seq_t;
  commits_placed: seq_t;

  -- barrier channel register, sequencer to tracker
  bar_valid: boolean;
  bar: entry_t;

  -- commit pulse register, sequencer to tracker
  commit_pulse: boolean;
  commit_pulse_id: seq_t;
  commit_pulse_order: seq_t;

  -- tracker table and its registered commit request
  table: array [slot_t] of entry_t;
  head: slot_t;
  used: count_t;
  commit_req_q: boolean;
  completed: seq_t;
  last_done_order: seq_t;

  -- programmed commits (stripe close and program pipeline)
  commits_programmed: seq_t;

function desc_at_head(): boolean;
begin
  return fifo_count > 0;
end;

function tracker_uncommitted(): boolean;
begin
  for i: slot_t do
    if i < used then
      if table[(head + i) % BarrierSlots].durable & !table[(head + i) % BarrierSlots].bound then
        return true;
      end;
    end;
  end;
  return false;
end;

startstate
  appends_left := Appends;
  durables_left := Durables;
  lazies_left := Lazies;
  fifo_count := 0;
  order := 0;
  last_lsn := 0;
  commits_placed := 0;
  bar_valid := false;
  commit_pulse := false;
  commit_pulse_id := 0;
  commit_pulse_order := 0;
  head := 0;
  used := 0;
  commit_req_q := false;
  completed := 0;
  last_done_order := 0;
  commits_programmed := 0;
  undefine fifo;
  undefine bar;
  undefine table;
endstartstate;

-- one clock cycle; arrive picks the descriptor the rings deliver, if any,
-- and program_done whether a placed commit finishes programming

ruleset arrive: 0 .. 3 do
ruleset program_done: boolean do
  rule "cycle"
    (arrive = 0 | (arrive = 1 & appends_left > 0) | (arrive = 2 & durables_left > 0)
     | (arrive = 3 & lazies_left > 0))
    & (program_done -> commits_programmed < commits_placed)
  ==>
  var next_fifo_count: 0 .. InputDepth;
  var pop: boolean;
  var place: boolean;
  var bar_ready: boolean;
  var next_used: count_t;
  var next_head: slot_t;
  var done: boolean;
  var i: slot_t;
  begin
    -- tracker side, from the current registers
    bar_ready := used < BarrierSlots;
    done := false;
    if used > 0 then
      if table[head].durable then
        done := table[head].bound & table[head].commit <= commits_programmed;
      else
        done := true;
      end;
    end;

    -- sequencer side, from the current registers
    pop := false;
    place := false;
    if commit_req_q & !commit_pulse then
      place := true;
    elsif desc_at_head() then
      if fifo[0].kind = KindAppend then
        pop := true;
      elsif !bar_valid | bar_ready then
        pop := true;
      end;
    end;

    -- tracker table update
    next_used := used;
    next_head := head;
    if done then
      assert table[head].order > last_done_order | completed = 0 "barriers out of issue order";
      assert !table[head].durable | (table[head].bound & table[head].commit <= commits_programmed)
        "durable barrier completed before its commit was programmed";
      last_done_order := table[head].order;
      completed := completed + 1;
      next_head := (head + 1) % BarrierSlots;
      next_used := next_used - 1;
    end;
    if commit_pulse then
      -- every barrier in the table without a commit shares this one
      for j: slot_t do
        if j < used then
          i := (head + j) % BarrierSlots;
          if table[i].durable & !table[i].bound then
            assert table[i].order < commit_pulse_order "barrier bound to an earlier commit";
            table[i].bound := true;
            table[i].commit := commit_pulse_id;
          end;
        end;
      end;
    end;
    if bar_valid & bar_ready then
      table[(head + used) % BarrierSlots] := bar;
      next_used := next_used + 1;
      bar_valid := false;
    end;

    -- sequencer outputs
    commit_pulse := false;
    if place then
      assert tracker_uncommitted() | bar_valid "commit placed for no barrier";
      order := order + 1;
      commits_placed := commits_placed + 1;
      commit_pulse := true;
      commit_pulse_id := commits_placed;
      commit_pulse_order := order;
    end;
    if pop then
      order := order + 1;
      if fifo[0].kind = KindAppend then
        last_lsn := last_lsn + 1;
      else
        bar_valid := true;
        bar.durable := (fifo[0].kind = KindDurable);
        bar.cover_lsn := last_lsn;
        bar.order := order;
        bar.bound := false;
        undefine bar.commit;
      end;
      for j: 0 .. InputDepth - 2 do
        fifo[j] := fifo[j + 1];
      end;
      undefine fifo[InputDepth - 1];
      fifo_count := fifo_count - 1;
    end;

    -- rings deliver
    if arrive != 0 & fifo_count < InputDepth then
      if arrive = 1 then
        fifo[fifo_count].kind := KindAppend;
        appends_left := appends_left - 1;
      elsif arrive = 2 then
        fifo[fifo_count].kind := KindDurable;
        durables_left := durables_left - 1;
      else
        fifo[fifo_count].kind := KindLazy;
        lazies_left := lazies_left - 1;
      end;
      fifo_count := fifo_count + 1;
    end;

    used := next_used;
    head := next_head;

    -- commit request, registered from the updated table so that the pulse
    -- just taken cannot ask for a second commit
    commit_req_q := tracker_uncommitted() & (!desc_at_head() | fifo[0].kind != KindAppend);
    if program_done then
      commits_programmed := commits_programmed + 1;
    end;
  end;
end;
end;

rule "finished"
  appends_left = 0 & durables_left = 0 & lazies_left = 0 & fifo_count = 0 & !bar_valid
  & used = 0
==>
begin
end;

invariant "table bound"
  used <= BarrierSlots;
