-- Ashtabula-TL tag lifecycle at message level

const
  TAGS: 2;
  GENS: 2;
  SESSIONS: 2;
  IDS: 1;
  DESTS: 1;
  REQS: 4;
  LOCALS: 2;
  VC_DEPTH: 3;
  TXQ_DEPTH: 3;
  HELD_DEPTH: 3;
  MARKERS: 2;
  RESETS: 0;
  FAILS: 1;
  DRAINS: 2;
  DUPS: 1;
  DROPS: 1;

  -- Each flag selects the corrected rule. Setting one to false brings back
  -- the rule as first planned, and the model then finds its counterexample.
  FIX_TX_ABORT: true;
  FIX_ALLOC_HEALTH: true;
  FIX_LATE_SESSION: true;
  FIX_SESSION_REUSE: true;

type
  Tag: 0..TAGS-1;
  Gen: 0..GENS-1;
  Session: 0..SESSIONS-1;
  Id: 0..IDS-1;
  Dest: 0..DESTS-1;
  ReqIndex: 0..REQS-1;
  ReqCount: 0..REQS;
  Token: 0..TAGS+LOCALS-1;
  Marker: 0..MARKERS-1;
  Kind: enum { READ, WRITE };
  LinkState: enum { FREE, PENDING, OUTSTANDING, QUARANTINED, ABORTED_UNSENT };
  Health: enum { HEALTHY, FAILED, DRAINING };
  WalkKind: enum { NO_WALK, ABORT_WALK, RELEASE_WALK };
  ReqState: enum { NOT_ISSUED, OPEN, DONE, RETURNED, ABANDONED };
  Outcome: enum { OKAY, NOT_SENT, TIMEOUT, DEST_ABORT, DEST_FAILED,
                  TAGS_QUARANTINED };
  MsgType: enum { M_REQ, M_MARKER, M_RSP, M_ANSWER };

  -- ghost record of one AXI request
  Request: record
    state: ReqState;
    id: Id;
  end;

  TagEntry: record
    link: LinkState;
    gen: Gen;
    dest: Dest;
    kind: Kind;
    req: ReqIndex;
  end;

  TokenEntry: record
    busy: boolean;
    done: boolean;
    req: ReqIndex;
  end;

  OrderList: record
    count: 0..TAGS+LOCALS;
    token: array [0..TAGS+LOCALS-1] of Token;
  end;

  TxEntry: record
    marker: boolean;
    tag: Tag;
    dest: Dest;
    number: Marker;
  end;

  -- one link message; req is ghost and never read by the design
  Message: record
    kind_of: MsgType;
    tag: Tag;
    gen: Gen;
    session: Session;
    node: Dest;
    kind: Kind;
    number: Marker;
    req: ReqIndex;
    copy: boolean;
  end;

  Channel: record
    count: 0..VC_DEPTH;
    msg: array [0..VC_DEPTH-1] of Message;
  end;

  HeldMarker: record
    number: Marker;
    session: Session;
    remaining: 0..HELD_DEPTH;
  end;

  DestState: record
    health: Health;
    walk: WalkKind;
    position: 0..TAGS;
    draining: boolean;
    number: Marker;
    next_number: 0..MARKERS;
  end;

var
  request: array [ReqIndex] of Request;
  issued: ReqCount;

  tag: array [Tag] of TagEntry;
  token: array [Token] of TokenEntry;
  free_count: 0..TAGS;
  free_list: array [0..TAGS-1] of Tag;
  order: array [Id] of OrderList;

  ingress_valid: boolean;
  ingress_req: ReqIndex;
  ingress_kind: Kind;
  ingress_dest: Dest;

  tx_count: 0..TXQ_DEPTH;
  tx_queue: array [0..TXQ_DEPTH-1] of TxEntry;

  dest: array [Dest] of DestState;

  session_valid: boolean;
  session: Session;
  previous_session: Session;
  used_under: array [Session] of array [Dest] of boolean;

  vc0: Channel;
  vc1: Channel;

  -- completer, one per destination node
  held_count: array [Dest] of 0..HELD_DEPTH;
  held: array [Dest] of array [0..HELD_DEPTH-1] of Message;
  marker_count: array [Dest] of 0..MARKERS;
  held_marker: array [Dest] of array [0..MARKERS-1] of HeldMarker;

  resets_left: 0..RESETS;
  fails_left: 0..FAILS;
  drains_left: 0..DRAINS;
  dups_left: 0..DUPS;
  drops_left: 0..DROPS;

