-- MPCP registration protocol with one OLT, two ONUs and two LLIDs

const
  ONUS: 2;
  LLIDS: 2;
  CHAN: 2;            -- frames in flight per direction
  ONU_TIMEOUT: 1;     -- ticks without a unicast MPCPDU
  QUARANTINE: 2;      -- ticks, more than ONU_TIMEOUT

type
  onu_t: scalarset(ONUS);
  llid_t: 0..LLIDS-1;
  fill_t: 0..CHAN;
  slot_t: 0..CHAN-1;
  ring_fill_t: 0..LLIDS;
  ring_slot_t: 0..LLIDS-1;

  down_kind_t: enum { D_DGATE, D_REGISTER, D_DEREGISTER, D_GATE };
  up_kind_t: enum { U_ACK, U_REPORT };

  down_t: record
    kind: down_kind_t;
    llid: llid_t;
    dst: onu_t;
  end;

  up_t: record
    kind: up_kind_t;
    llid: llid_t;
    src: onu_t;
  end;

  link_state_t: enum { L_FREE, L_PENDING, L_REGISTERED, L_RETIRING, L_QUARANTINE };
  onu_state_t: enum { O_UNREG, O_WAIT, O_ACK_PENDING, O_REGISTERED };

  link_t: record
    state: link_state_t;
    owner: onu_t;
    quarantine: 0..QUARANTINE;
    dba_done: boolean;
    dsq_done: boolean;
  end;

  onu_rec_t: record
    state: onu_state_t;
    llid: llid_t;
    silence: 0..ONU_TIMEOUT;
    armed: boolean;
  end;

var
  link: array [llid_t] of link_t;
  ring: array [ring_slot_t] of llid_t;
  ring_fill: ring_fill_t;
  onu: array [onu_t] of onu_rec_t;
  down: array [onu_t] of array [slot_t] of down_t;
  down_fill: array [onu_t] of fill_t;
  up: array [slot_t] of up_t;
  up_fill: fill_t;
  window_open: boolean;
  window_reqs: 0..ONUS;
  window_src: onu_t;

-- Channel helpers

function down_room(): boolean;
begin
  for o: onu_t do
    if down_fill[o] = CHAN then return false; endif;
  endfor;
  return true;
end;

procedure broadcast(kind: down_kind_t; llid: llid_t; dst: onu_t);
begin
  for o: onu_t do
    down[o][down_fill[o]].kind := kind;
    down[o][down_fill[o]].llid := llid;
    down[o][down_fill[o]].dst := dst;
    down_fill[o] := down_fill[o] + 1;
  endfor;
end;

procedure broadcast_any(kind: down_kind_t);
begin
  for o: onu_t do
    down[o][down_fill[o]].kind := kind;
    undefine down[o][down_fill[o]].llid;
    undefine down[o][down_fill[o]].dst;
    down_fill[o] := down_fill[o] + 1;
  endfor;
end;

procedure down_pop(o: onu_t);
begin
  for i: slot_t do
    if i + 1 < down_fill[o] then
      down[o][i] := down[o][i + 1];
    else
      undefine down[o][i];
    endif;
  endfor;
  down_fill[o] := down_fill[o] - 1;
end;

procedure up_push(kind: up_kind_t; llid: llid_t; src: onu_t);
begin
  up[up_fill].kind := kind;
  up[up_fill].llid := llid;
  up[up_fill].src := src;
  up_fill := up_fill + 1;
end;

procedure up_pop();
begin
  for i: slot_t do
    if i + 1 < up_fill then
      up[i] := up[i + 1];
    else
      undefine up[i];
    endif;
  endfor;
  up_fill := up_fill - 1;
end;

function ring_has(l: llid_t): boolean;
begin
  for i: ring_slot_t do
    if i < ring_fill & ring[i] = l then return true; endif;
  endfor;
  return false;
end;

function ring_count(l: llid_t): ring_fill_t;
var n: ring_fill_t;
begin
  n := 0;
  for i: ring_slot_t do
    if i < ring_fill & ring[i] = l then n := n + 1; endif;
  endfor;
  return n;
end;

function believes(o: onu_t; l: llid_t): boolean;
begin
  return (onu[o].state = O_ACK_PENDING | onu[o].state = O_REGISTERED) & onu[o].llid = l;
