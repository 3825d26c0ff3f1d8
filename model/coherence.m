const
  CacheCount: 2;
  LineCount: 1;
  ValueCount: 2;

  -- PROTOCOL RULES
  -- Each is 1 in the checked protocol. The make target clears one at a time
  -- and expects the named failure, so each rule stays shown to be needed.
  PROBE_AFTER_GACK: 1;      -- no probe to an L1 for a line until its grant-ack
  HOLD_PROBE_ON_RELEASE: 1; -- L1 holds a probe until the release-ack
  RELEASE_WHILE_PROBING: 1; -- L2 takes a release while it waits for probe-acks
  HOLD_PROBE_AFTER_GRANT: 1;-- missing op uses the line once before a probe
  LINK_RESET_DROP: 1;       -- L2 drops the port's messages on link reset

type
  Cache: scalarset(CacheCount);
  Line: 0..LineCount-1;
  Value: 0..ValueCount-1;

  L1State: enum {
    L1_I, L1_S, L1_E, L1_M,
    L1_IS,  -- ACQ_S out
    L1_IM,  -- ACQ_M out from I
    L1_SM,  -- ACQ_M out from S, copy still readable
    L1_RL   -- REL or REL_DATA out, waiting for RACK
  };

  OpKind: enum { OP_LOAD, OP_STORE, OP_AMO, OP_LR };

  MsgKind: enum {
    ACQ_S, ACQ_M,
    GNT_S, GNT_E, GNT_M,
    GACK,
    PRB_TO_S, PRB_TO_I,
    PACK, PACK_DATA,
    REL, REL_DATA,
    RACK
  };

  DirState: enum { DIR_I, DIR_S, DIR_O };  -- DIR_O is E or M

  Msg: record
    kind: MsgKind;    -- undefined when the slot is empty
    data: Value;
    beats: 1..2;      -- grant beats still to come
    had: L1State;     -- state reported by a probe-ack
  end;

  -- One slot per line, since a channel never holds two messages of one line.
  Channel: array[Line] of Msg;

  CacheLine: record
    state: L1State;
    data: Value;
    partial: boolean;   -- first grant beat taken
    op: OpKind;         -- op waiting on the miss, undefined when none
    must_use: boolean;  -- post-grant probe hold
    pinned: boolean;    -- drain between tag check and data write
    reserved: boolean;
    holdoff: boolean;   -- LR probe hold-off running
  end;

  HomeLine: record
    mem: Value;
    dir: array[Cache] of DirState;
    busy: boolean;
    requester: Cache;   -- undefined when idle or aborted by a link reset
    kind: MsgKind;      -- ACQ_S or ACQ_M
    wait_ack: array[Cache] of boolean;
    released: array[Cache] of boolean;  -- release taken while its probe-ack is due
    granted: boolean;   -- grant sent, waiting for GACK
  end;

var
  l1: array[Cache] of array[Line] of CacheLine;
  home: array[Line] of HomeLine;
  link_reset: array[Cache] of boolean;
  acq: array[Cache] of Channel;
  gnt: array[Cache] of Channel;
  gack: array[Cache] of Channel;
  prb: array[Cache] of Channel;
  pack: array[Cache] of Channel;
  rel: array[Cache] of Channel;
  rack: array[Cache] of Channel;
  last_write: array[Line] of Value;
  resets_left: 0..1;  -- one LSU reset, so a reset cannot mask a deadlock

-- HELPERS

function Empty(m: Msg): boolean;
begin
  return isundefined(m.kind);
end;

procedure Send(var m: Msg; kind: MsgKind);
begin
  if !isundefined(m.kind) then
    error "second message of one line on a channel";
  endif;
  undefine m;
  m.kind := kind;
end;

function Owner(s: L1State): boolean;
begin
  return s = L1_E | s = L1_M;
end;

function Readable(s: L1State): boolean;
begin
  return s = L1_S | s = L1_E | s = L1_M | s = L1_SM;
end;

function DirtyInFlight(c: Cache; l: Line): boolean;
begin
  return (!Empty(rel[c][l]) & rel[c][l].kind = REL_DATA)
       | (!Empty(pack[c][l]) & pack[c][l].kind = PACK_DATA);
end;