-- completion and return

procedure Complete(t: Token; result: Outcome);
begin
  assert token[t].busy & !token[t].done "completion of a token that is idle or already done";
  assert request[token[t].req].state = OPEN "request completed twice";
  token[t].done := true;
  request[token[t].req].state := DONE;
end;

procedure ReleaseTag(t: Tag);
begin
  assert tag[t].link = FREE & !token[t].busy "release of a tag in use";
  for i: 0..TAGS-1 do
    if i < free_count then
      assert free_list[i] != t "tag pushed to the free list twice";
    end;
  end;
  free_list[free_count] := t;
  free_count := free_count + 1;
  undefine tag[t].dest;
  undefine tag[t].kind;
  undefine tag[t].req;
end;

function LocalFree(): boolean;
begin
  return exists l: TAGS..TAGS+LOCALS-1 do !token[l].busy end;
end;

procedure Append(id: Id; t: Token);
begin
  order[id].token[order[id].count] := t;
  order[id].count := order[id].count + 1;
end;

procedure CompleteLocally(r: ReqIndex; result: Outcome);
var
  found: boolean;
begin
  found := false;
  for l: TAGS..TAGS+LOCALS-1 do
    if !found & !token[l].busy then
      found := true;
      token[l].busy := true;
      token[l].done := false;
      token[l].req := r;
      Append(request[r].id, l);
      Complete(l, result);
    end;
  end;
  assert found "no local token";
end;

-- check and set in atl_ort

procedure Abort(t: Tag; cause: Outcome);
begin
  if tag[t].link = PENDING then
    tag[t].link := ABORTED_UNSENT;
    Complete(t, NOT_SENT);
  elsif tag[t].link = OUTSTANDING then
    tag[t].link := QUARANTINED;
    Complete(t, cause);
  end;
end;

-- link queues

procedure Push(var channel: Channel; m: Message);
begin
  channel.msg[channel.count] := m;
  channel.count := channel.count + 1;
end;

procedure Pop(var channel: Channel);
begin
  for i: 0..VC_DEPTH-2 do
    channel.msg[i] := channel.msg[i+1];
  end;
  undefine channel.msg[VC_DEPTH-1];
  channel.count := channel.count - 1;
end;

procedure PopTx();
begin
  for i: 0..TXQ_DEPTH-2 do
    tx_queue[i] := tx_queue[i+1];
  end;
  undefine tx_queue[TXQ_DEPTH-1];
  tx_count := tx_count - 1;
end;

-- a response or answer for this request is still on its way
function InFlight(r: ReqIndex): boolean;
begin
  for i: 0..VC_DEPTH-1 do
    if i < vc0.count then
      if vc0.msg[i].kind_of = M_REQ & vc0.msg[i].req = r then return true; end;
    end;
    if i < vc1.count then
      if vc1.msg[i].kind_of = M_RSP & vc1.msg[i].req = r then return true; end;
    end;
  end;
  for d: Dest do
    for i: 0..HELD_DEPTH-1 do
      if i < held_count[d] then
        if held[d][i].req = r then return true; end;
      end;
    end;
  end;
  return false;
end;

function Open(r: ReqIndex): boolean;
begin
  return request[r].state = OPEN | request[r].state = DONE;
end;

procedure StartAbortWalk(d: Dest);
begin
  dest[d].walk := ABORT_WALK;
  dest[d].position := 0;
end;

