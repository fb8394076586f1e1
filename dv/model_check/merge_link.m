-- MAC merge link: two partners verify each other, partner A sends express and preemptable
-- frames to partner B over a link that can drop or corrupt a message, and B reassembles.
-- A fragment carries its frame and index as ghost data that only the checks read.

const
  NUM_PFRAMES  : 3;   -- preemptable frames sent by A
  NUM_EFRAMES  : 2;   -- express frames sent by A
  FRAME_UNITS  : 3;   -- length of every preemptable frame
  MIN_UNITS    : 1;   -- minimum fragment, in the same units
  VERIFY_LIMIT : 2;   -- verify attempts before failure
  LINK_CAP     : 2;   -- messages in flight per direction
  MAX_FAULTS   : 2;   -- drops and corruptions per run

  -- checks the receiver applies, switched off only to see what each one is worth
  CHECK_FRAME_COUNT : true;
  CHECK_FCS         : true;

type
  Side       : 0..1;
  Count4     : 0..3;
  PFrameId   : 0..NUM_PFRAMES-1;
  EFrameId   : 0..NUM_EFRAMES-1;
  UnitIdx    : 0..FRAME_UNITS;
  Attempt    : 0..VERIFY_LIMIT;
  Fill       : 0..LINK_CAP;
  Faults     : 0..MAX_FAULTS;
  PCount     : 0..NUM_PFRAMES;
  ECount     : 0..NUM_EFRAMES;

  VerifyState : enum { V_INIT, V_WAIT, V_SUCCEEDED, V_FAILED };
  MsgKind     : enum { M_EXP, M_VER, M_RESP, M_START, M_CONT };

  -- one mPacket; fields a kind does not use stay undefined
  Msg : record
    kind      : MsgKind;
    bad       : boolean;     -- CRC, mCRC or SMD damaged on the wire
    frame_cnt : Count4;      -- SMD-S and SMD-C
    frag_cnt  : Count4;      -- SMD-C
    final     : boolean;     -- ends with the frame FCS rather than an mCRC
    pframe    : PFrameId;    -- ghost: preemptable frame
    first     : UnitIdx;     -- ghost: first unit carried
    units     : UnitIdx;     -- ghost: units carried
    eframe    : EFrameId;    -- ghost: express frame, also used for an express-sent pMAC frame
    as_exp    : boolean;     -- ghost: a pMAC frame sent whole as express after a failed verify
  end;

  Link : record
    fill : Fill;
    slot : array [0..LINK_CAP-1] of Msg;
  end;

var
  link : array [Side] of Link;

  -- verify and respond, both partners
  verify      : array [Side] of VerifyState;
  attempts    : array [Side] of Attempt;
  respond_due : array [Side] of boolean;

  -- A transmit
  exp_arrived : ECount;     -- express frames handed to A so far
  exp_sent    : ECount;
  p_next      : PCount;     -- next preemptable frame to start
  p_open      : boolean;    -- a preemptable frame is part sent
  p_units     : UnitIdx;    -- units of the open frame already sent
  frag_start  : UnitIdx;    -- first unit of the fragment being built
  frag_cnt_tx : Count4;     -- count for the next continuation
  frame_cnt_tx: Count4;

  -- B reassembly
  rx_open      : boolean;
  rx_frame_cnt : Count4;
  rx_frag_cnt  : Count4;
  rx_pframe    : PFrameId;  -- ghost: frame the collected fragments came from
  rx_units     : UnitIdx;   -- ghost: units collected, in order from unit 0
  rx_intact    : boolean;   -- ghost: collected units are exactly units 0.. of one frame

  -- ghost results
  p_delivered    : array [PFrameId] of boolean;
  e_delivered    : array [EFrameId] of boolean;
  last_p         : 0..NUM_PFRAMES;  -- frames delivered in order: next allowed minimum
  last_e         : 0..NUM_EFRAMES;
  faults         : Faults;
  discarded      : boolean;         -- the receiver counted a discard
  dropped        : boolean;         -- the link lost a whole message

-- Link helpers

function link_has_room(s : Side) : boolean;
begin
  return link[s].fill < LINK_CAP;
end;

procedure link_push(s : Side; m : Msg);
begin
  assert link[s].fill < LINK_CAP "push into a full link";
  link[s].slot[link[s].fill] := m;
  link[s].fill := link[s].fill + 1;