end;

function enabled(l: llid_t): boolean;
begin
  return link[l].state = L_PENDING | link[l].state = L_REGISTERED;
end;

procedure onu_reset(o: onu_t);
begin
  onu[o].state := O_UNREG;
  undefine onu[o].llid;
  undefine onu[o].silence;
  onu[o].armed := false;
end;

-- OLT deregistration, any cause
procedure deregister(l: llid_t);
begin
  link[l].state := L_RETIRING;
  link[l].dba_done := false;
  link[l].dsq_done := false;
  broadcast(D_DEREGISTER, l, link[l].owner);
end;

-- OLT rules

rule "open discovery window"
  !window_open & down_room()
==>
begin
  broadcast_any(D_DGATE);
  window_open := true;
  window_reqs := 0;
  undefine window_src;
end;

rule "close discovery window"
  window_open & down_room()
==>
var l: llid_t;
begin
  -- Two REGISTER_REQs in one window collide and both are lost
  if window_reqs = 1 & ring_fill > 0 then
    l := ring[0];
    for i: ring_slot_t do
      if i + 1 < ring_fill then
        ring[i] := ring[i + 1];
      else
        undefine ring[i];
      endif;
    endfor;
    ring_fill := ring_fill - 1;
    assert link[l].state = L_FREE "LLID on the ring is in use";
    link[l].state := L_PENDING;
    link[l].owner := window_src;
    broadcast(D_REGISTER, l, window_src);
  endif;
  -- An ONU that has not answered by now has missed the window
  for o: onu_t do onu[o].armed := false; endfor;
  window_open := false;
  window_reqs := 0;
  undefine window_src;
end;

ruleset l: llid_t do
  rule "send GATE"
    enabled(l) & down_room()
  ==>
  begin
    broadcast(D_GATE, l, link[l].owner);
  end;

  -- The OLT's own timeout is one of these, so its timing is left free
  rule "deregister: timeout, usmon, drift or software"
    enabled(l) & down_room()
  ==>
  begin
    deregister(l);
  end;

  rule "dba_retired"
    link[l].state = L_RETIRING & !link[l].dba_done
  ==>
  begin
    link[l].dba_done := true;
    if link[l].dsq_done then
      link[l].state := L_QUARANTINE;
      link[l].quarantine := 0;
      link[l].dba_done := false;
      link[l].dsq_done := false;
    endif;
  end;

  rule "dsq_flushed"
    link[l].state = L_RETIRING & !link[l].dsq_done
  ==>
  begin
    link[l].dsq_done := true;
    if link[l].dba_done then
      link[l].state := L_QUARANTINE;
      link[l].quarantine := 0;
      link[l].dba_done := false;
      link[l].dsq_done := false;
    endif;
  end;

  rule "quarantine over"
    link[l].state = L_QUARANTINE & link[l].quarantine = QUARANTINE
  ==>
  begin
    link[l].state := L_FREE;
    undefine link[l].owner;
    undefine link[l].quarantine;
    link[l].dba_done := false;
    link[l].dsq_done := false;
    ring[ring_fill] := l;
    ring_fill := ring_fill + 1;
  end;
end;

rule "OLT receives"
  up_fill > 0
==>
var m: up_t;
begin
  m := up[0];
  up_pop();
  switch link[m.llid].state
  case L_PENDING:
    assert link[m.llid].owner = m.src "pending link answered by another ONU";
    if m.kind = U_ACK then link[m.llid].state := L_REGISTERED; endif;
  case L_REGISTERED:
    assert m.kind = U_REPORT "REGISTER_ACK on a registered link";
    assert link[m.llid].owner = m.src "REPORT from an ONU that does not own the LLID";
  case L_RETIRING, L_QUARANTINE:
    -- Stale, dropped and counted
  case L_FREE:
    error "MPCPDU on a free LLID";
  endswitch;
end;

rule "upstream frame lost"
  up_fill > 0
==>
begin
  up_pop();
end;

-- ONU rules