startstate
begin
  for r: ReqIndex do
    request[r].state := NOT_ISSUED;
    undefine request[r].id;
  end;
  issued := 0;

  for t: Tag do
    tag[t].link := FREE;
    tag[t].gen := 0;
    undefine tag[t].dest;
    undefine tag[t].kind;
    undefine tag[t].req;
    free_list[t] := t;
  end;
  free_count := TAGS;
  for t: Token do
    token[t].busy := false;
    undefine token[t].done;
    undefine token[t].req;
  end;
  for id: Id do
    order[id].count := 0;
    undefine order[id].token;
  end;

  ingress_valid := false;
  undefine ingress_req;
  undefine ingress_kind;
  undefine ingress_dest;

  tx_count := 0;
  undefine tx_queue;

  for d: Dest do
    dest[d].health := HEALTHY;
    dest[d].walk := NO_WALK;
    undefine dest[d].position;
    dest[d].draining := false;
    undefine dest[d].number;
    dest[d].next_number := 0;
    held_count[d] := 0;
    undefine held[d];
    marker_count[d] := 0;
    undefine held_marker[d];
  end;

  session_valid := false;
  undefine session;
  undefine previous_session;
  for s: Session do
    for d: Dest do
      used_under[s][d] := false;
    end;
  end;

  vc0.count := 0;
  undefine vc0.msg;
  vc1.count := 0;
  undefine vc1.msg;

  resets_left := RESETS;
  fails_left := FAILS;
  drains_left := DRAINS;
  dups_left := DUPS;
  drops_left := DROPS;
end;

-- AXI request, checks and health stage

ruleset id: Id; kind: Kind; d: Dest do
  rule "accept"
    issued < REQS & !ingress_valid & (dest[d].health = HEALTHY | LocalFree())
  ==>
  begin
    request[issued].state := OPEN;
    request[issued].id := id;
    if dest[d].health != HEALTHY then
      CompleteLocally(issued, DEST_FAILED);
    else
      ingress_valid := true;
      ingress_req := issued;
      ingress_kind := kind;
      ingress_dest := d;
    end;
    issued := issued + 1;
  end;
end;

-- allocation stage

-- We assume that a duplicate reaches us before its tag's generation wraps.
-- No generation width can catch a duplicate held longer than that, so the
-- allocation waits here instead, which keeps the rest of the model exact.
function CopyWouldMatch(t: Tag): boolean;
begin
  return exists i: 0..VC_DEPTH-1 do
    i < vc1.count & vc1.msg[i].kind_of = M_RSP & vc1.msg[i].copy
    & vc1.msg[i].tag = t & vc1.msg[i].gen = (tag[t].gen + 1) % GENS
  end;
end;

function CanAllocate(): boolean;
begin
  if FIX_ALLOC_HEALTH & dest[ingress_dest].health != HEALTHY then
    return LocalFree();
  end;
  if free_count > 0 then
    return tx_count < TXQ_DEPTH & !CopyWouldMatch(free_list[0]);
  end;
  -- every tag in use is quarantined, so nothing will come back
  return LocalFree() & forall t: Tag do tag[t].link = QUARANTINED end;
end;

rule "allocate"
  ingress_valid & CanAllocate()
==>
var
  t: Tag;
begin
  if FIX_ALLOC_HEALTH & dest[ingress_dest].health != HEALTHY then
    CompleteLocally(ingress_req, DEST_FAILED);
  elsif free_count > 0 then
    t := free_list[0];
    for i: 0..TAGS-2 do
      if i + 1 < free_count then free_list[i] := free_list[i+1]; end;
    end;
    undefine free_list[free_count-1];
    free_count := free_count - 1;

    tag[t].link := PENDING;
    tag[t].gen := (tag[t].gen + 1) % GENS;
    tag[t].dest := ingress_dest;
    tag[t].kind := ingress_kind;
    tag[t].req := ingress_req;
    token[t].busy := true;
    token[t].done := false;
    token[t].req := ingress_req;
    Append(request[ingress_req].id, t);

    tx_queue[tx_count].marker := false;
    tx_queue[tx_count].tag := t;
    tx_queue[tx_count].dest := ingress_dest;
    undefine tx_queue[tx_count].number;
    tx_count := tx_count + 1;
  else
    CompleteLocally(ingress_req, TAGS_QUARANTINED);
  end;
  ingress_valid := false;
  undefine ingress_req;
  undefine ingress_kind;
  undefine ingress_dest;
end;

-- TX stage

