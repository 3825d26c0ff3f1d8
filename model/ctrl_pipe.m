const
  WayCount: 2;
  LineCount: 2;        -- all in one set
  MshrCount: 2;
  ValueCount: 2;
  HOLD_CYCLES: 5;      -- post-grant hold, counted while a probe waits
  HOLDOFF_CYCLES: 2;   -- LR probe hold-off

  -- PROTOCOL RULES
  -- Each is 1 in the checked protocol. The make target clears one at a time
  -- and expects the named failure.
  HOLD_PROBE_AFTER_GRANT: 1;
  PIN_DRAIN: 1;
  HOLD_PROBE_ON_RELEASE: 1;
  WAKE_FIRST: 1;       -- ops waking on a held line rank above AMO/SC
  NO_MISS_UNDER_HOLD: 1; -- no new miss while a probe waits on a held line

type
  Way: 0..WayCount-1;
  Line: scalarset(LineCount);
  Mshr: 0..MshrCount-1;
  Value: 0..ValueCount-1;
  Timer: 0..HOLD_CYCLES;
  Holdoff: 0..HOLDOFF_CYCLES;

  Mesi: enum { ST_I, ST_S, ST_E, ST_M };
  Client: enum { LOAD, DRAIN, ATOMIC };
  Waiters: array[Client] of boolean;

  -- LOAD:   IDLE, WAIT (MSHR), REPLAY
  -- DRAIN:  IDLE, CHECK, WAIT, PINNED
  -- ATOMIC: IDLE, CHECK, WAIT, AMO_WRITE
  Phase: enum { IDLE, CHECK, WAIT, REPLAY, PINNED, AMO_WRITE };
  AtomicKind: enum { AMO, LR };

  WayEntry: record
    line: Line;        -- undefined when invalid
    state: Mesi;
    data: Value;
    hold: Timer;       -- post-grant hold cycles left
    waiters: Waiters;  -- ops that missed and have not used the line yet
  end;

  MshrEntry: record
    valid: boolean;
    line: Line;
    own: boolean;      -- ACQ_M
    way: Way;
    beat: boolean;     -- first beat written
    grant: Mesi;
    waiters: Waiters;
  end;

  FillEntry: record
    valid: boolean;
    line: Line;
    way: Way;
    state: Mesi;
    data: Value;
    waiters: Waiters;
  end;

  ClientEntry: record
    phase: Phase;
    line: Line;
    kind: AtomicKind;
    merged: boolean;   -- drain read and merge done, write may go
    mshr: Mshr;
    way: Way;
  end;

  WbbEntry: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    data: Value;
    accepted: boolean; -- release taken by the L2, data freed
  end;

  ProbeMsg: record
    valid: boolean;
    line: Line;
    to_s: boolean;
  end;

  HomeLine: record
    dir: Mesi;         -- what the L2 thinks this L1 holds (ST_E means E or M)
    mem: Value;
    acquire: Mesi;     -- ST_S or ST_M pending, undefined when none
    grant: Mesi;
    granting: boolean; -- grant beats on the way
    wait_gack: boolean;
    probing: boolean;
    probe_to_s: boolean;
  end;

var
  ways: array[Way] of WayEntry;
  mshrs: array[Mshr] of MshrEntry;
  fill: FillEntry;
  clients: array[Client] of ClientEntry;
  wbb: WbbEntry;
  reservation: record valid: boolean; line: Line; holdoff: Holdoff; end;
  probe: ProbeMsg;           -- head of the probe channel
  grant_beat: record valid: boolean; mshr: Mshr; last: boolean; data: Value; grant: Mesi; end;
  rack: record valid: boolean; line: Line; end;
  home: array[Line] of HomeLine;
  last_write: array[Line] of Value;
  link_reset: boolean;
  resets_left: 0..1;
  amo_busy: boolean;         -- AMO read done, write next

-- LOOKUP

function WayOf(l: Line): Way;
begin
  for w: Way do
    if !isundefined(ways[w].line) then
      if ways[w].line = l then return w; endif;
    endif;
  endfor;
  return 0;
end;

function Present(l: Line): boolean;
begin
  return exists w: Way do !isundefined(ways[w].line) & ways[w].line = l endexists;
end;

function StateOf(l: Line): Mesi;
begin
  if Present(l) then return ways[WayOf(l)].state; endif;
  return ST_I;
end;

function MshrFor(l: Line): boolean;
begin
  return exists m: Mshr do mshrs[m].valid & mshrs[m].line = l endexists;
