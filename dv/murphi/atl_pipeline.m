-- Ashtabula-TL allocation, atl_ort and atl_rob, cycle by cycle

const
  TAGS: 2;
  LOCALS: 1;

  -- A tag is sent again only after its response has come back, so the
  -- generation never decides a claim here and one value is enough.
  GENS: 1;
  TOKENS: TAGS + LOCALS;
  SLOTS: 2;
  RELEASE_DELAY: 1;
  DESTS: 1;
  WRITES: false;
  TIMEOUTS: true;
  DRAINS: true;

  -- Each flag selects the corrected rule. Setting one to false brings back
  -- the rule as first planned, and the model then finds its counterexample.
  FIX_TX_ABORT: true;
  FIX_CLEAR_MARK: true;
  FIX_NEXT_FORWARD: true;
  FIX_APPEND_POP: true;
  FIX_WALK_OWNS_HEAD: true;
  FIX_WRITE_FORWARD: true;
  FIX_WRITE_MERGE: true;
  FIX_LOOKUP_FORWARD: true;
  FIX_FRESH_SELECT: true;
  FIX_HEAD_FRESH: true;
  FIX_RETURN_AND_ALLOC: true;

type
  Tag: 0..TAGS-1;
  Token: 0..TOKENS-1;
  Local: 0..LOCALS-1;
  Gen: 0..GENS-1;
  Kind: enum { READ, WRITE };
  Link: enum { FREE, PENDING, OUTSTANDING, QUARANTINED, ABORTED_UNSENT };
  Health: enum { HEALTHY, FAILED, DRAINING };
  WalkKind: enum { ABORT_WALK, RELEASE_WALK };
  WalkPhase: enum { WALK_FREE, WALK_WAIT, WALK_PASS, WALK_END };
  LaneKind: enum { LANE_TIMEOUT, LANE_DEST, LANE_RELEASE };
  Arrival: enum { NO_ARRIVAL, ARRIVE_READ, ARRIVE_WRITE };
  Decision: enum { WAIT, LINK_TAG, LOCAL_DEST_FAILED, LOCAL_TAGS_QUARANTINED };

  -- Destination 0 can fail. Destination 1 stays HEALTHY, so that two
  -- requests in a row can need different lookup answers.
  Dest: 0..1;

  -- A response input of TAGS means none. An event below TAGS makes that
  -- tag's timer entry due, TAGS is none, TAGS+1 fails destination 0,
  -- TAGS+2 starts its drain and TAGS+3 delivers the drain answer.
  Response: 0..TAGS;
  Event: 0..TAGS+3;

var
  -- ingress allocation stage and the credits kept there
  s4_valid: boolean;
  s4_kind: Kind;
  s4_dest: Dest;
  s4_fresh: boolean;
  local_free: array [Local] of boolean;
  rsv_count: 0..SLOTS;

  -- registered lookup answers of the health manager
  answer_alloc_next: Health;
  answer_alloc: Health;
  answer_tx_next: Health;
  answer_tx: Health;

  -- atl_ort
  link: array [Tag] of Link;
  busy: array [Tag] of boolean;
  gen: array [Tag] of Gen;
  kind: array [Tag] of Kind;
  dest: array [Tag] of Dest;
  free_count: 0..TAGS;
  free_list: array [0..TAGS-1] of Tag;
  release_pending: array [Tag] of boolean;

  -- request queue, pre-head and head registers, and the remote node
  tx_count: 0..TAGS;
  tx_queue: array [0..TAGS-1] of Tag;
  pre_valid: boolean;
  pre_tag: Tag;
  pre_dest: Dest;
  tx_head_valid: boolean;
  tx_head_tag: Tag;
  tx_head_dest: Dest;
  tx_head_fresh: boolean;
  remote_valid: array [Tag] of boolean;
  remote_gen: array [Tag] of Gen;

  -- matcher data stage
  match_valid: boolean;
  match_tag: Tag;

  -- timeout engine: write register, timer RAM, read, judge and mark stages,
  -- maps and lanes. A timer word holds one entry here, and an entry is only
  -- due or not, with a ghost copy of the request's own state beside it.
  write_valid: boolean;
  write_tag: Tag;
  timer_due: array [Tag] of boolean;
  due: array [Tag] of boolean;
  sweep_position: Tag;
  timer_read_valid: boolean;
  timer_read_tag: Tag;
  timer_read_due: boolean;
  forward_hit: boolean;
  mark_valid: boolean;
  mark_tag: Tag;
  mark_due: boolean;
  mark_walk: boolean;
  expired: array [Tag] of boolean;
  walk_map: array [Tag] of boolean;
  lane_valid: array [Kind] of boolean;
  lane_tag: array [Kind] of Tag;
  lane_kind: array [Kind] of LaneKind;

  -- one walk slot and the health manager
  walk_phase: WalkPhase;
  walk_kind: WalkKind;
  walk_done: boolean;
  walk_done_kind: WalkKind;
  health: Health;

  -- atl_rob, one ID, channel R for reads and B for writes
  done: array [Token] of boolean;
  aborted: array [Token] of boolean;
  local_busy: array [Local] of boolean;
  local_kind: array [Local] of Kind;
  head_valid: array [Kind] of boolean;
  head: array [Kind] of Token;
  tail: array [Kind] of Token;
  next_ram: array [Kind] of array [Token] of Token;
  ram_out: array [Kind] of Token;
  ready_valid: array [Kind] of boolean;
  ready_token: array [Kind] of Token;
  urgent_valid: array [Kind] of boolean;
  urgent_token: array [Kind] of Token;
  engine_valid: array [Kind] of boolean;
  engine_token: array [Kind] of Token;
  engine_walk: array [Kind] of boolean;

  -- return ports to the ingress
  release_q: array [0..RELEASE_DELAY-1] of boolean;
  local_return_valid: array [Kind] of boolean;
  local_return_index: array [Kind] of Local;

  -- ghost: allocation order per channel, and tokens owned by a queue or engine
  order_count: array [Kind] of 0..TOKENS;
  order: array [Kind] of array [0..TOKENS-1] of Token;
  taken: array [Token] of boolean;