ruleset o: onu_t do
  rule "ONU receives"
    down_fill[o] > 0
  ==>
  var m: down_t;
  begin
    m := down[o][0];
    down_pop(o);
    switch m.kind
    case D_DGATE:
      if onu[o].state = O_UNREG | onu[o].state = O_WAIT then
        onu[o].armed := true;
      endif;
    case D_REGISTER:
      -- A second REGISTER after a repeated REGISTER_REQ is ignored, and
      -- the OLT times that LLID out
      if m.dst = o & onu[o].state = O_WAIT then
        onu[o].state := O_ACK_PENDING;
        onu[o].llid := m.llid;
        onu[o].silence := 0;
        onu[o].armed := false;
      endif;
    case D_DEREGISTER:
      -- A deregistration of an earlier LLID of the same ONU is ignored
      if m.dst = o & believes(o, m.llid) then
        onu_reset(o);
      endif;
    case D_GATE:
      if believes(o, m.llid) then
        onu[o].silence := 0;
        if onu[o].state = O_ACK_PENDING then
          if up_fill < CHAN then
            up_push(U_ACK, m.llid, o);
          endif;
          onu[o].state := O_REGISTERED;
        elsif up_fill < CHAN then
          up_push(U_REPORT, m.llid, o);
        endif;
      endif;
    endswitch;
  end;

  rule "downstream frame lost"
    down_fill[o] > 0
  ==>
  begin
    down_pop(o);
  end;

  rule "send REGISTER_REQ"
    onu[o].armed & window_open
  ==>
  begin
    onu[o].armed := false;
    onu[o].state := O_WAIT;
    if window_reqs = 0 then window_src := o; endif;
    if window_reqs < ONUS then window_reqs := window_reqs + 1; endif;
  end;

  rule "back off"
    onu[o].armed
  ==>
  begin
    onu[o].armed := false;
  end;

  rule "ONU MPCP timeout"
    (onu[o].state = O_ACK_PENDING | onu[o].state = O_REGISTERED)
    & onu[o].silence = ONU_TIMEOUT
  ==>
  begin
    onu_reset(o);
  end;

  rule "ONU drift"
    onu[o].state = O_ACK_PENDING | onu[o].state = O_REGISTERED
  ==>
  begin
    onu_reset(o);
  end;
end;

-- Time passes only when nothing is in flight and no timer has expired, so
-- every timeout fires when it is due and propagation is short against a tick.
rule "tick"
  up_fill = 0 & !window_open
  & forall o: onu_t do down_fill[o] = 0 endforall
  & forall o: onu_t do
      !((onu[o].state = O_ACK_PENDING | onu[o].state = O_REGISTERED)
        & onu[o].silence = ONU_TIMEOUT)
    endforall
  & forall l: llid_t do
      !(link[l].state = L_QUARANTINE & link[l].quarantine = QUARANTINE)
    endforall
==>
begin
  for o: onu_t do
    if onu[o].state = O_ACK_PENDING | onu[o].state = O_REGISTERED then
      onu[o].silence := onu[o].silence + 1;
    endif;
  endfor;
  for l: llid_t do
    if link[l].state = L_QUARANTINE then
      link[l].quarantine := link[l].quarantine + 1;
    endif;
  endfor;
end;

startstate
begin
  for l: llid_t do
    link[l].state := L_FREE;
    undefine link[l].owner;
    undefine link[l].quarantine;
    link[l].dba_done := false;
    link[l].dsq_done := false;
    ring[l] := l;
  endfor;
  ring_fill := LLIDS;
  for o: onu_t do
    onu_reset(o);
    for i: slot_t do undefine down[o][i]; endfor;
    down_fill[o] := 0;
  endfor;
  for i: slot_t do undefine up[i]; endfor;
  up_fill := 0;
  window_open := false;
  window_reqs := 0;
  undefine window_src;
end;

-- Properties

invariant "no LLID believed by two ONUs"
  forall l: llid_t do
    forall a: onu_t do
      forall b: onu_t do
        a = b | !(believes(a, l) & believes(b, l))
      endforall
    endforall
  endforall;

invariant "an ONU's LLID is not enabled for another ONU"
  forall o: onu_t do
    forall l: llid_t do
      !(believes(o, l) & enabled(l)) | link[l].owner = o
    endforall
  endforall;

invariant "every LLID is on the ring exactly once or in use"
  forall l: llid_t do
    (link[l].state = L_FREE -> ring_count(l) = 1)
    & (link[l].state != L_FREE -> !ring_has(l))
  endforall;
