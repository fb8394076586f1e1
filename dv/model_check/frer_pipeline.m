-- FRER recovery in the frame-end pipeline, cycle by cycle. One talker stream reaches the
-- switch over two trunks, each copy goes through admission and then vector recovery, and the
-- 1 ms tick runs the reset timeout as an operation of the same pipeline. Sequence numbers are
-- taken modulo SEQ_SPACE instead of 65,536, with a history of HISTORY.

const
  SEQ_SPACE   : 8;
  HISTORY     : 3;    -- frerSeqRcvyHistoryLength
  NUM_FRAMES  : 4;    -- frames sent by the talker
  FIRST_SEQ   : 6;    -- so the sequence number wraps within the run
  SKEW        : 2;    -- frames one trunk may run ahead of the other
  RESET_TICKS : 2;    -- frerSeqRcvyResetMSec in ticks
  MAX_TICKS   : 3;    -- ticks in a run
  DEPTH       : 3;    -- stages from the table read to the table write
  FRAME_SLOT  : 0;    -- slot of four in which a frame may enter
  TICK_SLOT   : 3;    -- slot of four kept for background operations, see the tick wait check

  -- switched off only to show what each rule prevents
  INTERLOCK       : true;   -- one operation per recovery function in flight
  ADMIT_FIRST     : true;   -- refused copies leave the history untouched

type
  Seq      : 0..SEQ_SPACE-1;
  Delta    : -(SEQ_SPACE/2)..(SEQ_SPACE/2)-1;
  FrameIdx : 0..NUM_FRAMES-1;
  Trunk    : 0..1;
  Slot     : 0..3;
  Stage    : 0..DEPTH-1;
  Ticks    : 0..RESET_TICKS;
  TickCnt  : 0..MAX_TICKS;
  QFill    : 0..SKEW+1;

  Verdict  : enum { PASS, DUPLICATE, ROGUE, REFUSED, TICKED };
  OpKind   : enum { OP_FRAME, OP_TICK };

  -- recovery function state; sequence and history are idle while take_any is set
  Entry : record
    take_any  : boolean;
    recov     : Seq;
    history   : array [0..HISTORY-1] of boolean;
    remaining : Ticks;
  end;

  Op : record
    valid    : boolean;
    kind     : OpKind;
    frame    : FrameIdx;   -- ghost: talker frame
    seq      : Seq;
    admitted : boolean;
    snapshot : Entry;      -- table word as read
  end;

  TrunkQueue : record
    fill  : QFill;
    frame : array [0..SKEW] of FrameIdx;
  end;

var
  table     : Entry;
  reference : Entry;       -- ghost: the same function updated one operation at a time
  pipe      : array [Stage] of Op;
  slot      : Slot;
  trunk     : array [Trunk] of TrunkQueue;
  sent      : 0..NUM_FRAMES;
  tick_due  : boolean;
  ticks     : TickCnt;

  -- ghost results
  resets     : TickCnt;
  admitted   : array [FrameIdx] of boolean;   -- some copy passed admission
  delivered  : array [FrameIdx] of boolean;
  dup_seen   : array [FrameIdx] of boolean;   -- a copy was discarded as a duplicate
  rogue_seen : boolean;
  refused_seen : array [FrameIdx] of boolean;
  passed_after_refusal : boolean;
  tick_wait  : 0..7;                        -- cycles the pending tick has waited

-- Vector recovery

function seq_of(f : FrameIdx) : Seq;
begin
  return (FIRST_SEQ + f) % SEQ_SPACE;
end;

function signed_delta(n : Seq; r : Seq) : Delta;
var d : 0..SEQ_SPACE-1;
begin
  d := (n + SEQ_SPACE - r) % SEQ_SPACE;
  if d >= SEQ_SPACE / 2 then
    return d - SEQ_SPACE;
  else
    return d;
  end;
end;

procedure recovery_reset(var e : Entry);
begin
  e.take_any := true;
  undefine e.recov;
  undefine e.history;
  undefine e.remaining;
end;

procedure accept(var e : Entry; n : Seq);
begin
  e.take_any := false;
  e.recov := n;
  for i : 0..HISTORY-1 do e.history[i] := (i = 0); end;
  e.remaining := RESET_TICKS;