end;

function MshrOf(l: Line): Mshr;
begin
  for m: Mshr do
    if mshrs[m].valid & mshrs[m].line = l then return m; endif;
  endfor;
  return 0;
end;

function InWbb(l: Line): boolean;
begin
  return wbb.valid & wbb.line = l;
end;

function FillFor(l: Line): boolean;
begin
  return fill.valid & fill.line = l;
end;

function Pinned(l: Line): boolean;
begin
  return clients[DRAIN].phase = PINNED & clients[DRAIN].line = l;
end;

function WayReserved(w: Way): boolean;
begin
  return (exists m: Mshr do mshrs[m].valid & mshrs[m].way = w endexists)
       | (fill.valid & fill.way = w);
end;

function WayHeld(w: Way): boolean;
begin
  return ways[w].hold > 0
       | (PIN_DRAIN = 1 & clients[DRAIN].phase = PINNED & clients[DRAIN].way = w)
       | (amo_busy & clients[ATOMIC].way = w);
end;

function AnyWaiter(x: Waiters): boolean;
begin
  return x[LOAD] | x[DRAIN] | x[ATOMIC];
end;

function NoWaiters(): Waiters;
var x: Waiters;
begin
  for k: Client do x[k] := false; endfor;
  return x;
end;

procedure ClearWay(w: Way);
begin
  undefine ways[w].line;
  undefine ways[w].state;
  undefine ways[w].data;
  ways[w].hold := 0;
  ways[w].waiters := NoWaiters();
end;

procedure ClearMshr(m: Mshr);
begin
  undefine mshrs[m];
  mshrs[m].valid := false;
end;

procedure ClearClient(k: Client);
begin
  undefine clients[k];
  clients[k].phase := IDLE;
end;

procedure ClearReservation();
begin
  undefine reservation;
  reservation.valid := false;
end;

-- Use of a granted line by an op that missed on it.
procedure Used(k: Client; w: Way);
begin
  ways[w].waiters[k] := false;
  if !AnyWaiter(ways[w].waiters) then
    ways[w].hold := 0;
  endif;
end;

procedure Write(w: Way; v: Value);
begin
  ways[w].data := v;
  ways[w].state := ST_M;
  last_write[ways[w].line] := v;
end;

-- MISS ALLOCATION

-- Returns false when the op must replay.
function Allocate(k: Client; l: Line; own: boolean): boolean;
var victim: Way;
    found: boolean;
    m: Mshr;
begin
  if InWbb(l) then return false; endif;
  if NO_MISS_UNDER_HOLD = 1 & probe.valid & Present(probe.line) then
    if ways[WayOf(probe.line)].hold > 0 then return false; endif;
  endif;

  -- secondary miss
  if MshrFor(l) then
    m := MshrOf(l);
    if own & !mshrs[m].own then return false; endif;
    mshrs[m].waiters[k] := true;
    clients[k].mshr := m;
    return true;
  endif;

  if !exists x: Mshr do !mshrs[x].valid endexists then return false; endif;
  for x: Mshr do
    if !mshrs[x].valid then m := x; endif;
  endfor;

  -- victim: the line's own way on an upgrade, else an invalid way, else one
  -- neither reserved nor held
  found := false;
  if Present(l) then
    victim := WayOf(l);
    if WayReserved(victim) | WayHeld(victim) then return false; endif;
    found := true;
  else
    for w: Way do
      if !found & isundefined(ways[w].line) & !WayReserved(w) then
        victim := w; found := true;
      endif;
    endfor;
    for w: Way do
      if !found & !WayReserved(w) & !WayHeld(w) then
        victim := w; found := true;
      endif;
    endfor;
  endif;
  if !found then return false; endif;

  -- evict at allocation
  if !isundefined(ways[victim].line) & ways[victim].line != l then
    if wbb.valid then return false; endif;
    undefine wbb;
    wbb.valid := true;
    wbb.line := ways[victim].line;
    wbb.dirty := ways[victim].state = ST_M;
    if wbb.dirty then wbb.data := ways[victim].data; endif;
    wbb.accepted := false;
    if reservation.valid & reservation.line = ways[victim].line then
      ClearReservation();
    endif;
    ClearWay(victim);
  endif;

  undefine mshrs[m];
  mshrs[m].valid := true;
  mshrs[m].line := l;
  mshrs[m].own := own;
  mshrs[m].way := victim;
  mshrs[m].beat := false;
  mshrs[m].waiters := NoWaiters();
  mshrs[m].waiters[k] := true;
  clients[k].mshr := m;
  if !isundefined(home[l].acquire) then
    error "second acquire for one line";
  endif;
  home[l].acquire := own ? ST_M : ST_S;
  return true;