function Live(t: Tag): boolean;
begin
  return link[t] = PENDING | link[t] = OUTSTANDING;
end;

function Idle(t: Tag): boolean;
begin
  return link[t] = FREE & !busy[t];
end;

function InFreeList(t: Tag): boolean;
begin
  return exists i: 0..TAGS-1 do i < free_count & free_list[i] = t end;
end;

function DestState(d: Dest): Health;
begin
  if d = 0 then return health; end;
  return HEALTHY;
end;

function WalkAbortBit(t: Tag): boolean;
begin
  if !walk_map[t] then return false; end;
  return walk_kind = ABORT_WALK;
end;

function WalkReleaseBit(t: Tag): boolean;
begin
  if !walk_map[t] then return false; end;
  return walk_kind = RELEASE_WALK;
end;

-- offered to a lane only while still in the marked state
function Candidate(t: Tag): boolean;
begin
  return ((expired[t] | WalkAbortBit(t)) & Live(t))
         | (WalkReleaseBit(t) & link[t] = QUARANTINED);
end;

function AnyCandidate(): boolean;
begin
  return exists t: Tag do Candidate(t) end;
end;

-- walks run for destination 0 only
function WalkKeep(t: Tag): boolean;
begin
  if walk_kind = RELEASE_WALK then
    if link[t] != QUARANTINED then return false; end;
  elsif !Live(t) then
    return false;
  end;
  return dest[t] = 0;
end;

function RemoteIdle(): boolean;
begin
  for t: Tag do
    if remote_valid[t] then
      if dest[t] = 0 then return false; end;
    end;
  end;
  return true;
end;

function CanDrainStart(): boolean;
begin
  return health = FAILED & walk_phase = WALK_FREE & !walk_done;
end;

function CanDrainAnswer(): boolean;
begin
  return health = DRAINING & walk_phase = WALK_FREE & !walk_done & RemoteIdle();
end;

function LocalAvailable(): boolean;
begin
  return exists l: Local do local_free[l] end;
end;

-- allocation stage, from the registers at the start of the cycle
function AllocationDecision(): Decision;
var
  state: Health;
begin
  if s4_fresh & FIX_FRESH_SELECT then
    state := answer_alloc_next;
  else
    state := answer_alloc;
  end;
  if state != HEALTHY then
    if LocalAvailable() then return LOCAL_DEST_FAILED; end;
    return WAIT;
  end;
  if free_count > 0 then
    if s4_kind = WRITE | rsv_count > 0 then return LINK_TAG; end;
    return WAIT;
  end;
  if forall t: Tag do link[t] = QUARANTINED end then
    if LocalAvailable() then return LOCAL_TAGS_QUARANTINED; end;
  end;
  return WAIT;
end;

function S4Takes(): boolean;
begin
  if !s4_valid then return true; end;
  return AllocationDecision() != WAIT;
end;

function HeadFailed(): boolean;
begin
  if tx_head_fresh & FIX_HEAD_FRESH then return answer_tx_next = FAILED; end;
  return answer_tx = FAILED;
end;

function EngineActive(k: Kind): boolean;
begin
  if !engine_valid[k] then return false; end;
  return !engine_walk[k] | done[engine_token[k]];
end;

function ReservedSlots(): 0..TAGS;
var
  count: 0..TAGS;
begin
  count := 0;
  for t: Tag do
    if busy[t] then
      if kind[t] = READ then count := count + 1; end;
    end;
  end;
  return count;
end;

function ReturnsQuiet(): boolean;
begin
  return (forall i: 0..RELEASE_DELAY-1 do !release_q[i] end)
         & (forall k: Kind do !local_return_valid[k] end);
end;