function InFlightFrom(c: Cache): boolean;
begin
  for l: Line do
    if !Empty(acq[c][l]) | !Empty(gack[c][l]) | !Empty(pack[c][l]) | !Empty(rel[c][l]) then
      return true;
    endif;
  endfor;
  return false;
end;

function InFlightTo(c: Cache): boolean;
begin
  for l: Line do
    if !Empty(gnt[c][l]) | !Empty(prb[c][l]) | !Empty(rack[c][l]) then
      return true;
    endif;
  endfor;
  return false;
end;

procedure ClearLine(var x: CacheLine);
begin
  undefine x;
  x.state := L1_I;
  x.partial := false;
  x.must_use := false;
  x.pinned := false;
  x.reserved := false;
  x.holdoff := false;
end;

procedure Write(c: Cache; l: Line; v: Value);
begin
  l1[c][l].data := v;
  l1[c][l].state := L1_M;
  last_write[l] := v;
end;

procedure Acquire(c: Cache; l: Line; kind: MsgKind; op: OpKind);
begin
  Send(acq[c][l], kind);
  l1[c][l].op := op;
  if kind = ACQ_S then
    l1[c][l].state := L1_IS;
  elsif l1[c][l].state = L1_S then
    l1[c][l].state := L1_SM;
  else
    l1[c][l].state := L1_IM;
  endif;
end;

procedure EndTransaction(l: Line);
begin
  home[l].busy := false;
  home[l].granted := false;
  undefine home[l].requester;
  undefine home[l].kind;
  for c: Cache do
    home[l].wait_ack[c] := false;
    home[l].released[c] := false;
  endfor;
end;

-- START

startstate
begin
  for c: Cache do
    for l: Line do
      ClearLine(l1[c][l]);
      undefine acq[c][l];
      undefine gnt[c][l];
      undefine gack[c][l];
      undefine prb[c][l];
      undefine pack[c][l];
      undefine rel[c][l];
      undefine rack[c][l];
    endfor;
    link_reset[c] := false;
  endfor;
  for l: Line do
    home[l].mem := 0;
    last_write[l] := 0;
    for c: Cache do
      home[l].dir[c] := DIR_I;
    endfor;
    EndTransaction(l);
  endfor;
  resets_left := 1;
end;

-- L1 OPS

ruleset c: Cache; l: Line do

  rule "load miss"
    !link_reset[c] & l1[c][l].state = L1_I & isundefined(l1[c][l].op)
  ==>
  begin
    Acquire(c, l, ACQ_S, OP_LOAD);
  end;

  ruleset op: OpKind do
    rule "ownership miss"
      !link_reset[c] & op != OP_LOAD & isundefined(l1[c][l].op)
      & (l1[c][l].state = L1_I | l1[c][l].state = L1_S)
    ==>
    begin
      Acquire(c, l, ACQ_M, op);
    end;
  endruleset;

  rule "drain tag check"
    !link_reset[c] & Owner(l1[c][l].state) & !l1[c][l].pinned
    & isundefined(l1[c][l].op)
  ==>
  begin
    l1[c][l].pinned := true;
  end;

  ruleset v: Value do
    rule "drain data write"
      !link_reset[c] & l1[c][l].pinned
    ==>
    begin
      Write(c, l, v);
      l1[c][l].pinned := false;
    end;

    rule "amo hit"
      !link_reset[c] & Owner(l1[c][l].state) & isundefined(l1[c][l].op)
    ==>
    begin
      Write(c, l, v);
    end;

    rule "sc"
      !link_reset[c] & l1[c][l].reserved & Owner(l1[c][l].state)
    ==>
    begin
      Write(c, l, v);
      l1[c][l].reserved := false;
      l1[c][l].holdoff := false;
    end;
  endruleset;

  rule "lr hit"
    !link_reset[c] & Owner(l1[c][l].state) & isundefined(l1[c][l].op)
    & !l1[c][l].reserved
  ==>
  begin
    l1[c][l].reserved := true;
    l1[c][l].holdoff := true;
  end;

  rule "lr hold-off ends"
    !link_reset[c] & l1[c][l].holdoff
  ==>
  begin
    l1[c][l].holdoff := false;
  end;

  -- The op that missed runs once on the granted line.
  ruleset v: Value do
    rule "missing op uses line"
      !link_reset[c] & !isundefined(l1[c][l].op) & Readable(l1[c][l].state)
      & l1[c][l].state != L1_SM
    ==>
    begin
      switch l1[c][l].op
      case OP_LOAD:
      case OP_STORE:
        l1[c][l].pinned := true;
      case OP_AMO:
        Write(c, l, v);
      case OP_LR:
        l1[c][l].reserved := true;
        l1[c][l].holdoff := true;
      endswitch;
      undefine l1[c][l].op;
      l1[c][l].must_use := false;
    end;
  endruleset;

  rule "evict"
    !link_reset[c] & isundefined(l1[c][l].op) & !l1[c][l].pinned
    & (l1[c][l].state = L1_S | Owner(l1[c][l].state))
  ==>
  begin
    if l1[c][l].state = L1_M then
      Send(rel[c][l], REL_DATA);
      rel[c][l].data := l1[c][l].data;
    else
      Send(rel[c][l], REL);
    endif;
    undefine l1[c][l].data;
    l1[c][l].state := L1_RL;
    l1[c][l].reserved := false;
    l1[c][l].holdoff := false;
  end;

