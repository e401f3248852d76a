-- message-level model of the log: sequencer, framer, stripe writer, lanes,
-- erase-ahead, barrier tracker, power cut and scan.
-- sizes are in slots: a host record is one or two slots, a commit with its
-- end-of-burst record is one slot, a stripe holds two.

const
  Lanes: 2;
  Appends: 3;
  StripeSlots: 2;
  StagingSlots: 3;
  BarrierSlots: 1;
  GroupWindow: 2;
  MaxRecs: 7;
  MaxStripes: 8;
  MaxCmds: 5;
  MaxPos: 16;
  Locations: 3;

type
  lane_t: 0 .. Lanes - 1;
  rec_idx_t: 0 .. MaxRecs - 1;
  stripe_idx_t: 0 .. MaxStripes - 1;
  cmd_idx_t: 0 .. MaxCmds - 1;
  pos_t: 0 .. MaxPos;
  lsn_t: 0 .. Appends;
  cmd_t: enum { CmdAppend1, CmdAppend2, CmdDurable, CmdLazy };
  rec_kind_t: enum { RecHost, RecCommit };
  lane_state_t: enum { LaneIdle, LaneProgramming, LaneWritten, LaneDone, LaneTorn };
  msg_t: enum { MsgNone, MsgProgram, MsgDone };

  rec_t: record
    kind: rec_kind_t;
    lsn: lsn_t;
    start: pos_t;
    stop: pos_t;
  end;

  stripe_t: record
    start: pos_t;
    stop: pos_t;
    closed: boolean;
    programming: boolean;
    lane: array [lane_t] of lane_state_t;
  end;

  barrier_t: record
    durable: boolean;
    cover_lsn: lsn_t;
    cover_end: pos_t;
    commit_bound: boolean;
    commit_stop: pos_t;
    arrived_at: pos_t;
  end;

var
  -- firmware
  cmds: array [cmd_idx_t] of cmd_t;
  cmd_count: 0 .. MaxCmds;
  issued: 0 .. MaxCmds;
  appends_left: 0 .. Appends;
  durable_left: 0 .. 1;
  lazy_left: 0 .. 1;

  -- sequencer
  next_lsn: lsn_t;
  seq_pos: pos_t;
  open_start: pos_t;
  commit_pending: boolean;

  -- stream
  recs: array [rec_idx_t] of rec_t;
  rec_count: 0 .. MaxRecs;
  staged: 0 .. MaxRecs;

  -- stripe writer and lanes
  stripes: array [stripe_idx_t] of stripe_t;
  stripe_count: 0 .. MaxStripes;
  programmed: 0 .. MaxStripes;
  prog_pos: pos_t;
  to_lane: array [lane_t] of msg_t;
  from_lane: array [lane_t] of msg_t;

  -- space manager: a ring of three one-stripe segments, stripe s at s mod 3
  erased: array [0 .. Locations - 1] of boolean;
  erase_pending: array [0 .. Locations - 1] of boolean;
  erase_refused: array [0 .. Locations - 1] of boolean;
  ckpt: stripe_idx_t;
  ckpt_pos: pos_t;
  ckpt_lsn: lsn_t;

  -- barrier tracker
  barriers: array [0 .. 1] of barrier_t;
  barrier_count: 0 .. 2;
  completed: 0 .. 2;
  acked_cover: lsn_t;
  acked_any: boolean;

  -- power cut and scan; runs without a cut check for deadlock
  cut_allowed: boolean;
  cut: boolean;
  scanned: boolean;
  recovered: lsn_t;

-- helpers

function stage_stop(): pos_t;
begin
  if staged = 0 then
    return 0;
  end;
  return recs[staged - 1].stop;
end;

function writer_idle(): boolean;
begin
  for s: stripe_idx_t do
    if s < stripe_count & s >= programmed & stripes[s].closed then
      return false;
    end;
  end;
  return true;
end;