rule "tx discard unsent"
  tx_count > 0 & !tx_queue[0].marker
  & tag[tx_queue[0].tag].link = ABORTED_UNSENT
==>
var
  t: Tag;
begin
  t := tx_queue[0].tag;
  PopTx();
  tag[t].link := FREE;
  if !token[t].busy then ReleaseTag(t); end;
end;

rule "tx discard failed destination"
  tx_count > 0 & !tx_queue[0].marker
  & tag[tx_queue[0].tag].link = PENDING
  & dest[tx_queue[0].dest].health = FAILED
==>
var
  t: Tag;
begin
  t := tx_queue[0].tag;
  if FIX_TX_ABORT then
    Abort(t, DEST_ABORT);
  end;
  PopTx();
  tag[t].link := FREE;
  if !token[t].busy then ReleaseTag(t); end;
end;

rule "tx send request"
  tx_count > 0 & !tx_queue[0].marker
  & tag[tx_queue[0].tag].link = PENDING
  & dest[tx_queue[0].dest].health != FAILED
  & session_valid & vc0.count < VC_DEPTH
==>
var
  t: Tag;
  m: Message;
begin
  t := tx_queue[0].tag;
  tag[t].link := OUTSTANDING;
  undefine m;
  m.kind_of := M_REQ;
  m.tag := t;
  m.gen := tag[t].gen;
  m.session := session;
  m.node := tag[t].dest;
  m.kind := tag[t].kind;
  m.req := tag[t].req;
  m.copy := false;
  Push(vc0, m);
  used_under[session][tag[t].dest] := true;
  PopTx();
end;

rule "tx send marker"
  tx_count > 0 & tx_queue[0].marker & session_valid & vc0.count < VC_DEPTH
==>
var
  m: Message;
begin
  undefine m;
  m.kind_of := M_MARKER;
  m.session := session;
  m.node := tx_queue[0].dest;
  m.number := tx_queue[0].number;
  Push(vc0, m);
  used_under[session][tx_queue[0].dest] := true;
  PopTx();
end;

-- timeouts

ruleset t: Tag do
  rule "timeout"
    tag[t].link = PENDING | tag[t].link = OUTSTANDING
  ==>
  begin
    Abort(t, TIMEOUT);
  end;
end;

-- destination health and walks

ruleset d: Dest do
  rule "destination fails"
    fails_left > 0 & dest[d].health = HEALTHY
  ==>
  begin
    fails_left := fails_left - 1;
    dest[d].health := FAILED;
    StartAbortWalk(d);
  end;

  rule "walk step"
    dest[d].walk != NO_WALK
  ==>
  var
    t: Tag;
  begin
    if dest[d].position = TAGS then
      if dest[d].walk = RELEASE_WALK then
        dest[d].health := HEALTHY;
        dest[d].draining := false;
        undefine dest[d].number;
      end;
      dest[d].walk := NO_WALK;
      undefine dest[d].position;
    else
      t := dest[d].position;
      if dest[d].walk = ABORT_WALK then
        if (tag[t].link = PENDING | tag[t].link = OUTSTANDING) & tag[t].dest = d then
          Abort(t, DEST_ABORT);
        end;
      else
        if tag[t].link = QUARANTINED & tag[t].dest = d then
          assert !InFlight(tag[t].req) "tag released from quarantine while its response is still to come";
          tag[t].link := FREE;
          if !token[t].busy then ReleaseTag(t); end;
        end;
      end;
      dest[d].position := dest[d].position + 1;
    end;
  end;

  rule "software starts drain"
    dest[d].health = FAILED & dest[d].walk = NO_WALK & drains_left > 0
    & dest[d].next_number < MARKERS & tx_count < TXQ_DEPTH
  ==>
  begin
    drains_left := drains_left - 1;
    dest[d].health := DRAINING;
    dest[d].draining := true;
    dest[d].number := dest[d].next_number;
    dest[d].next_number := dest[d].next_number + 1;
    tx_queue[tx_count].marker := true;
    undefine tx_queue[tx_count].tag;
    tx_queue[tx_count].dest := d;
    tx_queue[tx_count].number := dest[d].number;
    tx_count := tx_count + 1;
  end;

  rule "drain timeout"
    dest[d].health = DRAINING & dest[d].walk = NO_WALK
  ==>
  begin
    dest[d].health := FAILED;
    dest[d].draining := false;
    undefine dest[d].number;
    StartAbortWalk(d);
  end;
