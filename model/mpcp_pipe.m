-- Link-table read-modify-write pipeline of gep_mpcp, cycle by cycle

const
  LLIDS: 2;
  GENS: 2;
  FORWARD: 3;         -- newer writes an event in S2 compares against

type
  llid_t: scalarset(LLIDS);
  gen_t: 0..GENS-1;
  -- Retirement and quarantine are left to the protocol model, so a
  -- deregistered entry can be registered again at once
  state_t: enum { S_UNREGISTERED, S_REGISTERED };
  kind_t: enum { E_REGISTER, E_REPORT, E_DEREG };
  source_t: enum { SRC_RX, SRC_DEREG };
  -- Forwarding source of S2, chosen while the event is in S1
  select_t: enum { SEL_WRITE, SEL_HISTORY1, SEL_HISTORY2, SEL_RAM };

  entry_t: record
    state: state_t;
    gen: gen_t;
  end;

  event_t: record
    kind: kind_t;
    llid: llid_t;
  end;

  stage_t: record
    valid: boolean;
    event: event_t;
    data: entry_t;           -- SRAM read data, as read in S0
    select: select_t;        -- set on the way from S1 to S2
  end;

  write_t: record
    valid: boolean;
    llid: llid_t;
    data: entry_t;
  end;

  fifo_t: record
    full: boolean;
    event: event_t;
  end;

var
  ram: array [llid_t] of entry_t;
  source: array [source_t] of fifo_t;
  s1: stage_t;                         -- SRAM read in flight
  s2: stage_t;                         -- read data registered, compute
  s3: write_t;                         -- write port
  history: array [1..2] of write_t;    -- writes of the last two cycles

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.event;
  undefine s.data;
  undefine s.select;
end;

procedure clear_write(var w: write_t);
begin
  w.valid := false;
  undefine w.llid;
  undefine w.data;
end;

-- Newest write that S2 will see on the LLID: the one S2 makes now, then the
-- write port, then the write of one cycle earlier
function choose(l: llid_t; w: write_t): select_t;
begin
  if FORWARD >= 1 & w.valid & w.llid = l then return SEL_WRITE; endif;
  if FORWARD >= 2 & s3.valid & s3.llid = l then return SEL_HISTORY1; endif;
  if FORWARD >= 3 & history[1].valid & history[1].llid = l then return SEL_HISTORY2; endif;
  return SEL_RAM;
end;

-- Entry that S2 takes from its chosen source
function forward(s: stage_t): entry_t;
begin
  switch s.select
  case SEL_WRITE: return s3.data;
  case SEL_HISTORY1: return history[1].data;
  case SEL_HISTORY2: return history[2].data;
  else return s.data;
  endswitch;
end;

-- Entry as one-at-a-time processing in issue order leaves it: the SRAM
-- holds every older write except the one S3 makes in this cycle
function current(l: llid_t): entry_t;
begin
  if s3.valid & s3.llid = l then return s3.data; endif;
  return ram[l];
end;

-- Next entry, and whether the event writes
procedure apply(e: event_t; var d: entry_t; var writes: boolean; var stale: boolean);
begin
  writes := false;
  stale := false;
  switch e.kind
  case E_REGISTER:
    if d.state = S_UNREGISTERED then
      d.state := S_REGISTERED;
      d.gen := (d.gen + 1) % GENS;
      writes := true;
    endif;
  case E_REPORT:
    if d.state = S_REGISTERED then
      writes := true;
    else
      stale := true;
    endif;
  case E_DEREG:
    if d.state = S_REGISTERED then
      d.state := S_UNREGISTERED;
      writes := true;
    endif;
  endswitch;
end;

-- Event arrival at the source FIFOs

ruleset l: llid_t do
  rule "REGISTER_REQ arrives"
    !source[SRC_RX].full
  ==>
  begin
    source[SRC_RX].full := true;
    source[SRC_RX].event.kind := E_REGISTER;
    source[SRC_RX].event.llid := l;
  end;

  rule "REPORT arrives"
    !source[SRC_RX].full
  ==>
  begin
    source[SRC_RX].full := true;
    source[SRC_RX].event.kind := E_REPORT;
    source[SRC_RX].event.llid := l;
  end;

  rule "usmon deregisters"
    !source[SRC_DEREG].full
  ==>
  begin
    source[SRC_DEREG].full := true;
    source[SRC_DEREG].event.kind := E_DEREG;
    source[SRC_DEREG].event.llid := l;
  end;
end;

-- One clock: every stage moves. pick is the source the arbiter issues, or
-- none when the RS lookup holds the read port or no source is chosen.

procedure clock(issue: boolean; pick: source_t);
var
  d: entry_t;
  expected: entry_t;
  writes: boolean;
  stale: boolean;
  next_s3: write_t;
  next_s1: stage_t;
begin
  -- S2: forward and compute
  clear_write(next_s3);
  if s2.valid then
    d := forward(s2);
    expected := current(s2.event.llid);
    assert d.state = expected.state & d.gen = expected.gen
      "S2 does not see an earlier event on its LLID";
    apply(s2.event, d, writes, stale);
    -- The event issued one cycle earlier writes in S3 now
    if s2.event.kind = E_REPORT & s3.valid & s3.llid = s2.event.llid
       & s3.data.state = S_UNREGISTERED then
      assert stale "REPORT one cycle after a deregistration was passed on";
    endif;
    if writes then
      next_s3.valid := true;
      next_s3.llid := s2.event.llid;
      next_s3.data := d;
    endif;
  endif;

  -- S1: choose the forwarding source before the writes move on
  if s1.valid then
    s1.select := choose(s1.event.llid, next_s3);
  endif;

  -- S0: issue and read, old word on a same-cycle write
  clear_stage(next_s1);
  if issue then
    next_s1.valid := true;
    next_s1.event := source[pick].event;
    next_s1.data := ram[source[pick].event.llid];
    source[pick].full := false;
    undefine source[pick].event;
  endif;

  -- S3: write port
  if s3.valid then ram[s3.llid] := s3.data; endif;

  history[2] := history[1];
  history[1] := s3;
  s3 := next_s3;
  s2 := s1;
  s1 := next_s1;
end;

ruleset pick: source_t do
  rule "clock, issue"
    source[pick].full
  ==>
  begin
    clock(true, pick);
  end;
end;

rule "clock, no issue"
  true
==>
begin
  clock(false, SRC_RX);
end;

startstate
begin
  for l: llid_t do
    ram[l].state := S_UNREGISTERED;
    ram[l].gen := 0;
  endfor;
  for s: source_t do
    source[s].full := false;
    undefine source[s].event;
  endfor;
  clear_stage(s1);
  clear_stage(s2);
  clear_write(s3);
  for i: 1..2 do clear_write(history[i]); endfor;
end;

-- Either outcome of a REPORT is reachable, so neither check is vacuous
function registered_now(l: llid_t): boolean;
var e: entry_t;
begin
  e := current(l);
  return e.state = S_REGISTERED;
end;

cover "REPORT passed on"
  s2.valid & s2.event.kind = E_REPORT & registered_now(s2.event.llid);
cover "REPORT one cycle after a deregistration reaches S2"
  s2.valid & s2.event.kind = E_REPORT & s3.valid & s3.llid = s2.event.llid
  & s3.data.state = S_UNREGISTERED;