end;

procedure link_pop(s : Side);
begin
  for i : 0..LINK_CAP-2 do
    link[s].slot[i] := link[s].slot[i+1];
  end;
  undefine link[s].slot[LINK_CAP-1];
  link[s].fill := link[s].fill - 1;
end;

procedure count_discard();
begin
  discarded := true;
end;

-- A transmit is between frames: nothing preemptable is part sent
function tx_idle(s : Side) : boolean;
begin
  return s = 1 | !p_open;
end;

function preemption_active() : boolean;
begin
  return verify[0] = V_SUCCEEDED;
end;

-- Delivery checks

procedure deliver_p(f : PFrameId);
begin
  assert !p_delivered[f] "preemptable frame delivered twice";
  assert f >= last_p "preemptable frames delivered out of order";
  p_delivered[f] := true;
  last_p := f + 1;
end;

procedure deliver_e(f : EFrameId);
begin
  assert !e_delivered[f] "express frame delivered twice";
  assert f >= last_e "express frames delivered out of order";
  e_delivered[f] := true;
  last_e := f + 1;
end;

procedure rx_close();
begin
  rx_open := false;
  undefine rx_frame_cnt;
  undefine rx_frag_cnt;
  undefine rx_pframe;
  undefine rx_units;
  undefine rx_intact;
end;

procedure rx_abort();
begin
  count_discard();
  rx_close();
end;

-- pMAC receive of a reassembled frame: FCS over the whole frame
procedure rx_finish();
begin
  if rx_intact & rx_units = FRAME_UNITS then
    deliver_p(rx_pframe);
  elsif CHECK_FCS then
    count_discard();
  else
    error "a frame missing a fragment reached the pMAC";
  end;
  rx_close();
end;

procedure rx_collect(m : Msg);
begin
  rx_intact := rx_intact & m.pframe = rx_pframe & m.first = rx_units;
  rx_units := (rx_units + m.units > FRAME_UNITS) ? FRAME_UNITS : rx_units + m.units;
end;

-- B receive, one message. Every pairing of message and state is decided here.
procedure rx_message(m : Msg);
begin
  switch m.kind
  case M_EXP:
    if m.bad then
      count_discard();
    elsif m.as_exp then
      deliver_p(m.pframe);
    else
      deliver_e(m.eframe);
    end;

  case M_VER:
    if m.bad then count_discard(); else respond_due[1] := true; end;

  case M_RESP:
    -- a respond to an earlier attempt may arrive after success; it is ignored
    if m.bad then
      count_discard();
    elsif verify[1] = V_WAIT then
      verify[1] := V_SUCCEEDED;
    end;

  case M_START:
    if rx_open then rx_abort(); end;   -- start while a frame is open
    if m.bad then
      count_discard();
    else
      rx_open := true;
      rx_frame_cnt := m.frame_cnt;
      rx_frag_cnt := 0;
      rx_pframe := m.pframe;
      rx_units := 0;
      rx_intact := true;
      rx_collect(m);
      if m.final then rx_finish(); end;
    end;

  case M_CONT:
    if !rx_open then
      count_discard();                 -- continuation without a start
    elsif m.bad then
      rx_abort();                      -- mCRC or CRC error
    elsif m.frag_cnt != rx_frag_cnt
        | (CHECK_FRAME_COUNT & m.frame_cnt != rx_frame_cnt) then
      rx_abort();
    else
      rx_collect(m);
      if m.final then
        rx_finish();
      else
        rx_frag_cnt := (rx_frag_cnt + 1) % 4;
      end;
    end;

  else
    error "message kind not handled by the receiver";
  end;
end;

-- A receive: only verify traffic comes back
procedure rx_back(m : Msg);
begin
  switch m.kind
  case M_VER:
    if m.bad then count_discard(); else respond_due[0] := true; end;
  case M_RESP:
    if m.bad then
      count_discard();
    elsif verify[0] = V_WAIT then
      verify[0] := V_SUCCEEDED;
    end;
  else
    error "unexpected message from B";
  end;
end;

function new_msg(k : MsgKind) : Msg;
var m : Msg;
begin
  undefine m;
  m.kind := k;
  m.bad := false;
  return m;
end;

-- Rules