function durable_uncommitted(): boolean;
begin
  for b: 0 .. 1 do
    if b < barrier_count & barriers[b].durable & !barriers[b].commit_bound then
      return true;
    end;
  end;
  return false;
end;

function durable_queued(): boolean;
begin
  for c: cmd_idx_t do
    if c >= issued & c < cmd_count & cmds[c] = CmdDurable then
      return true;
    end;
  end;
  return false;
end;

procedure add_record(kind: rec_kind_t; lsn: lsn_t; size: pos_t);
begin
  assert rec_count < MaxRecs "record table overflow";
  recs[rec_count].kind := kind;
  recs[rec_count].lsn := lsn;
  recs[rec_count].start := seq_pos;
  recs[rec_count].stop := seq_pos + size;
  rec_count := rec_count + 1;
  seq_pos := seq_pos + size;
end;

procedure new_stripe(stop: pos_t);
begin
  assert stripe_count < MaxStripes "stripe table overflow";
  stripes[stripe_count].start := open_start;
  stripes[stripe_count].stop := stop;
  stripes[stripe_count].closed := false;
  stripes[stripe_count].programming := false;
  for l: lane_t do
    stripes[stripe_count].lane[l] := LaneIdle;
  end;
  stripe_count := stripe_count + 1;
  open_start := stop;
end;

-- admission and the commit room kept while a durable barrier waits
function append_fits(size: pos_t): boolean;
begin
  if durable_uncommitted() & seq_pos + size > open_start + StripeSlots - 1 then
    return false;
  end;
  return seq_pos + size <= prog_pos + StagingSlots;
end;

-- the open stripe is cut when the stream passes its end
procedure cut_full_stripes();
begin
  while seq_pos >= open_start + StripeSlots do
    new_stripe(open_start + StripeSlots);
  end;
end;

procedure close_open_stripe();
begin
  new_stripe(seq_pos);
end;

procedure place_commit();
begin
  add_record(RecCommit, next_lsn, 1);
  cut_full_stripes();
  if seq_pos > open_start then
    close_open_stripe();
  end;
  for b: 0 .. 1 do
    if b < barrier_count & barriers[b].durable & !barriers[b].commit_bound then
      barriers[b].commit_bound := true;
      barriers[b].commit_stop := seq_pos;
    end;
  end;
end;

ruleset with_cut: boolean do
startstate
  cut_allowed := with_cut;
  cmd_count := 0;
  issued := 0;
  appends_left := Appends;
  durable_left := 1;
  lazy_left := 1;
  next_lsn := 0;
  seq_pos := 0;
  open_start := 0;
  commit_pending := false;
  rec_count := 0;
  staged := 0;
  stripe_count := 0;
  programmed := 0;
  prog_pos := 0;
  barrier_count := 0;
  completed := 0;
  acked_cover := 0;
  acked_any := false;
  cut := false;
  scanned := false;
  recovered := 0;
  for l: lane_t do
    to_lane[l] := MsgNone;
    from_lane[l] := MsgNone;
  end;
  for k: 0 .. Locations - 1 do
    erased[k] := (k = 0);
    erase_pending[k] := (k = 1);
    erase_refused[k] := false;
  end;
  ckpt := 0;
  ckpt_pos := 0;
  ckpt_lsn := 0;
  undefine cmds;
  undefine recs;
  undefine stripes;
  undefine barriers;
endstartstate;
end;

-- firmware posts commands in any order

ruleset big: boolean do
  rule "post append"
    !cut & appends_left > 0 & cmd_count < MaxCmds
  ==>
  begin
    cmds[cmd_count] := big ? CmdAppend2 : CmdAppend1;
    cmd_count := cmd_count + 1;
    appends_left := appends_left - 1;
  end;
end;

rule "post durable barrier"
  !cut & durable_left > 0 & cmd_count < MaxCmds
==>
begin
  cmds[cmd_count] := CmdDurable;
  cmd_count := cmd_count + 1;
  durable_left := 0;
end;

rule "post lazy barrier"
  !cut & lazy_left > 0 & cmd_count < MaxCmds