end;

-- a frame copy; the verdict for a refused copy is what recovery would have said
procedure recover(var e : Entry; n : Seq; admit : boolean; var verdict : Verdict);
var d : Delta;
begin
  if e.take_any then
    if admit then accept(e, n); verdict := PASS; else verdict := REFUSED; end;
  else
    d := signed_delta(n, e.recov);
    if d >= HISTORY | d <= -HISTORY then
      verdict := ROGUE;
    elsif d <= 0 then
      if e.history[-d] then
        verdict := DUPLICATE;
      elsif admit | !ADMIT_FIRST then
        e.history[-d] := true;
        e.remaining := RESET_TICKS;
        verdict := admit ? PASS : REFUSED;
      else
        verdict := REFUSED;
      end;
    elsif admit | !ADMIT_FIRST then
      for i := HISTORY-1 to 0 by -1 do
        e.history[i] := (i >= d) ? e.history[i-d] : false;
      end;
      e.history[0] := true;
      e.recov := n;
      e.remaining := RESET_TICKS;
      verdict := admit ? PASS : REFUSED;
    else
      verdict := REFUSED;
    end;
  end;
end;

-- reset timeout, one tick
procedure tick(var e : Entry; var verdict : Verdict);
begin
  verdict := TICKED;
  if !e.take_any then
    if e.remaining <= 1 then
      recovery_reset(e);
    else
      e.remaining := e.remaining - 1;
    end;
  end;
end;

-- Pipeline helpers

procedure clear_op(var op : Op);
begin
  undefine op;
  op.valid := false;
end;

function busy() : boolean;
var b : boolean;
begin
  b := false;
  for s : Stage do b := b | pipe[s].valid; end;
  return b;
end;

-- An operation entering at this edge reads in the next cycle, before anything now short of
-- the last stage has written.
function interlocked() : boolean;
var b : boolean;
begin
  b := false;
  if INTERLOCK then
    for s := 0 to DEPTH-2 do b := b | pipe[s].valid; end;
  end;
  return b;
end;

procedure pop_trunk(t : Trunk);
begin
  for i := 0 to SKEW-1 do
    if i + 1 < trunk[t].fill then
      trunk[t].frame[i] := trunk[t].frame[i+1];
    else
      undefine trunk[t].frame[i];
    end;
  end;
  undefine trunk[t].frame[SKEW];
  trunk[t].fill := trunk[t].fill - 1;
end;

-- the last stage writes the table and hands the frame on or drops it
procedure commit(op : Op);
var e : Entry;
var verdict : Verdict;
var expected : Verdict;
var was_reset : boolean;
begin
  e := op.snapshot;
  if op.kind = OP_TICK then
    was_reset := reference.take_any;
    tick(e, verdict);
    tick(reference, expected);
    if reference.take_any & !was_reset then resets := resets + 1; end;
  else
    recover(e, op.seq, op.admitted, verdict);
    recover(reference, op.seq, op.admitted, expected);
  end;
  table := e;

  assert table = reference "lost update: the table differs from one-at-a-time recovery";
  assert verdict = expected "verdict taken on a stale table word";

  if op.kind = OP_FRAME then
    switch verdict
    case PASS:
      assert !(delivered[op.frame] & resets = 0) "frame delivered twice";
      delivered[op.frame] := true;
      if refused_seen[op.frame] then passed_after_refusal := true; end;
    case DUPLICATE:
      assert delivered[op.frame] | resets > 0 "copy discarded as a duplicate of a frame never delivered";
      dup_seen[op.frame] := true;
    case ROGUE:
      rogue_seen := true;
    case REFUSED:
      refused_seen[op.frame] := true;
    else
      error "frame with a tick verdict";
    end;
  end;
end;

-- Rules

rule "talker sends, both copies"
  sent < NUM_FRAMES & trunk[0].fill <= SKEW & trunk[1].fill <= SKEW
==>
begin
  for t : Trunk do
    trunk[t].frame[trunk[t].fill] := sent;
    trunk[t].fill := trunk[t].fill + 1;
  end;
  sent := sent + 1;
end;