end;

-- L2 SINKS

-- The L2 keeps the grant-ack and probe-ack channels ready, so both are
-- delivered in the cycle they are sent.
procedure SendGack(l: Line);
begin
  if !home[l].wait_gack then error "grant-ack without a grant"; endif;
  home[l].wait_gack := false;
end;

procedure SendPack(l: Line; dirty: boolean; data: Value);
begin
  if !home[l].probing then error "probe-ack without a probe"; endif;
  if dirty then
    if home[l].dir != ST_E then error "probe-ack data from a non-owner"; endif;
    home[l].mem := data;
  endif;
  if home[l].dir = ST_I | !home[l].probe_to_s then
    home[l].dir := ST_I;
  else
    home[l].dir := ST_S;
  endif;
  home[l].probing := false;
  undefine home[l].probe_to_s;
end;

-- PROBE

function ProbeHeld(l: Line): boolean;
begin
  return (HOLD_PROBE_ON_RELEASE = 1 & InWbb(l))
       | (PIN_DRAIN = 1 & Pinned(l))
       | (amo_busy & clients[ATOMIC].line = l)
       | (reservation.valid & reservation.line = l & reservation.holdoff > 0)
       | (Present(l) & ways[WayOf(l)].hold > 0);
end;

procedure TakeProbe();
var l: Line;
    w: Way;
    had: Mesi;
begin
  l := probe.line;
  if FillFor(l) | (MshrFor(l) & mshrs[MshrOf(l)].beat) then
    error "probe meets a grant before its grant-ack";
  endif;
  had := StateOf(l);
  if Present(l) then
    w := WayOf(l);
    if AnyWaiter(ways[w].waiters) then
      error "line lost before the missing op used it";
    endif;
    if Pinned(l) then
      error "probe takes a pinned line";
    endif;
    if probe.to_s then
      ways[w].state := ST_S;
    endif;
    SendPack(l, had = ST_M, ways[w].data);
    if !probe.to_s then
      ClearWay(w);
    endif;
  else
    SendPack(l, false, 0);
  endif;

  if reservation.valid & reservation.line = l then
    ClearReservation();
  endif;
  undefine probe;
  probe.valid := false;
end;

-- An op that missed and waits on a line in post-grant hold.
function HeldWaiter(k: Client): boolean;
begin
  return clients[k].phase = CHECK & Present(clients[k].line)
       & ways[WayOf(clients[k].line)].waiters[k];
end;

procedure AtomicCheck();
var l: Line;
    w: Way;
begin
  l := clients[ATOMIC].line;
  if StateOf(l) = ST_E | StateOf(l) = ST_M then
    w := WayOf(l);
    Used(ATOMIC, w);
    switch clients[ATOMIC].kind
    case AMO:
      clients[ATOMIC].way := w;
      amo_busy := true;
      clients[ATOMIC].phase := AMO_WRITE;
    case LR:
      reservation.valid := true;
      reservation.line := l;
      reservation.holdoff := HOLDOFF_CYCLES;
      ClearClient(ATOMIC);
    endswitch;
  elsif Allocate(ATOMIC, l, true) then
    clients[ATOMIC].phase := WAIT;
  endif;
end;

procedure DrainCheck();
var l: Line;
    w: Way;
begin
  l := clients[DRAIN].line;
  if StateOf(l) = ST_E | StateOf(l) = ST_M then
    w := WayOf(l);
    Used(DRAIN, w);
    clients[DRAIN].way := w;
    clients[DRAIN].merged := false;
    clients[DRAIN].phase := PINNED;
  elsif Allocate(DRAIN, l, true) then
    clients[DRAIN].phase := WAIT;
  endif;
end;

-- An op that would start a new probe hold on the line is stalled.
function Blocked(k: Client): boolean;
begin
  return probe.valid & probe.line = clients[k].line
       & !HeldWaiter(k);
end;

-- START