startstate
begin
  -- The destination fields are data flops without reset. They stay undefined
  -- while their stage is empty, except where a flag makes a lookup read them,
  -- and then they power up as destination 1.
  s4_valid := false;
  undefine s4_kind;
  s4_fresh := false;
  if FIX_FRESH_SELECT then undefine s4_dest; else s4_dest := 1; end;
  for l: Local do
    local_free[l] := true;
    local_busy[l] := false;
    undefine local_kind[l];
  end;
  rsv_count := SLOTS;
  answer_alloc_next := HEALTHY;
  answer_alloc := HEALTHY;
  answer_tx_next := HEALTHY;
  answer_tx := HEALTHY;
  pre_valid := false;
  undefine pre_tag;
  tx_head_valid := false;
  undefine tx_head_tag;
  tx_head_fresh := false;
  if FIX_HEAD_FRESH then
    undefine pre_dest;
    undefine tx_head_dest;
  else
    pre_dest := 1;
    tx_head_dest := 1;
  end;
  for i: 0..RELEASE_DELAY-1 do release_q[i] := false; end;

  for t: Tag do
    link[t] := FREE;
    busy[t] := false;
    gen[t] := 0;
    undefine kind[t];
    undefine dest[t];
    free_list[t] := t;
    release_pending[t] := false;
    remote_valid[t] := false;
    undefine remote_gen[t];
    -- the timer RAM is not reset, and an unknown entry may look due
    timer_due[t] := true;
    due[t] := false;
    expired[t] := false;
    walk_map[t] := false;
  end;
  free_count := TAGS;
  tx_count := 0;
  undefine tx_queue;
  match_valid := false;
  undefine match_tag;
  write_valid := false;
  undefine write_tag;
  sweep_position := 0;
  timer_read_valid := false;
  undefine timer_read_tag;
  undefine timer_read_due;
  undefine forward_hit;
  mark_valid := false;
  undefine mark_tag;
  undefine mark_due;
  undefine mark_walk;
  walk_phase := WALK_FREE;
  undefine walk_kind;
  walk_done := false;
  undefine walk_done_kind;
  health := HEALTHY;
  for x: Token do
    done[x] := false;
    undefine aborted[x];
    taken[x] := false;
  end;
  for k: Kind do
    local_return_valid[k] := false;
    undefine local_return_index[k];
    lane_valid[k] := false;
    undefine lane_tag[k];
    undefine lane_kind[k];
    head_valid[k] := false;
    undefine head[k];
    undefine tail[k];
    undefine next_ram[k];
    undefine ram_out[k];
    ready_valid[k] := false;
    undefine ready_token[k];
    urgent_valid[k] := false;
    undefine urgent_token[k];
    engine_valid[k] := false;
    undefine engine_token[k];
    undefine engine_walk[k];
    order_count[k] := 0;
    undefine order[k];
  end;
end;

ruleset arrive: Arrival; arrive_dest: Dest; response: Response; event: Event;
        credit: boolean; ready: boolean; lanes_go: boolean do
rule "cycle"
  (WRITES | arrive != ARRIVE_WRITE)
  & (arrive != NO_ARRIVAL | arrive_dest = 0) & arrive_dest < DESTS
  & (response = TAGS | remote_valid[response])
  & (!ready | EngineActive(READ) | EngineActive(WRITE))
  & (!credit | tx_head_valid & link[tx_head_tag] = PENDING & !HeadFailed())
  & (event >= TAGS | TIMEOUTS & Live(event) & !due[event] & !(write_valid & write_tag = event))
  & (event != TAGS+1 | health = HEALTHY)
  & (event != TAGS+2 | DRAINS & CanDrainStart())
  & (event != TAGS+3 | CanDrainAnswer())
  & (!lanes_go | AnyCandidate())
  & (arrive = NO_ARRIVAL | S4Takes())
==>
var
  -- health changes and lookups
  health_next: Health;
  seen: Health;
  lookup_alloc_next: Health;
  lookup_alloc: Health;
  lookup_tx_next: Health;
  lookup_tx: Health;

  -- ingress
  decision: Decision;
  s4_leaves: boolean;
  s4_loads: boolean;
  head_leaves: boolean;
  head_loads: boolean;
  pre_loads: boolean;
  local_index: Local;
  picked: boolean;
  read_released: boolean;
  link_read: boolean;

  -- events seen by atl_ort this cycle
  allocate: boolean;
  alloc_tag: Tag;
  alloc_kind: Kind;
  local_append: boolean;
  claim: array [Tag] of boolean;
  late: array [Tag] of boolean;
  grant: array [Tag] of boolean;
  discard: array [Tag] of boolean;
  lane_abort: array [Tag] of boolean;
  abort_kind: array [Tag] of LaneKind;
  drain_release: array [Tag] of boolean;
  return_done: array [Tag] of boolean;
  new_link: Link;
  new_busy: boolean;
  write_done: array [Token] of boolean;
  abort_done: array [Token] of boolean;
  -- timeout engine
  lane_out: array [Kind] of boolean;
  out_tag: array [Kind] of Tag;
  out_kind: array [Kind] of LaneKind;
  emit_clear: array [Tag] of boolean;
  offered: boolean;
  set_due: boolean;
  set_walk: boolean;
  walk_finished: boolean;
  pass_start: boolean;
  pass_end: boolean;
  sweeping: boolean;
  sweep_run: boolean;
  entry_due: boolean;
  h: Tag;

  -- engines and lists
  active: array [Kind] of boolean;
  accept: array [Kind] of boolean;
  popped_last: array [Kind] of boolean;
  walk_on: array [Kind] of boolean;
  next_head_valid: array [Kind] of boolean;
  next_head: array [Kind] of Token;
  read_valid: array [Kind] of boolean;
  read_address: array [Kind] of Token;
  append_valid: array [Kind] of boolean;
  append_token: array [Kind] of Token;
  start_valid: array [Kind] of boolean;
  start_token: array [Kind] of Token;
  ret_token: array [Kind] of Token;
  x: Token;
  push: boolean;
  released: boolean;
  wrote_free: boolean;