end;

-- response path

rule "receive response"
  vc1.count > 0 & vc1.msg[0].kind_of = M_RSP
==>
var
  m: Message;
  t: Tag;
  same_session: boolean;
begin
  m := vc1.msg[0];
  Pop(vc1);
  t := m.tag;
  same_session := session_valid & m.session = session;

  -- claim, late release, or drop as stale, duplicate or malformed
  if tag[t].link = OUTSTANDING & tag[t].gen = m.gen & same_session
     & tag[t].dest = m.node then
    assert m.req = tag[t].req "response delivered against another request";
    tag[t].link := FREE;
    Complete(t, OKAY);
  elsif tag[t].link = QUARANTINED & tag[t].gen = m.gen & tag[t].dest = m.node
        & (same_session | !FIX_LATE_SESSION) then
    assert m.req = tag[t].req "late response of another request released a tag";
    tag[t].link := FREE;
    if !token[t].busy then ReleaseTag(t); end;
  end;
end;

rule "receive drain answer"
  vc1.count > 0 & vc1.msg[0].kind_of = M_ANSWER
==>
var
  m: Message;
  d: Dest;
begin
  m := vc1.msg[0];
  Pop(vc1);
  d := m.node;

  -- an answer to a drain that timed out, or from before a reset, is dropped
  if dest[d].health = DRAINING & dest[d].walk = NO_WALK & dest[d].draining
     & m.number = dest[d].number & session_valid & m.session = session then
    dest[d].walk := RELEASE_WALK;
    dest[d].position := 0;
    for s: Session do
      if s != session then used_under[s][d] := false; end;
    end;
  end;
end;

-- AXI return in per-ID order

ruleset id: Id do
  rule "return"
    order[id].count > 0 & token[order[id].token[0]].done
  ==>
  var
    t: Token;
    r: ReqIndex;
  begin
    t := order[id].token[0];
    r := token[t].req;
    assert request[r].state = DONE "returned request is not done";
    assert forall q: ReqIndex do
      q >= r | request[q].state = NOT_ISSUED | request[q].id != id
      | request[q].state = RETURNED | request[q].state = ABANDONED
    end "same-ID requests returned out of order";
    request[r].state := RETURNED;

    for i: 0..TAGS+LOCALS-2 do
      if i + 1 < order[id].count then
        order[id].token[i] := order[id].token[i+1];
      else
        undefine order[id].token[i];
      end;
    end;
    undefine order[id].token[TAGS+LOCALS-1];
    order[id].count := order[id].count - 1;

    token[t].busy := false;
    undefine token[t].done;
    undefine token[t].req;
    if t < TAGS then
      if tag[t].link = FREE then ReleaseTag(t); end;
    end;
  end;
end;

-- completer