startstate
begin
  for w: Way do ClearWay(w); endfor;
  for m: Mshr do ClearMshr(m); endfor;
  undefine fill; fill.valid := false;
  for k: Client do ClearClient(k); endfor;
  undefine wbb; wbb.valid := false;
  ClearReservation();
  undefine probe; probe.valid := false;
  undefine grant_beat; grant_beat.valid := false;
  undefine rack; rack.valid := false;
  for l: Line do
    undefine home[l];
    home[l].dir := ST_I;
    home[l].mem := 0;
    home[l].granting := false;
    home[l].wait_gack := false;
    home[l].probing := false;
    last_write[l] := 0;
  endfor;
  link_reset := false;
  resets_left := 1;
  amo_busy := false;
end;

-- OPS ENTERING

ruleset l: Line do

  rule "load issues"
    !link_reset & clients[LOAD].phase = IDLE
  ==>
  begin
    if StateOf(l) != ST_I then
      if ways[WayOf(l)].data != last_write[l] then
        error "load returns a stale value";
      endif;
    elsif Allocate(LOAD, l, false) then
      clients[LOAD].phase := WAIT;
      clients[LOAD].line := l;
    endif;
  end;

  rule "store enters drain"
    !link_reset & clients[DRAIN].phase = IDLE
  ==>
  begin
    clients[DRAIN].phase := CHECK;
    clients[DRAIN].line := l;
  end;

  ruleset kind: AtomicKind do
    rule "atomic reaches head"
      !link_reset & clients[ATOMIC].phase = IDLE
    ==>
    begin
      clients[ATOMIC].phase := CHECK;
      clients[ATOMIC].line := l;
      clients[ATOMIC].kind := kind;
    end;
  endruleset;

endruleset;

rule "load flushed"
  !link_reset & clients[LOAD].phase = WAIT
==>
begin
  if clients[LOAD].phase = WAIT & !isundefined(clients[LOAD].mshr) then
    mshrs[clients[LOAD].mshr].waiters[LOAD] := false;
  endif;
  for w: Way do
    if ways[w].waiters[LOAD] then Used(LOAD, w); endif;
  endfor;
  if fill.valid then fill.waiters[LOAD] := false; endif;
  ClearClient(LOAD);
end;

-- CYCLE

ruleset bank_busy: boolean do
  rule "cycle"
    !link_reset
  ==>
  var slot_taken: boolean;
      l: Line;
      w: Way;
      m: Mshr;
  begin
    slot_taken := false;

    -- grant beat, straight into the data RAM
    if grant_beat.valid then
      m := grant_beat.mshr;
      if !mshrs[m].valid then error "grant beat without an MSHR"; endif;
      if grant_beat.last then
        if fill.valid then error "fill queue full"; endif;
        fill.valid := true;
        fill.line := mshrs[m].line;
        fill.way := mshrs[m].way;
        fill.state := grant_beat.grant;
        fill.data := grant_beat.data;
        fill.waiters := mshrs[m].waiters;
        for c: Client do
          if clients[c].phase = WAIT & !isundefined(clients[c].mshr) then
            if clients[c].mshr = m then
              undefine clients[c].mshr;
            endif;
          endif;
        endfor;
        ClearMshr(m);
      else
        mshrs[m].beat := true;
      endif;
      undefine grant_beat;
      grant_beat.valid := false;
    endif;

    -- LR hold-off and post-grant hold count down
    if reservation.valid & reservation.holdoff > 0 then
      reservation.holdoff := reservation.holdoff - 1;
    endif;
    for x: Way do
      if ways[x].hold > 0 & probe.valid & probe.line = ways[x].line then
        ways[x].hold := ways[x].hold - 1;
        if ways[x].hold = 0 & AnyWaiter(ways[x].waiters) then
          error "post-grant hold ended before the missing op used the line";
        endif;
      endif;
    endfor;

    -- drain data write a cycle after the tag check, ahead of loads while a
    -- probe waits for it
    if clients[DRAIN].phase = PINNED & !clients[DRAIN].merged then
      clients[DRAIN].merged := true;
    elsif clients[DRAIN].phase = PINNED
       & (!bank_busy
          | (probe.valid & probe.line = clients[DRAIN].line))
    then
      w := clients[DRAIN].way;
      if isundefined(ways[w].line) then
        error "drain write to an invalid way";
      elsif ways[w].line != clients[DRAIN].line
            | (ways[w].state != ST_E & ways[w].state != ST_M) then
        error "drain write to a line it does not own";
      endif;
      Write(w, 1 - ways[w].data);
      ClearClient(DRAIN);
    endif;

    -- CONTROL PIPE

    -- fill tag write, grant-ack and wake
    if !slot_taken & fill.valid then
      slot_taken := true;
      w := fill.way;
      ways[w].line := fill.line;
      ways[w].state := fill.state;
      ways[w].data := fill.data;
      ways[w].waiters := fill.waiters;
      if HOLD_PROBE_AFTER_GRANT = 1 & AnyWaiter(fill.waiters) then
        ways[w].hold := HOLD_CYCLES;
      else
        ways[w].hold := 0;
      endif;
      SendGack(fill.line);
      for c: Client do
        if clients[c].phase = WAIT & clients[c].line = fill.line
           & isundefined(clients[c].mshr) then
          clients[c].phase := c = LOAD ? REPLAY : CHECK;
        endif;
      endfor;
      undefine fill;
      fill.valid := false;
    endif;

    if !slot_taken & probe.valid then
      if !ProbeHeld(probe.line) then
        slot_taken := true;
        TakeProbe();
      endif;
    endif;

    -- AMO write, then ops waking on a held line
    if !slot_taken & amo_busy then
      slot_taken := true;
      Write(clients[ATOMIC].way, 1 - ways[clients[ATOMIC].way].data);
      amo_busy := false;
      ClearClient(ATOMIC);
    endif;

    if WAKE_FIRST = 1 & !slot_taken & HeldWaiter(ATOMIC) then
      slot_taken := true;
      AtomicCheck();
    endif;

    if WAKE_FIRST = 1 & !slot_taken & HeldWaiter(DRAIN) then
      slot_taken := true;
      DrainCheck();
    endif;

    if !slot_taken & clients[ATOMIC].phase = CHECK & !Blocked(ATOMIC) then
      slot_taken := true;
      AtomicCheck();
    endif;

    if !slot_taken & clients[DRAIN].phase = CHECK & !Blocked(DRAIN) then
      slot_taken := true;
      DrainCheck();
    endif;

    -- load replay after the fill
    if clients[LOAD].phase = REPLAY then
      l := clients[LOAD].line;
      if StateOf(l) != ST_I then
        w := WayOf(l);
        if ways[w].data != last_write[l] then
          error "load returns a stale value";
        endif;
        Used(LOAD, w);
        ClearClient(LOAD);
      elsif Allocate(LOAD, l, false) then
        clients[LOAD].phase := WAIT;
      endif;
    endif;
  end;