-- express frames arrive at A whenever
rule "express frame arrives"
  exp_arrived < NUM_EFRAMES
==>
begin
  exp_arrived := exp_arrived + 1;
end;

-- The verify timer is longer than any round trip, so it only expires once no verify of this
-- side and no respond to it is still on its way.
function answer_pending(s : Side) : boolean;
var pending : boolean;
begin
  pending := respond_due[1-s];
  for i : 0..LINK_CAP-1 do
    if i < link[s].fill then
      pending := pending | link[s].slot[i].kind = M_VER;
    end;
    if i < link[1-s].fill then
      pending := pending | link[1-s].slot[i].kind = M_RESP;
    end;
  end;
  return pending;
end;

-- verify: send an attempt, time out, retry or fail
ruleset s : Side do
  rule "verify send"
    verify[s] = V_INIT & tx_idle(s) & link_has_room(s)
  ==>
  begin
    link_push(s, new_msg(M_VER));
    attempts[s] := 1;
    verify[s] := V_WAIT;
  end;

  rule "verify timeout"
    verify[s] = V_WAIT & !answer_pending(s) & tx_idle(s) & link_has_room(s)
    & attempts[s] < VERIFY_LIMIT
  ==>
  begin
    link_push(s, new_msg(M_VER));
    attempts[s] := attempts[s] + 1;
  end;

  rule "verify gives up"
    verify[s] = V_WAIT & !answer_pending(s) & attempts[s] = VERIFY_LIMIT
  ==>
  begin
    verify[s] := V_FAILED;
  end;

  -- a respond goes out between frames, never inside a preemptable frame
  rule "respond send"
    respond_due[s] & tx_idle(s) & link_has_room(s)
  ==>
  begin
    link_push(s, new_msg(M_RESP));
    respond_due[s] := false;
  end;
end;

-- A sends an express frame between frames, or at a legal preemption point
rule "express send"
  exp_sent < exp_arrived & link_has_room(0)
  & (!p_open | (p_units = frag_start))
==>
var m : Msg;
begin
  m := new_msg(M_EXP);
  m.eframe := exp_sent;
  m.as_exp := false;
  link_push(0, m);
  exp_sent := exp_sent + 1;
end;

-- A starts the next preemptable frame
rule "preemptable start"
  !p_open & p_next < NUM_PFRAMES & exp_sent = exp_arrived
  & (verify[0] = V_SUCCEEDED | verify[0] = V_FAILED)
==>
begin
  p_open := true;
  p_units := 0;
  frag_start := 0;
  frag_cnt_tx := 0;
end;

-- one unit of the open preemptable frame onto the wire; at a fragment boundary a waiting
-- express frame goes first
rule "preemptable unit"
  p_open & p_units < FRAME_UNITS & !(p_units = frag_start & exp_sent < exp_arrived)
==>
begin
  p_units := p_units + 1;
end;

-- the fragment ends: at the frame end, or preempted by a waiting express frame where both the
-- fragment so far and the rest reach the minimum
rule "fragment end"
  p_open & link_has_room(0) & p_units > frag_start
  & (p_units = FRAME_UNITS
     | (preemption_active() & exp_sent < exp_arrived
        & p_units - frag_start >= MIN_UNITS & FRAME_UNITS - p_units >= MIN_UNITS))
==>
var m : Msg;
begin
  if frag_start = 0 then
    m := new_msg(M_START);
  else
    m := new_msg(M_CONT);
    m.frag_cnt := frag_cnt_tx;
    frag_cnt_tx := (frag_cnt_tx + 1) % 4;
  end;
  m.frame_cnt := frame_cnt_tx;
  m.pframe := p_next;
  m.first := frag_start;
  m.units := p_units - frag_start;
  m.final := p_units = FRAME_UNITS;
  m.as_exp := false;
  assert m.units >= MIN_UNITS "fragment below the minimum";

  -- without preemption the frame goes whole as an express frame
  if !preemption_active() then
    assert m.final & frag_start = 0 "a frame was cut without preemption";
    m := new_msg(M_EXP);
    m.pframe := p_next;
    m.as_exp := true;
  end;

  link_push(0, m);
  if p_units = FRAME_UNITS then
    p_open := false;
    p_next := p_next + 1;
    frame_cnt_tx := (frame_cnt_tx + 1) % 4;
    undefine p_units;
    undefine frag_start;
    undefine frag_cnt_tx;
  else
    frag_start := p_units;
  end;
