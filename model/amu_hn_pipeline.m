const
  LINES: 3;                  -- every line maps to the one set of one way
  TRACKERS: 3;               -- REQ and WB pools together
  BI: 3;                     -- index of the one BI tracker
  QUEUE_DEPTH: 2;            -- write queue of the bank

  -- Each switch is true in the checked model. Setting one false brings back
  -- the rule as it stood before the fix, and the checker finds the
  -- counterexample.
  H1_SEES_H2: true;          -- H1 compares its line with the allocation in H2
  H1_SEES_VICTIM: true;      -- H1 compares its line with the victim S4 moves this cycle
  CHAIN_ON_ENDING: true;     -- a chain on a tracker that ends in H2 makes the new one active
  H1_SEES_END: true;         -- a CAM hit on a tail that ends in the H1 cycle is a miss
  VICTIM_SEES_H2: true;      -- the victim check covers the line in H2
  VICTIM_IGNORES_H1: true;   -- the victim check leaves the line in H1 to H1's own compare
  FORWARD_WRITTEN: true;     -- a written update stays in the compare until older lookups pass S3
  FORWARD_QUEUE_ALL: true;   -- every queued update is forwarded, also one queued before the read
  WAKE_SEES_JOIN: true;      -- an end wakes the lookup that starts to wait in the same cycle

type
  line_t: scalarset(LINES);
  trk_t: 0..TRACKERS;
  pool_t: 0..TRACKERS-1;
  depth_t: 0..QUEUE_DEPTH;
  slot_t: 0..QUEUE_DEPTH-1;
  wait_t: 0..TRACKERS;
  wslot_t: 0..TRACKERS-1;

  kind_e: enum {K_REQ, K_WB, K_BI};
  state_e: enum {TS_FREE, TS_CHAINED, TS_READY, TS_PIPE, TS_WAITING, TS_WORK};

  -- One set of one way
  set_t: record
    valid: boolean;
    tag: line_t;
  end;

  tracker_t: record
    state: state_e;
    line: line_t;
    kind: kind_e;
    restart: boolean;        -- READY after a chain or a wait, enters S1 first
    has_next: boolean;
    next: trk_t;
  end;

  h2_t: record
    valid: boolean;
    line: line_t;
    kind: kind_e;
    trk: trk_t;
    hit: boolean;            -- CAM hit in H1, chain behind tail
    tail: trk_t;
  end;

  lookup_t: record
    valid: boolean;
    trk: trk_t;
    data: set_t;             -- RAM data in S2 and S3, forwarded set in S4
    written: boolean;        -- the RAM was written since the read
    older: depth_t;          -- queued updates made before the read
  end;

  tail_t: record
    valid: boolean;
    trk: trk_t;
  end;

var
  trk: array[trk_t] of tracker_t;
  tails: array[line_t] of tail_t;
  h2: h2_t;
  s2: lookup_t;
  s3: lookup_t;
  s4: lookup_t;
  ram: set_t;
  queue: array[slot_t] of set_t;     -- oldest first
  queued: depth_t;
  waiters: array[wslot_t] of trk_t;  -- oldest first
  waiting: wait_t;
  ghost: set_t;                      -- set as the decisions made so far leave it

-- HELPERS

procedure clear_set(var s: set_t);
begin
  s.valid := false;
  undefine s.tag;
end;

procedure clear_lookup(var s: lookup_t);
begin
  s.valid := false;
  undefine s.trk;
  undefine s.data;
  undefine s.written;
  undefine s.older;
end;

procedure free_tracker(t: trk_t);
begin
  trk[t].state := TS_FREE;
  undefine trk[t].line;
  undefine trk[t].kind;
  undefine trk[t].restart;
  trk[t].has_next := false;
  undefine trk[t].next;
end;

function active(t: trk_t): boolean;
begin
  return trk[t].state = TS_READY | trk[t].state = TS_PIPE |
         trk[t].state = TS_WAITING | trk[t].state = TS_WORK;
end;

function equal_sets(a: set_t; b: set_t): boolean;
begin
  return a.valid = b.valid & (!a.valid | a.tag = b.tag);