endruleset;

-- L2 AND THE OTHER HART

ruleset l: Line do

  ruleset kind: Mesi do
    rule "L2 sends first grant beat"
      !link_reset & !isundefined(home[l].acquire) & !home[l].probing
      & !exists x: Line do home[x].granting endexists & !grant_beat.valid
      & (home[l].acquire = ST_M ? kind = ST_M : (kind = ST_S | kind = ST_E))
    ==>
    begin
      if home[l].mem != last_write[l] then
        error "L2 returns a stale value";
      endif;
      home[l].granting := true;
      home[l].grant := kind;
      grant_beat.valid := true;
      grant_beat.mshr := MshrOf(l);
      grant_beat.last := false;
      grant_beat.data := home[l].mem;
      grant_beat.grant := kind;
    end;
  endruleset;

  rule "L2 sends last grant beat"
    !link_reset & home[l].granting & !grant_beat.valid
  ==>
  begin
    grant_beat.valid := true;
    grant_beat.mshr := MshrOf(l);
    grant_beat.last := true;
    grant_beat.data := home[l].mem;
    grant_beat.grant := home[l].grant;
    home[l].dir := home[l].grant = ST_S ? ST_S : ST_E;
    undefine home[l].acquire;
    undefine home[l].grant;
    home[l].granting := false;
    home[l].wait_gack := true;
  end;

  ruleset to_s: boolean do
    rule "other hart wants line"
      !link_reset & home[l].dir != ST_I & !home[l].probing & !home[l].wait_gack
      & !home[l].granting & !probe.valid
      & !(to_s & home[l].dir = ST_S)
    ==>
    begin
      home[l].probing := true;
      home[l].probe_to_s := to_s;
      probe.valid := true;
      probe.line := l;
      probe.to_s := to_s;
    end;
  endruleset;

  ruleset v: Value do
    rule "other hart writes"
      !link_reset & home[l].dir = ST_I & !home[l].granting & isundefined(home[l].acquire)
    ==>
    begin
      home[l].mem := v;
      last_write[l] := v;
    end;
  endruleset;

endruleset;

rule "L2 takes release"
  !link_reset & wbb.valid & !wbb.accepted