-- one trunk loses its copy
ruleset lost : Trunk do
  rule "talker sends, one copy lost"
    sent < NUM_FRAMES & trunk[1-lost].fill <= SKEW
  ==>
  begin
    trunk[1-lost].frame[trunk[1-lost].fill] := sent;
    trunk[1-lost].fill := trunk[1-lost].fill + 1;
    sent := sent + 1;
  end;
end;

rule "1 ms tick"
  !tick_due & ticks < MAX_TICKS
==>
begin
  tick_due := true;
  ticks := ticks + 1;
end;

-- One core clock. take picks the trunk whose end event enters in a frame slot, admit is the
-- admission answer that reaches the operation moving into the last stage.
ruleset take : Trunk; admit : boolean do
  rule "clock"
    (trunk[take].fill > 0 | (take = 0 & trunk[1].fill = 0))
    & (admit | (pipe[DEPTH-2].valid & pipe[DEPTH-2].kind = OP_FRAME))
  ==>
  var entering : Op;
  var blocked : boolean;
  begin
    blocked := interlocked();

    -- the read made by stage 0 returns the word before this edge's write
    if pipe[0].valid then pipe[0].snapshot := table; end;

    if pipe[DEPTH-1].valid then commit(pipe[DEPTH-1]); end;

    for s := DEPTH-1 to 1 by -1 do pipe[s] := pipe[s-1]; end;
    if pipe[DEPTH-1].valid & pipe[DEPTH-1].kind = OP_FRAME then
      pipe[DEPTH-1].admitted := admit;
      if admit then admitted[pipe[DEPTH-1].frame] := true; end;
    end;

    -- issue
    clear_op(entering);
    if slot = FRAME_SLOT & trunk[take].fill > 0 & !blocked then
      entering.valid := true;
      entering.kind := OP_FRAME;
      entering.frame := trunk[take].frame[0];
      entering.seq := seq_of(trunk[take].frame[0]);
      pop_trunk(take);
    elsif slot = TICK_SLOT & tick_due & !blocked then
      entering.valid := true;
      entering.kind := OP_TICK;
      tick_due := false;
    end;
    pipe[0] := entering;

    slot := (slot + 1) % 4;
    if !tick_due then
      tick_wait := 0;
    elsif tick_wait < 7 then
      tick_wait := tick_wait + 1;
    end;
  end;
end;

startstate
begin
  recovery_reset(table);
  recovery_reset(reference);
  for s : Stage do clear_op(pipe[s]); end;
  slot := 0;
  for t : Trunk do
    trunk[t].fill := 0;
    undefine trunk[t].frame;
  end;
  sent := 0;
  tick_due := false;
  ticks := 0;
  resets := 0;
  for f : FrameIdx do
    admitted[f] := false;
    delivered[f] := false;
    dup_seen[f] := false;
    refused_seen[f] := false;
  end;
  rogue_seen := false;
  passed_after_refusal := false;
  tick_wait := 0;
end;

-- Properties

function quiet() : boolean;
begin
  return sent = NUM_FRAMES & trunk[0].fill = 0 & trunk[1].fill = 0 & !busy() & !tick_due;
end;

-- Without a recovery reset or a rogue discard, every frame that got through admission on
-- either trunk is delivered.
invariant "no loss within the window"
  (quiet() & resets = 0 & !rogue_seen)
  -> forall f : FrameIdx do admitted[f] -> delivered[f] end;

invariant "nothing delivered that was never admitted"
  forall f : FrameIdx do delivered[f] -> admitted[f] end;

liveness "pipeline drains"
  quiet();

-- A tick in the slot right after the frame slot's interlock window enters at its first
-- slot. In the slot two cycles after a frame it would wait behind every frame of the
-- function for as long as they keep coming.
invariant "tick enters within one round"
  tick_wait < 4;

cover "duplicate discarded after the sequence wraps"
  dup_seen[NUM_FRAMES-1];

cover "second copy passes after the first was refused"
  passed_after_refusal & resets = 0;

cover "recovery reset by the tick"
  resets > 0;

cover "frame waiting behind a tick of the same function"
  slot = FRAME_SLOT & (trunk[0].fill > 0 | trunk[1].fill > 0) & interlocked()
  & exists s : Stage do pipe[s].valid & pipe[s].kind = OP_TICK end;