endruleset;

-- L1 RECEIVE

ruleset c: Cache; l: Line do

  rule "L1 takes grant beat"
    !link_reset[c] & !Empty(gnt[c][l])
  ==>
  var m: Msg;
  begin
    m := gnt[c][l];
    if l1[c][l].state != L1_IS & l1[c][l].state != L1_IM & l1[c][l].state != L1_SM then
      error "grant in a state without an acquire";
    endif;
    if m.kind != GNT_M & l1[c][l].state != L1_IS then
      error "shared grant for an ownership acquire";
    endif;

    if m.beats = 2 then
      gnt[c][l].beats := 1;
      l1[c][l].partial := true;
    else
      undefine gnt[c][l];
      l1[c][l].partial := false;
      l1[c][l].data := m.data;
      switch m.kind
      case GNT_S: l1[c][l].state := L1_S;
      case GNT_E: l1[c][l].state := L1_E;
      case GNT_M: l1[c][l].state := L1_M;
      endswitch;
      Send(gack[c][l], GACK);
      l1[c][l].must_use := HOLD_PROBE_AFTER_GRANT = 1;
    endif;
  end;

  rule "L1 takes probe"
    !link_reset[c] & !Empty(prb[c][l])
    & !l1[c][l].pinned & !l1[c][l].holdoff & !l1[c][l].must_use
    & !(HOLD_PROBE_ON_RELEASE = 1 & l1[c][l].state = L1_RL)
  ==>
  var to_s: boolean;
      had: L1State;
  begin
    to_s := prb[c][l].kind = PRB_TO_S;
    undefine prb[c][l];
    if l1[c][l].partial then
      error "probe between grant beats";
    endif;
    if !isundefined(l1[c][l].op) & Readable(l1[c][l].state) & l1[c][l].state != L1_SM then
      error "line lost before the missing op used it";
    endif;

    had := l1[c][l].state;
    switch l1[c][l].state
    case L1_I, L1_IS, L1_IM, L1_RL:
      had := L1_I;
    case L1_SM:
      had := L1_S;
      if !to_s then
        l1[c][l].state := L1_IM;
        undefine l1[c][l].data;
      endif;
    case L1_S, L1_E, L1_M:
      if to_s then
        l1[c][l].state := L1_S;
      else
        l1[c][l].state := L1_I;
      endif;
    endswitch;

    if had = L1_M then
      Send(pack[c][l], PACK_DATA);
      pack[c][l].data := l1[c][l].data;
    else
      Send(pack[c][l], PACK);
    endif;
    pack[c][l].had := had;

    if l1[c][l].state = L1_I then
      undefine l1[c][l].data;
    endif;
    l1[c][l].reserved := false;
  end;

  rule "L1 takes release-ack"
    !link_reset[c] & !Empty(rack[c][l])
  ==>
  begin
    undefine rack[c][l];
    if l1[c][l].state != L1_RL then
      error "release-ack without a release";
    endif;
    l1[c][l].state := L1_I;
  end;

endruleset;

-- L2