end;

function ready_restart(): boolean;
begin
  return exists u: trk_t do trk[u].state = TS_READY & trk[u].restart end;
end;

-- S1 reads nothing when no lookup is ready or the write queue is full.
function s1_holds(): boolean;
begin
  return queued = QUEUE_DEPTH | !(exists u: trk_t do trk[u].state = TS_READY end);
end;

startstate "reset"
begin
  for t: trk_t do
    free_tracker(t);
  end;
  for l: line_t do
    tails[l].valid := false;
    undefine tails[l].trk;
  end;
  h2.valid := false;
  undefine h2.line;
  undefine h2.kind;
  undefine h2.trk;
  undefine h2.hit;
  undefine h2.tail;
  clear_lookup(s2);
  clear_lookup(s3);
  clear_lookup(s4);
  clear_set(ram);
  for i: slot_t do
    clear_set(queue[i]);
  end;
  queued := 0;
  for i: wslot_t do
    undefine waiters[i];
  end;
  waiting := 0;
  clear_set(ghost);
end;

-- CLOCK
-- One firing is one cycle. Its parameters are the inputs of the cycle: a
-- flit popped into H1 (from_port, line, kind), a tracker whose work after
-- its lookup ends (ending), and the tracker S1 takes (pick, TRACKERS+1 for
-- none).

ruleset from_port: boolean; line: line_t; wb: boolean;
        ending: 0..TRACKERS+1; pick: 0..TRACKERS+1 do
rule "cycle"
  (from_port | !wb) &
  (ending > TRACKERS | trk[ending].state = TS_WORK) &
  (s1_holds() -> pick > TRACKERS) &
  (!s1_holds() ->
     (pick <= TRACKERS & trk[pick].state = TS_READY &
      (trk[pick].restart | !ready_restart())))
==>
var
  old: array[trk_t] of tracker_t;  -- registered tracker state
  old_h2: h2_t;
  old_tails: array[line_t] of tail_t;
  read: boolean;
  victim_valid: boolean;
  victim: line_t;
  update_valid: boolean;
  update: set_t;
  forwarded: set_t;
  new_waiter: boolean;
  waiter: trk_t;
  woken: boolean;
  free: boolean;
  pick_free: trk_t;
  hit: boolean;
  tail: trk_t;
  s1_trk: trk_t;
  s1_valid: boolean;
  s1_data: set_t;
  s1_older: depth_t;
  written: boolean;
  l: line_t;
  t: trk_t;