==>
var l: Line;
begin
  l := wbb.line;
  if home[l].dir = ST_I then error "release from a cache without the line"; endif;
  if wbb.dirty then
    if home[l].dir != ST_E then error "release data from a non-owner"; endif;
    home[l].mem := wbb.data;
  endif;
  home[l].dir := ST_I;
  wbb.accepted := true;
  undefine wbb.data;
end;

rule "L2 sends release-ack"
  !link_reset & wbb.valid & wbb.accepted & !rack.valid
==>
begin
  rack.valid := true;
  rack.line := wbb.line;
end;

rule "L1 takes release-ack"
  !link_reset & rack.valid
==>
begin
  if !wbb.valid | wbb.line != rack.line | !wbb.accepted then
    error "release-ack without a release";
  endif;
  undefine wbb; wbb.valid := false;
  undefine rack; rack.valid := false;
end;

-- LINK RESET

rule "LSU reset"
  !link_reset & resets_left > 0
==>
begin
  resets_left := 0;
  for w: Way do
    if !isundefined(ways[w].line) then
      if ways[w].state = ST_M then last_write[ways[w].line] := home[ways[w].line].mem; endif;
    endif;
    ClearWay(w);
  endfor;
  if wbb.valid & wbb.dirty & !wbb.accepted then
    last_write[wbb.line] := home[wbb.line].mem;
  endif;
  for m: Mshr do ClearMshr(m); endfor;
  undefine fill; fill.valid := false;
  for k: Client do ClearClient(k); endfor;
  undefine wbb; wbb.valid := false;
  ClearReservation();
  amo_busy := false;
  link_reset := true;
end;

rule "L2 acknowledges link reset"
  link_reset
==>
begin
  cover "link reset with messages both ways"
    (probe.valid | grant_beat.valid | rack.valid)
    & (wbb.valid | exists l: Line do !isundefined(home[l].acquire) endexists);
  undefine probe; probe.valid := false;
  undefine grant_beat; grant_beat.valid := false;
  undefine rack; rack.valid := false;
  for l: Line do
    home[l].dir := ST_I;
    undefine home[l].acquire;
    home[l].granting := false;
    home[l].wait_gack := false;
    home[l].probing := false;
    undefine home[l].probe_to_s;
  endfor;
  link_reset := false;
end;

-- PROPERTIES

invariant "L1 and L2 agree on ownership"
  forall l: Line do
    !link_reset & (StateOf(l) = ST_E | StateOf(l) = ST_M) -> home[l].dir = ST_E
  endforall;

invariant "no copy where the L2 lets the other hart write"
  forall l: Line do
    !link_reset & home[l].dir = ST_I -> StateOf(l) = ST_I
  endforall;

invariant "cached data is the last write"
  forall w: Way do
    !isundefined(ways[w].line) -> ways[w].data = last_write[ways[w].line]
  endforall;

invariant "line in one way only"
  forall a: Way do forall b: Way do
    a != b & !isundefined(ways[a].line) & !isundefined(ways[b].line)
    -> ways[a].line != ways[b].line
  endforall endforall;

liveness "every op completes"
  clients[LOAD].phase = IDLE & clients[DRAIN].phase = IDLE
  & clients[ATOMIC].phase = IDLE & !probe.valid & !wbb.valid;

-- COVERAGE

cover "probe waits for pinned drain write"
  probe.valid & Pinned(probe.line);
cover "probe held after grant"
  probe.valid & Present(probe.line) & ways[WayOf(probe.line)].hold > 0;
cover "probe of reserved line in hold-off"
  probe.valid & reservation.valid & reservation.line = probe.line & reservation.holdoff > 0;
cover "probe meets upgrade"
  probe.valid & MshrFor(probe.line) & Present(probe.line);
cover "probe deferred until grant-ack"
  exists l: Line do home[l].wait_gack & home[l].dir != ST_I endexists;
cover "AMO holds probe" probe.valid & amo_busy & clients[ATOMIC].line = probe.line;
cover "link reset pending" link_reset;

-- TWO-WAY COVERAGE

cover "pinned way skipped as victim"
  clients[DRAIN].phase = PINNED & clients[LOAD].phase = WAIT
  & !isundefined(clients[LOAD].mshr)
  & mshrs[clients[LOAD].mshr].way != clients[DRAIN].way;
cover "two misses outstanding"
  mshrs[0].valid & mshrs[1].valid;

-- EVICTION COVERAGE

cover "probe waits for release-ack"
  probe.valid & InWbb(probe.line);
cover "dirty victim in write-back buffer" wbb.valid & wbb.dirty;