==>
begin
  cmds[cmd_count] := CmdLazy;
  cmd_count := cmd_count + 1;
  lazy_left := 0;
end;

-- sequencer

rule "place commit"
  !cut & durable_uncommitted()
  & (issued = cmd_count
     | (cmds[issued] != CmdAppend1 & cmds[issued] != CmdAppend2)
     | seq_pos - barriers[completed].arrived_at >= GroupWindow
     | seq_pos + (cmds[issued] = CmdAppend2 ? 2 : 1) > open_start + StripeSlots - 1)
  & seq_pos + 1 <= prog_pos + StagingSlots + 1
==>
begin
  place_commit();
end;

rule "sequence append"
  !cut & issued < cmd_count
  & (cmds[issued] = CmdAppend1 | cmds[issued] = CmdAppend2)
  & append_fits(cmds[issued] = CmdAppend2 ? 2 : 1)
==>
var size: pos_t;
begin
  size := (cmds[issued] = CmdAppend2) ? 2 : 1;
  -- idle log: close before a record that does not fit
  if writer_idle() & seq_pos > open_start & seq_pos + size > open_start + StripeSlots then
    new_stripe(seq_pos);
  end;
  add_record(RecHost, next_lsn + 1, size);
  next_lsn := next_lsn + 1;
  cut_full_stripes();
  issued := issued + 1;
end;

rule "sequence barrier"
  !cut & issued < cmd_count
  & (cmds[issued] = CmdDurable | cmds[issued] = CmdLazy)
  & barrier_count - completed < BarrierSlots
==>
var b: 0 .. 1;
begin
  b := barrier_count;
  barriers[b].durable := (cmds[issued] = CmdDurable);
  barriers[b].cover_lsn := next_lsn;
  barriers[b].cover_end := seq_pos;
  barriers[b].commit_bound := false;
  barriers[b].arrived_at := seq_pos;
  undefine barriers[b].commit_stop;
  barrier_count := barrier_count + 1;
  issued := issued + 1;
end;

-- framer

rule "stage record"
  !cut & staged < rec_count
==>
begin
  staged := staged + 1;
end;

-- stripe writer

ruleset s: stripe_idx_t do
  rule "close stripe"
    !cut & s < stripe_count & !stripes[s].closed & stage_stop() >= stripes[s].stop
  ==>
  begin
    stripes[s].closed := true;
  end;
end;

rule "start program"
  !cut & programmed < stripe_count & stripes[programmed].closed
  & !stripes[programmed].programming & erased[programmed % Locations]
  & forall l: lane_t do to_lane[l] = MsgNone end
==>
begin
  stripes[programmed].programming := true;
  for l: lane_t do
    stripes[programmed].lane[l] := LaneIdle;
    to_lane[l] := MsgProgram;
  end;
  erased[programmed % Locations] := false;
  -- erase-ahead of the next segment, refused while it holds the checkpoint
  if !erased[(programmed + 1) % Locations] & !erase_pending[(programmed + 1) % Locations] then
    if (programmed + 1) % Locations = ckpt % Locations then
      erase_refused[(programmed + 1) % Locations] := true;
    else
      erase_pending[(programmed + 1) % Locations] := true;
    end;
  end;
end;

ruleset l: lane_t do
  rule "lane takes program"
    !cut & to_lane[l] = MsgProgram
  ==>
  begin
    assert programmed < stripe_count & stripes[programmed].programming
           & stripes[programmed].lane[l] = LaneIdle "unexpected program message";
    to_lane[l] := MsgNone;
    stripes[programmed].lane[l] := LaneProgramming;
  end;

  rule "lane array done"
    !cut & programmed < stripe_count & stripes[programmed].programming
    & stripes[programmed].lane[l] = LaneProgramming
  ==>
  begin
    stripes[programmed].lane[l] := LaneWritten;
    from_lane[l] := MsgDone;
  end;

  rule "writer takes status"
    !cut & from_lane[l] = MsgDone
  ==>
  begin
    assert programmed < stripe_count & stripes[programmed].lane[l] = LaneWritten
      "unexpected status message";
    from_lane[l] := MsgNone;
    stripes[programmed].lane[l] := LaneDone;
    if forall m: lane_t do stripes[programmed].lane[m] = LaneDone end then
      stripes[programmed].programming := false;
      prog_pos := stripes[programmed].stop;
      programmed := programmed + 1;
    end;
  end;