begin
  old := trk;
  old_h2 := h2;
  victim_valid := false;
  update_valid := false;
  new_waiter := false;
  woken := false;

  -- S1 arbitration is in the guard. Chained trackers that became active and
  -- woken lookups go first, and a full write queue holds every lookup.
  read := pick <= TRACKERS;
  old_tails := tails;

  -- S4 DECISION
  if s4.valid then
    t := s4.trk;
    l := trk[t].line;
    assert equal_sets(s4.data, ghost) "lookup decided on a set that lost an update";
    switch trk[t].kind
    case K_REQ:
      if s4.data.valid & s4.data.tag = l then
        update_valid := true;
        update := s4.data;
      elsif !s4.data.valid then
        update_valid := true;
        update.valid := true;
        update.tag := l;
      elsif old[BI].state != TS_FREE |
            (exists u: trk_t do old[u].state != TS_FREE & old[u].line = s4.data.tag end) |
            (!VICTIM_IGNORES_H1 & from_port & line = s4.data.tag) |
            (VICTIM_SEES_H2 & old_h2.valid & old_h2.line = s4.data.tag) then
        new_waiter := true;
        waiter := t;
        cover "lookup waits for a way" true;
        cover "victim held by the line in H2"
          !(exists u: trk_t do old[u].state != TS_FREE & old[u].line = s4.data.tag end) &
          old[BI].state = TS_FREE;
      else
        victim_valid := true;
        victim := s4.data.tag;
        update_valid := true;
        update.valid := true;
        update.tag := l;
      endif;
    case K_WB:
      if s4.data.valid & s4.data.tag = l then
        update_valid := true;
        clear_set(update);
      endif;
    else
      error "lookup of a back-invalidation";
    endswitch;
    if new_waiter then
      trk[t].state := TS_WAITING;
    else
      trk[t].state := TS_WORK;
    endif;
    if update_valid then
      ghost := update;
    endif;
  endif;

  -- S3 FORWARDING
  -- Newest first: the update S4 makes this cycle, the newest queued update,
  -- the newest written one if the RAM was written since the read, and last
  -- the RAM data.
  if s3.valid then
    if update_valid then
      forwarded := update;
    elsif queued > 0 & (FORWARD_QUEUE_ALL | queued > s3.older) then
      forwarded := queue[queued - 1];
    elsif s3.written & FORWARD_WRITTEN then
      forwarded := ram;
    else
      forwarded := s3.data;
    endif;
  endif;

  -- S1 READ OR QUEUE WRITE
  -- The bank has one port. A read goes first, and the head of the queue is
  -- written in a cycle without one.
  written := false;
  s1_valid := read;
  if read then
    s1_trk := pick;
    s1_data := ram;
    if FORWARD_QUEUE_ALL then
      undefine s1_older;
    else
      s1_older := queued;
    endif;
    trk[pick].state := TS_PIPE;
    trk[pick].restart := false;
  elsif queued > 0 then
    ram := queue[0];
    for i: slot_t do
      if i + 1 < queued then
        queue[i] := queue[i + 1];
      else
        clear_set(queue[i]);
      endif;
    end;
    queued := queued - 1;
    written := true;
    if s3.valid then
      if !FORWARD_QUEUE_ALL & s3.older > 0 then
        s3.older := s3.older - 1;
      else
        s3.written := true;
      endif;
    endif;
    if s2.valid then
      if !FORWARD_QUEUE_ALL & s2.older > 0 then
        s2.older := s2.older - 1;
      else
        s2.written := true;
      endif;
    endif;
  endif;

  if update_valid then
    assert queued < QUEUE_DEPTH "write queue overflow";
    queue[queued] := update;
    queued := queued + 1;
  endif;

  -- PIPELINE ADVANCE
  if s3.valid then
    s4.valid := true;
    s4.trk := s3.trk;
    s4.data := forwarded;
    undefine s4.written;
    undefine s4.older;
  else
    clear_lookup(s4);
  endif;
  if s2.valid then
    s3 := s2;
  else
    clear_lookup(s3);
  endif;
  if s1_valid then
    s2.valid := true;
    s2.trk := s1_trk;
    s2.data := s1_data;
    s2.written := false;
    if FORWARD_QUEUE_ALL then
      undefine s2.older;
    else
      s2.older := s1_older;
    endif;
  else
    clear_lookup(s2);
  endif;

  -- BACK-INVALIDATION
  if victim_valid then
    trk[BI].state := TS_WORK;
    trk[BI].line := victim;
    trk[BI].kind := K_BI;
    undefine trk[BI].restart;
    trk[BI].has_next := false;
    undefine trk[BI].next;
    tails[victim].valid := true;
    tails[victim].trk := BI;
  endif;

  -- TRACKER END
  -- The next tracker of the chain becomes active. Every end in the set wakes
  -- the oldest waiting lookup.
  if ending <= TRACKERS then
    t := ending;
    l := trk[t].line;
    if trk[t].has_next then
      trk[trk[t].next].state := TS_READY;
      trk[trk[t].next].restart := true;
    endif;
    if tails[l].valid & tails[l].trk = t then
      tails[l].valid := false;
      undefine tails[l].trk;
    endif;
    free_tracker(t);
    if waiting > 0 then
      t := waiters[0];
      for i: wslot_t do
        if i + 1 < waiting then
          waiters[i] := waiters[i + 1];
        else
          undefine waiters[i];
        endif;
      end;
      waiting := waiting - 1;
      trk[t].state := TS_READY;
      trk[t].restart := true;
      woken := true;
    endif;
  endif;

  if new_waiter then
    if ending <= TRACKERS & !woken & WAKE_SEES_JOIN then
      trk[waiter].state := TS_READY;
      trk[waiter].restart := true;
      cover "end wakes the lookup that joins in its cycle" true;
    else
      assert waiting < TRACKERS "wait queue overflow";
      waiters[waiting] := waiter;
      waiting := waiting + 1;
    endif;
  endif;

  -- H2 ALLOCATION
  -- A chain on a tracker that has ended, or ends this cycle, makes the new
  -- tracker the line's active one, with the tail written in the same place.
  if old_h2.valid then
    t := old_h2.trk;
    l := old_h2.line;
    trk[t].line := l;
    trk[t].kind := old_h2.kind;
    trk[t].has_next := false;
    undefine trk[t].next;
    if old_h2.hit & (trk[old_h2.tail].state != TS_FREE | !CHAIN_ON_ENDING) then
      assert trk[old_h2.tail].state = TS_FREE | trk[old_h2.tail].line = l
        "chain behind a tracker of another line";
      trk[t].state := TS_CHAINED;
      undefine trk[t].restart;
      trk[old_h2.tail].has_next := true;
      trk[old_h2.tail].next := t;
    else
      cover "chain on an ending tracker makes it active" old_h2.hit;
      trk[t].state := TS_READY;
      trk[t].restart := false;
    endif;
    tails[l].valid := true;
    tails[l].trk := t;
  endif;

  -- H1 CAM AND PICK
  -- The registered CAM misses the tracker being allocated in H2 and the
  -- victim S4 moves this cycle, so H1 compares its line with both.
  if from_port then
    hit := false;
    undefine tail;
    if old_h2.valid & old_h2.line = line & H1_SEES_H2 then
      hit := true;
      tail := old_h2.trk;
      cover "H1 chains on the allocation in H2" true;
    elsif victim_valid & victim = line & H1_SEES_VICTIM then
      hit := true;
      tail := BI;
      cover "H1 chains on the victim of this cycle" true;
    elsif victim_valid & victim = line & H1_SEES_VICTIM then
      hit := true;
      tail := BI;
    elsif exists u: trk_t do old[u].state != TS_FREE & old[u].line = line end then
      hit := true;
      assert old_tails[line].valid "line in the CAM without a tail";
      tail := old_tails[line].trk;
      -- A BI tracker freed now is free again in the next cycle and may be
      -- reused by S4 in our H2 cycle, so an end in the H1 cycle is taken here.
      if H1_SEES_END & ending = tail then
        hit := false;
        cover "tail ends in the H1 cycle" true;
      endif;
    endif;
    free := false;
    for u: pool_t do
      if !free & old[u].state = TS_FREE & !(old_h2.valid & old_h2.trk = u) then
        free := true;
        pick_free := u;
      endif;
    end;
    if free then
      h2.valid := true;
      h2.line := line;
      if wb then h2.kind := K_WB; else h2.kind := K_REQ; endif;
      h2.trk := pick_free;
      h2.hit := hit;
      if hit then h2.tail := tail; else undefine h2.tail; endif;
    else
      h2.valid := false;
      undefine h2.line;
      undefine h2.kind;
      undefine h2.trk;
      undefine h2.hit;
      undefine h2.tail;
    endif;
  else
    h2.valid := false;
    undefine h2.line;
    undefine h2.kind;
    undefine h2.trk;
    undefine h2.hit;
    undefine h2.tail;
  endif;
end;
end;

-- INVARIANTS

invariant "one active tracker per line"
  forall l: line_t do
    forall a: trk_t do forall b: trk_t do
      (a != b & active(a) & active(b)) -> (trk[a].line != l | trk[b].line != l)
    end end
  end;

-- The set the bank holds once its queue has drained.
invariant "filter equals the ghost set"
  (queued > 0 -> equal_sets(queue[queued - 1], ghost)) &
  (queued = 0 -> equal_sets(ram, ghost));

invariant "line in the filter is held by no BI tracker"
  forall l: line_t do
    (ghost.valid & ghost.tag = l) ->
      !(trk[BI].state != TS_FREE & trk[BI].line = l)
  end;

liveness "every tracker can end"
  forall t: trk_t do trk[t].state = TS_FREE end;