begin
  -- destination 0 after this cycle's changes, forwarded into every lookup
  health_next := health;
  if walk_done then
    if walk_done_kind = RELEASE_WALK then health_next := HEALTHY; end;
  end;
  if event = TAGS+1 then
    health_next := FAILED;
  elsif event = TAGS+2 then
    health_next := DRAINING;
  end;
  seen := FIX_LOOKUP_FORWARD ? health_next : health;

  -- lookups from the destination fields as they are in this cycle
  if arrive = NO_ARRIVAL then undefine lookup_alloc_next;
  elsif arrive_dest = 0 then lookup_alloc_next := seen; else lookup_alloc_next := HEALTHY; end;
  if isundefined(s4_dest) then undefine lookup_alloc;
  elsif s4_dest = 0 then lookup_alloc := seen; else lookup_alloc := HEALTHY; end;
  if isundefined(pre_dest) then undefine lookup_tx_next;
  elsif pre_dest = 0 then lookup_tx_next := seen; else lookup_tx_next := HEALTHY; end;
  if isundefined(tx_head_dest) then undefine lookup_tx;
  elsif tx_head_dest = 0 then lookup_tx := seen; else lookup_tx := HEALTHY; end;

  -- release queue into the free list, one write port
  wrote_free := false;
  for t: Tag do
    if !wrote_free & release_pending[t] then
      free_list[free_count] := t;
      free_count := free_count + 1;
      release_pending[t] := false;
      wrote_free := true;
    end;
  end;

  for t: Tag do
    claim[t] := false;
    late[t] := false;
    grant[t] := false;
    discard[t] := false;
    lane_abort[t] := false;
    drain_release[t] := false;
    return_done[t] := false;
  end;
  for y: Token do
    write_done[y] := false;
    abort_done[y] := false;
  end;

  -- engines: a walked token is returned only if its registered done is set
  read_released := false;
  for kk: Kind do
    active[kk] := engine_valid[kk] & (!engine_walk[kk] | done[engine_token[kk]]);
    accept[kk] := active[kk] & ready;
    if active[kk] & engine_walk[kk] then
      assert !taken[engine_token[kk]] "walked token already owned";
      taken[engine_token[kk]] := true;
    end;
    if accept[kk] then
      x := engine_token[kk];
      ret_token[kk] := x;
      assert done[x] "returned token is not done";
      assert head_valid[kk] & head[kk] = x "engine returned a token that is not the head";
      assert order_count[kk] > 0 & order[kk][0] = x "same-ID return out of order";
      if x < TAGS then
        return_done[x] := true;
        if kk = READ then read_released := true; end;
      end;
    end;
  end;

  -- allocation and local completion, judged against the destination now
  allocate := false;
  local_append := false;
  s4_leaves := false;
  if s4_valid then
    decision := AllocationDecision();
    alloc_kind := s4_kind;
    if decision = LINK_TAG then
      assert DestState(s4_dest) = HEALTHY
             "request judged against a wrong destination state (tag while failed or draining)";
      allocate := true;
      alloc_tag := free_list[0];
      assert Idle(alloc_tag) & !release_pending[alloc_tag] "allocated tag is in use";
    elsif decision = LOCAL_DEST_FAILED then
      assert DestState(s4_dest) != HEALTHY
             "request judged against a wrong destination state (DEST_FAILED while healthy)";
      local_append := true;
    elsif decision = LOCAL_TAGS_QUARANTINED then
      assert DestState(s4_dest) = HEALTHY
             "request judged against a wrong destination state (TAGS_QUARANTINED while failed or draining)";
      local_append := true;
    end;
    s4_leaves := decision != WAIT;
  end;

  -- lowest free local token
  if local_append then
    picked := false;
    for l: Local do
      if !picked & local_free[l] then
        local_index := l;
        picked := true;
      end;
    end;
    assert !local_busy[local_index] "local token handed out while the reorder buffer holds it";
  end;

  -- TX head, judged against the destination now
  if tx_head_valid then
    h := tx_head_tag;
    if link[h] = ABORTED_UNSENT then
      discard[h] := true;
    elsif link[h] = PENDING & HeadFailed() then
      discard[h] := true;
    elsif link[h] = PENDING & credit then
      assert DestState(dest[h]) != FAILED
             "request judged against a wrong destination state (sent while FAILED)";
      assert DestState(dest[h]) != DRAINING
             "request judged against a wrong destination state (sent while DRAINING)";
      grant[h] := true;
    end;
  end;

  -- timeout engine, all from the registers at the start of the cycle.
  -- The lane registers are checked against the tag state before atl_ort.
  for kk: Kind do
    lane_out[kk] := false;
    if lane_valid[kk] then
      out_tag[kk] := lane_tag[kk];
      out_kind[kk] := lane_kind[kk];
      if lane_kind[kk] = LANE_RELEASE then
        lane_out[kk] := link[lane_tag[kk]] = QUARANTINED;
      else
        lane_out[kk] := Live(lane_tag[kk]);
      end;
    end;
  end;

  -- offers from the maps into the lane registers
  for t: Tag do emit_clear[t] := false; end;
  for kk: Kind do
    offered := false;
    if lanes_go then
      for t: Tag do
        if !offered & Candidate(t) then
          if kind[t] = kk then
            offered := true;
            emit_clear[t] := true;
            lane_tag[kk] := t;
            if WalkAbortBit(t) then
              lane_kind[kk] := LANE_DEST;
            elsif WalkReleaseBit(t) then
              lane_kind[kk] := LANE_RELEASE;
            else
              lane_kind[kk] := LANE_TIMEOUT;
            end;
          end;
        end;
      end;
    end;
    lane_valid[kk] := offered;
    if !offered then
      undefine lane_tag[kk];
      undefine lane_kind[kk];
    end;
  end;

  -- walk end, on the maps and mark stage before this cycle's update
  walk_finished := false;
  if walk_phase = WALK_END & !(exists t: Tag do walk_map[t] end) then
    walk_finished := true;
    if mark_valid then
      if mark_walk then walk_finished := false; end;
    end;
  end;

  -- mark stage into the maps, kept only while the tag is in its marked state
  for t: Tag do
    set_due := false;
    set_walk := false;
    if mark_valid then
      if mark_tag = t then
        set_due := mark_due;
        set_walk := mark_walk;
      end;
    end;
    expired[t] := (expired[t] | set_due) & (Live(t) | !FIX_CLEAR_MARK) & !emit_clear[t];
    if walk_map[t] | set_walk then
      walk_map[t] := (WalkKeep(t) | !FIX_CLEAR_MARK) & !emit_clear[t];
    end;
  end;

  -- judge stage: the word read last cycle, with the write register's
  -- entry forwarded or merged, masked by the tag state of this cycle
  pass_start := false;
  pass_end := false;
  sweeping := false;
  if timer_read_valid then
    pass_start := timer_read_tag = 0;
    pass_end := timer_read_tag = TAGS-1;
    sweeping := walk_phase = WALK_PASS | walk_phase = WALK_WAIT & pass_start;
    entry_due := timer_read_due;
    if FIX_WRITE_FORWARD & forward_hit then entry_due := false; end;
    if FIX_WRITE_MERGE & write_valid then
      if write_tag = timer_read_tag then entry_due := false; end;
    end;
    mark_valid := true;
    mark_tag := timer_read_tag;
    mark_due := entry_due & Live(timer_read_tag);
    mark_walk := false;
    if sweeping then mark_walk := WalkKeep(timer_read_tag); end;
  else
    mark_valid := false;
    undefine mark_tag;
    undefine mark_due;
    undefine mark_walk;
  end;

  -- read stage: the RAM returns old data on a same-cycle write
  sweep_run := (exists t: Tag do Live(t) end)
               | walk_phase = WALK_WAIT | walk_phase = WALK_PASS;
  if sweep_run then
    timer_read_valid := true;
    timer_read_tag := sweep_position;
    timer_read_due := timer_due[sweep_position];
    forward_hit := false;
    if write_valid then forward_hit := write_tag = sweep_position; end;
    sweep_position := (sweep_position + 1) % TAGS;
  else
    timer_read_valid := false;
    undefine timer_read_tag;
    undefine timer_read_due;
    undefine forward_hit;
  end;

  -- timer RAM write from the write register
  if write_valid then timer_due[write_tag] := false; end;

  -- walk slot, and the done pulse to the health manager a cycle later
  walk_done := walk_finished;
  if walk_finished then walk_done_kind := walk_kind; else undefine walk_done_kind; end;
  if walk_phase = WALK_WAIT then
    if pass_start then walk_phase := WALK_PASS; end;
  elsif walk_phase = WALK_PASS then
    if pass_end then walk_phase := WALK_END; end;
  elsif walk_finished then
    walk_phase := WALK_FREE;
    undefine walk_kind;
  end;

  -- matcher verdict
  if response < TAGS then
    if link[response] = OUTSTANDING & gen[response] = remote_gen[response] then
      claim[response] := true;
    elsif link[response] = QUARANTINED & gen[response] = remote_gen[response] then
      late[response] := true;
    end;
  end;

  -- abort and release events from the lanes
  for kk: Kind do
    if lane_out[kk] then
      if out_kind[kk] = LANE_RELEASE then
        drain_release[out_tag[kk]] := true;
      else
        lane_abort[out_tag[kk]] := true;
        abort_kind[out_tag[kk]] := out_kind[kk];
      end;
    end;
  end;

  -- check and set, judged against this cycle's state
  for t: Tag do
    new_link := link[t];
    new_busy := busy[t];
    if claim[t] | late[t] | drain_release[t] then
      new_link := FREE;
    elsif lane_abort[t] & Live(t) then
      assert (abort_kind[t] = LANE_TIMEOUT) ? due[t] : DestState(dest[t]) = FAILED
             "abort of a request that was never due";
      if grant[t] | link[t] = OUTSTANDING then
        new_link := QUARANTINED;
      elsif discard[t] then
        new_link := FREE;
      else
        new_link := ABORTED_UNSENT;
      end;
      abort_done[t] := true;
    elsif grant[t] then
      new_link := OUTSTANDING;
    elsif discard[t] then
      if FIX_TX_ABORT & link[t] = PENDING then
        abort_done[t] := true;
      end;
      new_link := FREE;
    end;
    if return_done[t] then new_busy := false; end;

    released := new_link = FREE & !new_busy & !Idle(t);
    if released then
      assert !release_pending[t] & !InFreeList(t) "tag released twice";
      release_pending[t] := true;
      undefine kind[t];
      undefine dest[t];
    end;
    link[t] := new_link;
    busy[t] := new_busy;

    -- The entry of a tag that is not live stays in the RAM. Its 6-bit age
    -- wraps, so it looks due for half of every 64 epochs, and we take it as due.
    if !Live(t) then
      timer_due[t] := true;
      due[t] := false;
    end;
  end;

  -- remote node
  if response < TAGS then
    remote_valid[response] := false;
    undefine remote_gen[response];
  end;
  for t: Tag do
    if grant[t] then
      assert !remote_valid[t] "tag sent again while its last response is still out";
      remote_valid[t] := true;
      remote_gen[t] := gen[t];
    end;
  end;

  -- head, pre-head and request queue
  head_leaves := false;
  if tx_head_valid then
    head_leaves := grant[tx_head_tag] | discard[tx_head_tag];
  end;
  head_loads := pre_valid & (!tx_head_valid | head_leaves);
  pre_loads := tx_count > 0 & (!pre_valid | head_loads);
  if head_loads then
    tx_head_valid := true;
    tx_head_tag := pre_tag;
    tx_head_dest := pre_dest;
  elsif head_leaves then
    tx_head_valid := false;
    undefine tx_head_tag;
    if FIX_HEAD_FRESH then undefine tx_head_dest; end;
  end;
  tx_head_fresh := head_loads;
  if pre_loads then
    pre_valid := true;
    pre_tag := tx_queue[0];
    pre_dest := dest[tx_queue[0]];
    for i: 0..TAGS-2 do
      if i + 1 < tx_count then tx_queue[i] := tx_queue[i+1]; end;
    end;
    undefine tx_queue[tx_count-1];
    tx_count := tx_count - 1;
  elsif head_loads then
    pre_valid := false;
    undefine pre_tag;
    if FIX_HEAD_FRESH then undefine pre_dest; end;
  end;

  -- done writes: matcher data stage, abort lanes, local completion
  if match_valid then write_done[match_tag] := true; end;
  for t: Tag do
    if abort_done[t] then
      assert !write_done[t] "two completions in one cycle";
      write_done[t] := true;
    end;
  end;
  if local_append then write_done[TAGS + local_index] := true; end;
  for y: Token do
    if write_done[y] then
      assert !done[y] "token completed twice";
    end;
  end;
  match_valid := false;
  undefine match_tag;
  for t: Tag do
    if claim[t] then
      match_valid := true;
      match_tag := t;
    end;
  end;

  -- allocation writes
  for kk: Kind do
    append_valid[kk] := false;
    undefine append_token[kk];
  end;
  -- timer write register, written to the RAM in the next cycle
  write_valid := allocate;
  if allocate then write_tag := alloc_tag; else undefine write_tag; end;

  if allocate then
    for i: 0..TAGS-2 do
      if i + 1 < free_count then free_list[i] := free_list[i+1]; end;
    end;
    undefine free_list[free_count-1];
    free_count := free_count - 1;
    link[alloc_tag] := PENDING;
    busy[alloc_tag] := true;
    gen[alloc_tag] := (gen[alloc_tag] + 1) % GENS;
    kind[alloc_tag] := alloc_kind;
    dest[alloc_tag] := s4_dest;
    due[alloc_tag] := false;
    tx_queue[tx_count] := alloc_tag;
    tx_count := tx_count + 1;
    append_valid[alloc_kind] := true;
    append_token[alloc_kind] := alloc_tag;
  end;
  if local_append then
    local_busy[local_index] := true;
    local_kind[local_index] := alloc_kind;
    append_valid[alloc_kind] := true;
    append_token[alloc_kind] := TAGS + local_index;
  end;

  -- lists, walk and ready queues
  for kk: Kind do
    popped_last[kk] := false;
    walk_on[kk] := false;
    next_head_valid[kk] := head_valid[kk];
    if head_valid[kk] then next_head[kk] := head[kk]; else undefine next_head[kk]; end;
    read_valid[kk] := false;
    undefine read_address[kk];
    start_valid[kk] := false;
    undefine start_token[kk];

    -- pop the returned head
    if accept[kk] then
      x := engine_token[kk];
      if tail[kk] = x then
        popped_last[kk] := true;
        next_head_valid[kk] := false;
        undefine next_head[kk];
      else
        assert !isundefined(ram_out[kk]) "next pointer read before it was written";
        walk_on[kk] := true;
        next_head[kk] := ram_out[kk];
      end;
      undefine next_ram[kk][x];
      for i: 0..TOKENS-2 do
        if i + 1 < order_count[kk] then
          order[kk][i] := order[kk][i+1];
        else
          undefine order[kk][i];
        end;
      end;
      undefine order[kk][TOKENS-1];
      order_count[kk] := order_count[kk] - 1;
    end;

    -- engine: walked token, held token, or a ready queue
    if walk_on[kk] then
      engine_valid[kk] := true;
      engine_token[kk] := next_head[kk];
      engine_walk[kk] := true;
      read_valid[kk] := true;
      read_address[kk] := next_head[kk];
    elsif active[kk] & !accept[kk] then
      engine_walk[kk] := false;
      read_valid[kk] := true;
      read_address[kk] := engine_token[kk];
    else
      if urgent_valid[kk] then
        start_valid[kk] := true;
        start_token[kk] := urgent_token[kk];
        urgent_valid[kk] := false;
        undefine urgent_token[kk];
      elsif ready_valid[kk] then
        start_valid[kk] := true;
        start_token[kk] := ready_token[kk];
        ready_valid[kk] := false;
        undefine ready_token[kk];
      end;
      if start_valid[kk] then
        engine_valid[kk] := true;
        engine_token[kk] := start_token[kk];
        engine_walk[kk] := false;
        read_valid[kk] := true;
        read_address[kk] := start_token[kk];
      else
        engine_valid[kk] := false;
        undefine engine_token[kk];
        undefine engine_walk[kk];
      end;
    end;

    -- next pointer RAM read returns old data on a same-cycle write
    if read_valid[kk] then
      if FIX_NEXT_FORWARD & append_valid[kk] & head_valid[kk]
         & tail[kk] = read_address[kk] then
        ram_out[kk] := append_token[kk];
      elsif isundefined(next_ram[kk][read_address[kk]]) then
        undefine ram_out[kk];
      else
        ram_out[kk] := next_ram[kk][read_address[kk]];
      end;
    else
      undefine ram_out[kk];
    end;

    -- append
    if append_valid[kk] then
      x := append_token[kk];
      if head_valid[kk] then
        next_ram[kk][tail[kk]] := x;
        if popped_last[kk] & FIX_APPEND_POP then
          next_head_valid[kk] := true;
          next_head[kk] := x;
        end;
      else
        next_head_valid[kk] := true;
        next_head[kk] := x;
      end;
      tail[kk] := x;
      order[kk][order_count[kk]] := x;
      order_count[kk] := order_count[kk] + 1;
    end;

    -- done while head, and head while done, with this cycle's writes forwarded
    if next_head_valid[kk] then
      x := next_head[kk];
      push := false;
      if head_valid[kk] & head[kk] = x then
        push := write_done[x];
      elsif !(walk_on[kk] & FIX_WALK_OWNS_HEAD) then
        push := done[x] | write_done[x];
      end;
      if push then
        assert !taken[x] "token pushed to the ready queue twice";
        taken[x] := true;
        if abort_done[x] | (done[x] & aborted[x]) then
          assert !urgent_valid[kk] "priority ready queue overflow";
          urgent_valid[kk] := true;
          urgent_token[kk] := x;
        else
          assert !ready_valid[kk] "ready queue overflow";
          ready_valid[kk] := true;
          ready_token[kk] := x;
        end;
      end;
    end;

    head_valid[kk] := next_head_valid[kk];
    if next_head_valid[kk] then head[kk] := next_head[kk]; else undefine head[kk]; end;
    if !next_head_valid[kk] & !append_valid[kk] & popped_last[kk] then undefine tail[kk]; end;
  end;

  -- completion state
  for y: Token do
    if write_done[y] then
      done[y] := true;
      aborted[y] := abort_done[y];
    end;
  end;

  -- credits in the ingress, from the return flops as they are in this cycle
  if local_append then local_free[local_index] := false; end;
  for kk: Kind do
    if local_return_valid[kk] & (FIX_RETURN_AND_ALLOC | !local_append) then
      assert !local_free[local_return_index[kk]] "local token returned twice";
      local_free[local_return_index[kk]] := true;
    end;
  end;
  link_read := allocate & alloc_kind = READ;
  if link_read then rsv_count := rsv_count - 1; end;
  if release_q[RELEASE_DELAY-1] & (FIX_RETURN_AND_ALLOC | !link_read) then
    rsv_count := rsv_count + 1;
  end;

  -- return ports, sent from flops
  for i: 0..RELEASE_DELAY-1 do
    if i = RELEASE_DELAY-1 then
      release_q[0] := read_released;
    else
      release_q[RELEASE_DELAY-1-i] := release_q[RELEASE_DELAY-2-i];
    end;
  end;
  for kk: Kind do
    local_return_valid[kk] := false;
    undefine local_return_index[kk];
    if accept[kk] then
      x := ret_token[kk];
      done[x] := false;
      undefine aborted[x];
      taken[x] := false;
      if x >= TAGS then
        local_busy[x - TAGS] := false;
        undefine local_kind[x - TAGS];
        local_return_valid[kk] := true;
        local_return_index[kk] := x - TAGS;
      end;
    end;
  end;

  -- S3 is not a register here. Its request is the arrival input of the
  -- cycle in which S4 takes it, and it drives the lookup of that cycle.
  s4_loads := arrive != NO_ARRIVAL;
  if s4_loads then
    s4_valid := true;
    s4_kind := (arrive = ARRIVE_READ) ? READ : WRITE;
    s4_dest := arrive_dest;
  elsif s4_leaves then
    s4_valid := false;
    undefine s4_kind;
    if FIX_FRESH_SELECT then undefine s4_dest; end;
  end;
  s4_fresh := s4_loads;

  -- Each answer register loads the state after this cycle's changes. An
  -- answer that the allocation stage or the head cannot use next cycle is
  -- left undefined.
  if s4_valid & (s4_fresh & FIX_FRESH_SELECT) then
    answer_alloc_next := lookup_alloc_next;
  else
    undefine answer_alloc_next;
  end;
  if s4_valid & (!s4_fresh | !FIX_FRESH_SELECT) then
    answer_alloc := lookup_alloc;
  else
    undefine answer_alloc;
  end;
  if tx_head_valid & (tx_head_fresh & FIX_HEAD_FRESH) then
    answer_tx_next := lookup_tx_next;
  else
    undefine answer_tx_next;
  end;
  if tx_head_valid & (!tx_head_fresh | !FIX_HEAD_FRESH) then
    answer_tx := lookup_tx;
  else
    undefine answer_tx;
  end;

  -- time and health events
  health := health_next;
  if event < TAGS then
    timer_due[event] := true;
    due[event] := true;
  elsif event = TAGS+1 then
    walk_phase := WALK_WAIT;
    walk_kind := ABORT_WALK;
  elsif event = TAGS+3 then
    walk_phase := WALK_WAIT;
    walk_kind := RELEASE_WALK;
  end;
