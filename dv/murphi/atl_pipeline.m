-- Ashtabula-TL atl_ort and atl_rob, cycle by cycle

const
  TAGS: 2;
  LOCALS: 1;
  GENS: 2;
  TOKENS: TAGS + LOCALS;
  WRITES: false;

  -- Each flag selects the corrected rule. Setting one to false brings back
  -- the rule as first planned, and the model then finds its counterexample.
  FIX_TX_ABORT: true;
  FIX_CLEAR_MARK: true;
  FIX_NEXT_FORWARD: true;
  FIX_APPEND_POP: true;
  FIX_WALK_OWNS_HEAD: true;
  FIX_WRITE_FORWARD: true;
  FIX_WRITE_MERGE: true;

type
  Tag: 0..TAGS-1;
  Token: 0..TOKENS-1;
  Gen: 0..GENS-1;
  Kind: enum { READ, WRITE };
  Link: enum { FREE, PENDING, OUTSTANDING, QUARANTINED, ABORTED_UNSENT };
  Health: enum { HEALTHY, FAILED, DRAINING };
  WalkKind: enum { ABORT_WALK, RELEASE_WALK };
  WalkPhase: enum { WALK_FREE, WALK_WAIT, WALK_PASS, WALK_END };
  LaneKind: enum { LANE_TIMEOUT, LANE_DEST, LANE_RELEASE };
  Arrival: enum { NO_ARRIVAL, ARRIVE_READ, ARRIVE_WRITE };

  -- A response input of TAGS means none. An event below TAGS makes that
  -- tag's timer entry due, TAGS is none, TAGS+1 fails the destination and
  -- TAGS+2 delivers its drain answer.
  Response: 0..TAGS;
  Event: 0..TAGS+2;

var
  -- atl_ort
  link: array [Tag] of Link;
  busy: array [Tag] of boolean;
  gen: array [Tag] of Gen;
  kind: array [Tag] of Kind;
  free_count: 0..TAGS;
  free_list: array [0..TAGS-1] of Tag;
  release_pending: array [Tag] of boolean;

  -- request queue and remote node
  tx_count: 0..TAGS;
  tx_queue: array [0..TAGS-1] of Tag;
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
  local_busy: boolean;
  local_kind: Kind;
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

function TokenKind(x: Token): Kind;
begin
  if x < TAGS then return kind[x]; end;
  return local_kind;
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

function WalkKeep(t: Tag): boolean;
begin
  if walk_kind = RELEASE_WALK then return link[t] = QUARANTINED; end;
  return Live(t);
end;

function CanDrain(): boolean;
begin
  return health = FAILED & walk_phase = WALK_FREE & !walk_done
         & forall t: Tag do !remote_valid[t] end;
end;

function CanArrive(a: Arrival): boolean;
begin
  if a = NO_ARRIVAL then return true; end;
  if health != HEALTHY then return !local_busy; end;
  return free_count > 0;
end;

startstate
begin
  for t: Tag do
    link[t] := FREE;
    busy[t] := false;
    gen[t] := 0;
    undefine kind[t];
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
  local_busy := false;
  undefine local_kind;
  for k: Kind do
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

ruleset arrive: Arrival; response: Response; event: Event;
        credit: boolean; ready: boolean; lanes_go: boolean do
rule "cycle"
  CanArrive(arrive)
  & (WRITES | arrive != ARRIVE_WRITE)
  & (response = TAGS | remote_valid[response])
  & (event >= TAGS | Live(event) & !due[event] & !(write_valid & write_tag = event))
  & (event != TAGS+1 | health = HEALTHY)
  & (event != TAGS+2 | CanDrain())
  & (!credit | tx_count > 0 & link[tx_queue[0]] = PENDING)
  & (!ready | engine_valid[READ] | engine_valid[WRITE])
  & (!lanes_go | AnyCandidate())
==>
var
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
  drained: boolean;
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
      if x < TAGS then return_done[x] := true; end;
    end;
  end;

  -- allocation and local completion
  allocate := false;
  local_append := false;
  if arrive != NO_ARRIVAL then
    alloc_kind := (arrive = ARRIVE_READ) ? READ : WRITE;
    if health = HEALTHY then
      allocate := true;
      alloc_tag := free_list[0];
      assert Idle(alloc_tag) & !release_pending[alloc_tag] "allocated tag is in use";
    else
      local_append := true;
    end;
  end;

  -- TX head
  if tx_count > 0 then
    h := tx_queue[0];
    if link[h] = ABORTED_UNSENT then
      discard[h] := true;
    elsif link[h] = PENDING & health = FAILED then
      discard[h] := true;
    elsif link[h] = PENDING & credit then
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
  drained := false;
  if walk_done then drained := walk_done_kind = RELEASE_WALK; end;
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
      assert (abort_kind[t] = LANE_TIMEOUT) ? due[t] : health = FAILED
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

  -- request queue
  if tx_count > 0 then
    if grant[tx_queue[0]] | discard[tx_queue[0]] then
      for i: 0..TAGS-2 do
        if i + 1 < tx_count then tx_queue[i] := tx_queue[i+1]; end;
      end;
      undefine tx_queue[tx_count-1];
      tx_count := tx_count - 1;
    end;
  end;

  -- done writes: matcher data stage, abort lanes, local completion
  if match_valid then write_done[match_tag] := true; end;
  for t: Tag do
    if abort_done[t] then
      assert !write_done[t] "two completions in one cycle";
      write_done[t] := true;
    end;
  end;
  if local_append then write_done[TAGS] := true; end;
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
    due[alloc_tag] := false;
    tx_queue[tx_count] := alloc_tag;
    tx_count := tx_count + 1;
    append_valid[alloc_kind] := true;
    append_token[alloc_kind] := alloc_tag;
  end;
  if local_append then
    local_busy := true;
    local_kind := alloc_kind;
    append_valid[alloc_kind] := true;
    append_token[alloc_kind] := TAGS;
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
  for kk: Kind do
    if accept[kk] then
      x := ret_token[kk];
      done[x] := false;
      undefine aborted[x];
      taken[x] := false;
      if x = TAGS then
        local_busy := false;
        undefine local_kind;
      end;
    end;
  end;

  -- time and health events
  if drained then health := HEALTHY; end;
  if event < TAGS then
    timer_due[event] := true;
    due[event] := true;
  elsif event = TAGS+1 then
    health := FAILED;
    walk_phase := WALK_WAIT;
    walk_kind := ABORT_WALK;
  elsif event = TAGS+2 then
    health := DRAINING;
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