end;

ruleset k: 0 .. Locations - 1 do
  rule "erase done"
    !cut & erase_pending[k]
  ==>
  begin
    erase_pending[k] := false;
    erased[k] := true;
  end;
end;

-- firmware moves the checkpoint forward at any time, never past the head

rule "checkpoint write"
  !cut & ckpt < programmed
==>
begin
  ckpt := programmed;
  ckpt_pos := prog_pos;
  for r: rec_idx_t do
    if r < rec_count then
      if recs[r].kind = RecHost & recs[r].stop <= prog_pos then
        ckpt_lsn := recs[r].lsn;
      end;
    end;
  end;
  for k: 0 .. Locations - 1 do
    -- a checkpoint at the head keeps nothing live in its segment
    if erase_refused[k] & (k != ckpt % Locations | ckpt = programmed) then
      erase_refused[k] := false;
      erase_pending[k] := true;
    end;
  end;
end;

-- barrier tracker: completions in issue order

rule "complete barrier"
  !cut & completed < barrier_count
  & (barriers[completed].durable
     -> (barriers[completed].commit_bound & prog_pos >= barriers[completed].commit_stop))
  & (!barriers[completed].durable
     -> stage_stop() >= barriers[completed].cover_end)
==>
begin
  if barriers[completed].durable then
    acked_any := true;
    if barriers[completed].cover_lsn > acked_cover then
      acked_cover := barriers[completed].cover_lsn;
    end;
  end;
  completed := completed + 1;
end;

-- power cut at any step

rule "power cut"
  cut_allowed & !cut
==>
begin
  cut := true;
  for s: stripe_idx_t do
    if s < stripe_count & stripes[s].programming then
      for l: lane_t do
        if stripes[s].lane[l] = LaneProgramming | stripes[s].lane[l] = LaneIdle then
          stripes[s].lane[l] := LaneTorn;
        end;
      end;
    end;
  end;
end;

-- scan: stripes in order, a stripe counts when every unit is written

rule "scan"
  cut & !scanned
==>
var ok: boolean;
var end_pos: pos_t;
begin
  ok := true;
  end_pos := 0;
  for s: stripe_idx_t do
    if ok & s >= ckpt & s < stripe_count then
      if s < programmed then
        end_pos := stripes[s].stop;
      elsif stripes[s].programming
            & forall l: lane_t do stripes[s].lane[l] = LaneWritten | stripes[s].lane[l] = LaneDone end then
        end_pos := stripes[s].stop;
      else
        ok := false;
      end;
    end;
  end;
  -- records before the checkpoint stripe count as consumed by firmware
  recovered := 0;
  for r: rec_idx_t do
    if r < rec_count then
      if recs[r].kind = RecHost & recs[r].stop <= end_pos then
        if recovered != 0 | recs[r].start >= ckpt_pos then
          assert recovered = 0 | recs[r].lsn = recovered + 1 "LSN skipped or repeated in the log";
        end;
        recovered := recs[r].lsn;
      end;
    end;
  end;
  scanned := true;
end;

rule "idle"
  (scanned)
  | (!cut & issued = cmd_count & appends_left = 0 & durable_left = 0 & lazy_left = 0
     & completed = barrier_count)
==>
begin
end;

invariant "acknowledged durable records are recovered"
  scanned & acked_any -> (recovered >= acked_cover | ckpt_lsn >= acked_cover);

invariant "barriers complete in issue order"
  completed <= barrier_count;

invariant "admission holds"
  seq_pos <= prog_pos + StagingSlots + 1;