end;
end;

invariant "free list and release queue hold exactly the idle tags"
  forall t: Tag do
    Idle(t) = (InFreeList(t) | release_pending[t])
  end;

invariant "an open token has an owner that will complete it"
  forall t: Tag do
    (busy[t] & !done[t]) -> (Live(t) | match_valid & match_tag = t)
  end;

invariant "a done head is owned by a ready queue or the engine"
  forall k: Kind do
    (head_valid[k] & done[head[k]])
    -> (taken[head[k]]
        | engine_valid[k] & engine_walk[k] & engine_token[k] = head[k])
  end;

invariant "list head follows allocation order"
  forall k: Kind do
    head_valid[k] = (order_count[k] > 0)
    & (head_valid[k] -> head[k] = order[k][0])
  end;

invariant "engine holds the head of its list"
  forall k: Kind do
    engine_valid[k] -> (head_valid[k] & engine_token[k] = head[k])
  end;

invariant "a response at the remote node belongs to its tag's current request"
  forall t: Tag do
    remote_valid[t] -> (link[t] = OUTSTANDING | link[t] = QUARANTINED)
  end;

invariant "ingress offers a local token that the reorder buffer still holds"
  forall l: Local do
    local_free[l] -> !local_busy[l]
  end;

invariant "ingress read slot count exceeds the free slots"
  rsv_count <= SLOTS - ReservedSlots();

invariant "ingress credits leaked"
  ((forall t: Tag do !busy[t] end) & (forall l: Local do !local_busy[l] end)
   & ReturnsQuiet())
  -> (rsv_count = SLOTS & forall l: Local do local_free[l] end);