end;

-- link delivery and faults
ruleset s : Side do
  rule "link delivers"
    link[s].fill > 0
  ==>
  var m : Msg;
  begin
    m := link[s].slot[0];
    link_pop(s);
    if s = 0 then rx_message(m); else rx_back(m); end;
  end;

  rule "link drops"
    link[s].fill > 0 & faults < MAX_FAULTS
  ==>
  begin
    link_pop(s);
    faults := faults + 1;
    dropped := true;
  end;

  rule "link corrupts"
    link[s].fill > 0 & faults < MAX_FAULTS & !link[s].slot[0].bad
  ==>
  begin
    link[s].slot[0].bad := true;
    faults := faults + 1;
  end;
end;

-- the frame count A starts from is free, so the count wraps within three frames
ruleset first_count : Count4 do
  startstate
  begin
    for s : Side do
      link[s].fill := 0;
      undefine link[s].slot;
      verify[s] := V_INIT;
      attempts[s] := 0;
      respond_due[s] := false;
    end;
    exp_arrived := 0;
    exp_sent := 0;
    p_next := 0;
    p_open := false;
    undefine p_units;
    undefine frag_start;
    undefine frag_cnt_tx;
    frame_cnt_tx := first_count;
    rx_close();
    for f : PFrameId do p_delivered[f] := false; end;
    for f : EFrameId do e_delivered[f] := false; end;
    last_p := 0;
    last_e := 0;
    faults := 0;
    discarded := false;
    dropped := false;
  end;
end;

-- Properties

function quiet() : boolean;
begin
  return p_next = NUM_PFRAMES & !p_open & exp_sent = NUM_EFRAMES
       & link[0].fill = 0 & link[1].fill = 0
       & !respond_due[0] & !respond_due[1]
       & verify[0] != V_WAIT & verify[1] != V_WAIT
       & verify[0] != V_INIT & verify[1] != V_INIT;
end;

function p_lost() : 0..NUM_PFRAMES;
var n : 0..NUM_PFRAMES;
begin
  n := 0;
  for f : PFrameId do
    if !p_delivered[f] then n := n + 1; end;
  end;
  return n;
end;

function e_lost() : 0..NUM_EFRAMES;
var n : 0..NUM_EFRAMES;
begin
  n := 0;
  for f : EFrameId do
    if !e_delivered[f] then n := n + 1; end;
  end;
  return n;
end;

-- with a clean link every frame arrives
invariant "no loss without a fault"
  (quiet() & faults = 0) -> (p_lost() = 0 & e_lost() = 0 & verify[0] = V_SUCCEEDED
                             & verify[1] = V_SUCCEEDED);

-- one fault costs at most one frame
invariant "a fault costs at most one frame"
  quiet() -> (p_lost() + e_lost() <= faults);

-- A lost final fragment leaves the frame open until the next start, which may never come, so
-- only a clean link promises a closed context at the end.
-- a frame that never arrives was either counted by the receiver or lost whole on the link
invariant "every loss is seen or on the link"
  (quiet() & p_lost() + e_lost() > 0) -> (discarded | dropped);

invariant "reassembly closed when idle"
  (quiet() & faults = 0) -> !rx_open;

-- every state can still reach the end of the traffic with verify settled
liveness "traffic and verify always finish"
  quiet();

-- Reached at least once, so the checks above are not empty

cover "frame count wraps"
  p_next > 0 & frame_cnt_tx = 0;

cover "express frame between fragments"
  rx_open & link[0].fill > 0 & link[0].slot[0].kind = M_EXP;

cover "second continuation on the wire"
  link[0].fill > 0 & link[0].slot[0].kind = M_CONT & link[0].slot[0].frag_cnt = 1;

cover "verify failed, frames sent whole"
  verify[0] = V_FAILED & link[0].fill > 0 & link[0].slot[0].kind = M_EXP
  & link[0].slot[0].as_exp;

cover "both partners verifying at once"
  verify[0] = V_WAIT & verify[1] = V_WAIT & link[0].fill > 0 & link[1].fill > 0;

cover "every frame delivered despite a fault"
  quiet() & faults > 0 & p_lost() = 0 & e_lost() = 0;