ruleset c: Cache; l: Line do

  rule "L2 takes acquire"
    !link_reset[c] & !Empty(acq[c][l]) & !home[l].busy
  ==>
  begin
    home[l].busy := true;
    home[l].requester := c;
    home[l].kind := acq[c][l].kind;
    undefine acq[c][l];
    for other: Cache do
      if other != c & home[l].dir[other] != DIR_I then
        if home[l].kind = ACQ_M then
          Send(prb[other][l], PRB_TO_I);
          home[l].wait_ack[other] := true;
        elsif home[l].dir[other] = DIR_O then
          Send(prb[other][l], PRB_TO_S);
          home[l].wait_ack[other] := true;
        endif;
      endif;
    endfor;
  end;

  rule "L2 takes probe-ack"
    !link_reset[c] & !Empty(pack[c][l])
  ==>
  var m: Msg;
  begin
    m := pack[c][l];
    undefine pack[c][l];
    if !home[l].wait_ack[c] then
      error "probe-ack without a probe";
    endif;
    home[l].wait_ack[c] := false;
    if m.kind = PACK_DATA then
      if home[l].dir[c] != DIR_O & !home[l].released[c] then
        error "probe-ack data from a cache that is not the owner";
      endif;
      home[l].mem := m.data;
    endif;
    if home[l].released[c] then
      home[l].released[c] := false;
      home[l].dir[c] := DIR_I;
    elsif home[l].kind = ACQ_S & m.had != L1_I then
      home[l].dir[c] := DIR_S;
    else
      home[l].dir[c] := DIR_I;
    endif;
  end;

  rule "L2 takes grant-ack"
    !link_reset[c] & !Empty(gack[c][l])
  ==>
  begin
    undefine gack[c][l];
    if PROBE_AFTER_GACK = 1 then
      if !home[l].busy | !home[l].granted | isundefined(home[l].requester) then
        error "grant-ack without a grant";
      endif;
      if home[l].requester != c then
        error "grant-ack from the wrong cache";
      endif;
      EndTransaction(l);
    endif;
  end;

  rule "L2 takes release"
    !link_reset[c] & !Empty(rel[c][l])
    & (RELEASE_WHILE_PROBING = 1
       | !exists other: Cache do home[l].wait_ack[other] endexists)
  ==>
  var m: Msg;
      probing: boolean;
  begin
    m := rel[c][l];
    undefine rel[c][l];
    probing := home[l].wait_ack[c];
    if home[l].dir[c] = DIR_I then
      error "release from a cache without the line";
    endif;
    if m.kind = REL_DATA then
      if home[l].dir[c] != DIR_O then
        error "release data from a cache that is not the owner";
      endif;
      home[l].mem := m.data;
    endif;
    home[l].dir[c] := DIR_I;
    home[l].released[c] := probing;
    Send(rack[c][l], RACK);
  end;

endruleset;

ruleset l: Line do

  rule "L2 grants"
    home[l].busy & !home[l].granted & !isundefined(home[l].requester)
    & !exists c: Cache do home[l].wait_ack[c] endexists
  ==>
  var r: Cache;
      sharers: boolean;
  begin
    r := home[l].requester;
    if home[l].mem != last_write[l] then
      error "L2 returns a stale value";
    endif;
    sharers := exists c: Cache do c != r & home[l].dir[c] != DIR_I endexists;
    if home[l].kind = ACQ_M then
      Send(gnt[r][l], GNT_M);
      home[l].dir[r] := DIR_O;
    elsif sharers then
      Send(gnt[r][l], GNT_S);
      home[l].dir[r] := DIR_S;
    else
      Send(gnt[r][l], GNT_E);
      home[l].dir[r] := DIR_O;
    endif;
    gnt[r][l].data := home[l].mem;
    gnt[r][l].beats := 2;
    if PROBE_AFTER_GACK = 1 then
      home[l].granted := true;
    else
      EndTransaction(l);
    endif;
  end;

  -- The requester was reset while its probes were out.
  rule "L2 ends aborted acquire"
    home[l].busy & isundefined(home[l].requester)
    & !exists c: Cache do home[l].wait_ack[c] endexists
  ==>
  begin
    EndTransaction(l);
  end;

endruleset;

-- LINK RESET