ruleset d: Dest do
  rule "completer takes request"
    vc0.count > 0 & vc0.msg[0].node = d & vc0.msg[0].kind_of = M_REQ
    & held_count[d] < HELD_DEPTH
  ==>
  begin
    held[d][held_count[d]] := vc0.msg[0];
    held_count[d] := held_count[d] + 1;
    Pop(vc0);
  end;

  rule "completer takes marker"
    vc0.count > 0 & vc0.msg[0].node = d & vc0.msg[0].kind_of = M_MARKER
    & marker_count[d] < MARKERS
  ==>
  begin
    held_marker[d][marker_count[d]].number := vc0.msg[0].number;
    held_marker[d][marker_count[d]].session := vc0.msg[0].session;
    held_marker[d][marker_count[d]].remaining := held_count[d];
    marker_count[d] := marker_count[d] + 1;
    Pop(vc0);
  end;

  ruleset i: 0..HELD_DEPTH-1; duplicate: boolean do
    rule "completer responds"
      i < held_count[d]
      & forall j: 0..HELD_DEPTH-1 do
          j >= i | held[d][j].kind != held[d][i].kind
        end
      & (duplicate -> dups_left > 0)
      & vc1.count + (duplicate ? 2 : 1) <= VC_DEPTH
    ==>
    var
      m: Message;
    begin
      m := held[d][i];
      m.kind_of := M_RSP;
      m.copy := false;
      Push(vc1, m);
      if duplicate then
        m.copy := true;
        Push(vc1, m);
        dups_left := dups_left - 1;
      end;
      for j: 0..HELD_DEPTH-2 do
        if j >= i then held[d][j] := held[d][j+1]; end;
      end;
      undefine held[d][HELD_DEPTH-1];
      held_count[d] := held_count[d] - 1;
      for k: 0..MARKERS-1 do
        if k < marker_count[d] then
          if held_marker[d][k].remaining > 0 then
            held_marker[d][k].remaining := held_marker[d][k].remaining - 1;
          end;
        end;
      end;
    end;

    rule "completer goes silent on a request"
      i < held_count[d] & drops_left > 0 & !duplicate
    ==>
    begin
      drops_left := drops_left - 1;
      for j: 0..HELD_DEPTH-2 do
        if j >= i then held[d][j] := held[d][j+1]; end;
      end;
      undefine held[d][HELD_DEPTH-1];
      held_count[d] := held_count[d] - 1;
    end;
  end;

  rule "completer answers marker"
    marker_count[d] > 0 & held_marker[d][0].remaining = 0 & vc1.count < VC_DEPTH
  ==>
  var
    m: Message;
  begin
    undefine m;
    m.kind_of := M_ANSWER;
    m.node := d;
    m.number := held_marker[d][0].number;
    m.session := held_marker[d][0].session;
    Push(vc1, m);
    for k: 0..MARKERS-2 do
      held_marker[d][k] := held_marker[d][k+1];
    end;
    undefine held_marker[d][MARKERS-1];
    marker_count[d] := marker_count[d] - 1;
  end;
end;

-- reset and session

rule "reset"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  for r: ReqIndex do
    if Open(r) then request[r].state := ABANDONED; end;
  end;
  for t: Tag do
    tag[t].link := FREE;
    tag[t].gen := 0;
    undefine tag[t].dest;
    undefine tag[t].kind;
    undefine tag[t].req;
    free_list[t] := t;
  end;
  free_count := TAGS;
  for t: Token do
    token[t].busy := false;
    undefine token[t].done;
    undefine token[t].req;
  end;
  for id: Id do
    order[id].count := 0;
    undefine order[id].token;
  end;
  ingress_valid := false;
  undefine ingress_req;
  undefine ingress_kind;
  undefine ingress_dest;
  tx_count := 0;
  undefine tx_queue;
  for d: Dest do
    dest[d].health := HEALTHY;
    dest[d].walk := NO_WALK;
    undefine dest[d].position;
    dest[d].draining := false;
    undefine dest[d].number;
    dest[d].next_number := 0;
  end;
  if session_valid then previous_session := session; end;
  session_valid := false;
  undefine session;
end;

ruleset s: Session do
  rule "software writes session"
    !session_valid
    & (isundefined(previous_session) | s != previous_session)
    & (!FIX_SESSION_REUSE | forall d: Dest do !used_under[s][d] end)
  ==>
  begin
    session_valid := true;
    session := s;
  end;
end;

-- nothing left to do
rule "quiescent"
  !ingress_valid & forall r: ReqIndex do !Open(r) end
==>
begin
end;

invariant "free list holds exactly the idle tags"
  forall t: Tag do
    (tag[t].link = FREE & !token[t].busy)
    = exists i: 0..TAGS-1 do i < free_count & free_list[i] = t end
  end;

invariant "an open tag token has an owner that will complete it"
  forall t: Tag do
    (token[t].busy & !token[t].done)
    -> (tag[t].link = PENDING | tag[t].link = OUTSTANDING)
  end;

invariant "TX head is pending or aborted"
  tx_count > 0 & !tx_queue[0].marker
  -> (tag[tx_queue[0].tag].link = PENDING
      | tag[tx_queue[0].tag].link = ABORTED_UNSENT);