ruleset c: Cache do

  rule "LSU reset"
    !link_reset[c] & resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    for l: Line do
      -- Dirty data in this L1 dies with it, so the newest value is the L2's.
      if l1[c][l].state = L1_M | DirtyInFlight(c, l) then
        last_write[l] := home[l].mem;
      endif;
      ClearLine(l1[c][l]);
    endfor;
    if LINK_RESET_DROP = 1 then
      link_reset[c] := true;
    endif;
  end;

  rule "L2 acknowledges link reset"
    link_reset[c]
  ==>
  begin
    for l: Line do
      undefine acq[c][l];
      undefine gnt[c][l];
      undefine gack[c][l];
      undefine prb[c][l];
      undefine pack[c][l];
      undefine rel[c][l];
      undefine rack[c][l];
      home[l].dir[c] := DIR_I;
      home[l].wait_ack[c] := false;
      home[l].released[c] := false;
      if home[l].busy & !isundefined(home[l].requester) then
        if home[l].requester = c then
          if home[l].granted then
            EndTransaction(l);
          else
            undefine home[l].requester;
          endif;
        endif;
      endif;
    endfor;
    link_reset[c] := false;
  end;

endruleset;

-- PROPERTIES

invariant "single owner"
  forall l: Line do forall a: Cache do forall b: Cache do
    a != b & Owner(l1[a][l].state)
    -> !(Owner(l1[b][l].state) | Readable(l1[b][l].state))
  endforall endforall endforall;

invariant "load returns last write"
  forall l: Line do forall c: Cache do
    Readable(l1[c][l].state) -> l1[c][l].data = last_write[l]
  endforall endforall;

invariant "L2 holds last write when no copy is dirty"
  forall l: Line do
    (forall c: Cache do l1[c][l].state != L1_M & !DirtyInFlight(c, l) & !link_reset[c] endforall)
    -> home[l].mem = last_write[l]
  endforall;

invariant "directory covers every copy"
  forall l: Line do forall c: Cache do
    !link_reset[c]
    -> (Owner(l1[c][l].state) -> home[l].dir[c] = DIR_O)
       & (Readable(l1[c][l].state) -> home[l].dir[c] != DIR_I)
  endforall endforall;

liveness "quiescent"
  forall l: Line do
    !home[l].busy
    & forall c: Cache do
        !link_reset[c] & isundefined(l1[c][l].op)
        & (l1[c][l].state = L1_I | l1[c][l].state = L1_S
           | l1[c][l].state = L1_E | l1[c][l].state = L1_M)
        & Empty(acq[c][l]) & Empty(gnt[c][l]) & Empty(gack[c][l]) & Empty(prb[c][l])
        & Empty(pack[c][l]) & Empty(rel[c][l]) & Empty(rack[c][l])
      endforall
  endforall;

-- COVERAGE

cover "link reset with messages both ways" exists c: Cache do
  link_reset[c] & InFlightFrom(c) & InFlightTo(c) endexists;
cover "release taken while its probe-ack is due" exists c: Cache do exists l: Line do
  home[l].released[c] endexists endexists;
cover "release taken while its grant-ack is in flight" exists c: Cache do exists l: Line do
  !Empty(gack[c][l]) & !Empty(rack[c][l]) endexists endexists;
cover "probe held by release" exists c: Cache do exists l: Line do
  !Empty(prb[c][l]) & l1[c][l].state = L1_RL endexists endexists;
cover "probe held by pinned drain" exists c: Cache do exists l: Line do
  !Empty(prb[c][l]) & l1[c][l].pinned endexists endexists;
cover "probe held after grant" exists c: Cache do exists l: Line do
  !Empty(prb[c][l]) & l1[c][l].must_use endexists endexists;
cover "probe of reserved line" exists c: Cache do exists l: Line do
  !Empty(prb[c][l]) & l1[c][l].reserved endexists endexists;
cover "acquire waits for another cache's grant-ack"
  exists c: Cache do exists l: Line do
    !Empty(acq[c][l]) & home[l].granted & !isundefined(home[l].requester)
    & home[l].requester != c endexists endexists;
cover "probe meets upgrade" exists c: Cache do exists l: Line do
  !Empty(prb[c][l]) & l1[c][l].state = L1_SM endexists endexists;

cover "probe clears reservation after hold-off" exists c: Cache do exists l: Line do
  !Empty(prb[c][l]) & l1[c][l].reserved & !l1[c][l].holdoff endexists endexists;
