const
  UNITS: 2;
  VALUES: 4;
  CHAIN_MAX: 2;              -- ops waiting in the chain of the line
  SEQS: 4;                   -- ghost sequence numbers, modulo

  -- Each switch is true in the checked model. Setting one false brings back
  -- the rule as it stood before the fix, and the checker finds the
  -- counterexample.
  EVICT_SKIPS_CLOSED: true;  -- evictor leaves snoop-closed lines alone
  FILL_HEAD_FIRST: true;     -- snooped Filling line performs its head op first
  FORCE_ONE_OP: true;        -- snooped held line performs one waiting op first
  HOME_ACK_WAIT: true;       -- home sends no WbAck while its snoop is unanswered
  HOME_SNP_WAIT: true;       -- home sends no snoop before the GrantAck

type
  unit_t: scalarset(UNITS);
  value_t: 0..VALUES-1;
  seq_t: 0..SEQS-1;
  count_t: 0..CHAIN_MAX;

  line_e: enum {L_INVALID, L_FETCHING, L_FILLING, L_CLEAN, L_DIRTY, L_EVICTING};
  fetch_e: enum {F_WAIT, F_SENT, F_BACKOFF};

  -- CHANNELS, one message deep
  wb_e: enum {WB_WRITEBACK, WB_EVICT};
  srsp_e: enum {SRSP_GRANT_ACK, SRSP_SNP_RESP, SRSP_SNP_RESP_DATA};
  rsp_e: enum {RSP_RETRY, RSP_WB_ACK};

  wb_msg_t: record
    valid: boolean;
    kind: wb_e;
    data: value_t;
  end;

  srsp_msg_t: record
    valid: boolean;
    kind: srsp_e;
    data: value_t;
  end;

  gnt_msg_t: record
    valid: boolean;
    failed: boolean;
    data: value_t;
  end;

  rsp_msg_t: record
    valid: boolean;
    kind: rsp_e;
  end;

  port_t: record
    req: boolean;            -- ReadUnique
    wb: wb_msg_t;
    srsp: srsp_msg_t;
    gnt: gnt_msg_t;
    rsp: rsp_msg_t;
    snp: boolean;            -- Snoop
  end;

  -- REQUESTER
  unit_rec_t: record
    line: line_e;
    data: value_t;           -- line store
    fill: value_t;           -- fill buffer, until the head op writes
    fetch: fetch_e;
    chain: array[0..CHAIN_MAX-1] of seq_t;
    count: count_t;
    flight: boolean;         -- op issued, not yet written
    flight_seq: seq_t;
    flight_fill: boolean;
    closed: boolean;         -- snoop closed the line, release pending
    forced: boolean;         -- one waiting op may issue after the close
    wb_dirty: boolean;       -- writeback carries data
    wb_out: boolean;         -- writeback sent, WbAck not yet received
    draining: boolean;
    next_seq: seq_t;         -- ghost
    done_seq: seq_t;         -- ghost
    tenure_ops: boolean;     -- ghost, an op was answered since the Grant
    snoop_ops: boolean;      -- ghost, an op was answered since the close
    snoop_owed: boolean;     -- ghost, ops were pending at the close
  end;

  -- HOME
  home_rec_t: record
    owner_valid: boolean;
    owner: unit_t;
    ack_valid: boolean;      -- waiting for GrantAck
    ack_unit: unit_t;
    snp_valid: boolean;      -- snoop to the owner unanswered
    target_valid: boolean;   -- grant to this requester once the owner answered
    target: unit_t;
    mem: value_t;
  end;

var
  units: array[unit_t] of unit_rec_t;
  ports: array[unit_t] of port_t;
  home: home_rec_t;
  last_written: value_t;     -- ghost, value of the latest write in line order

-- CHANNEL HELPERS
-- Every send asserts that the channel is empty, so a deeper FIFO would add
-- no behaviour to the model.

procedure send_wb(r: unit_t; kind: wb_e; data: value_t);
begin
  assert !ports[r].wb.valid "WB channel already holds a message";
  ports[r].wb.valid := true;
  ports[r].wb.kind := kind;
  if kind = WB_WRITEBACK then
    ports[r].wb.data := data;
  else
    undefine ports[r].wb.data;
  endif;
end;

procedure send_srsp(r: unit_t; kind: srsp_e; data: value_t);
begin
  assert !ports[r].srsp.valid "SRSP channel already holds a message";
  ports[r].srsp.valid := true;
  ports[r].srsp.kind := kind;
  if kind = SRSP_SNP_RESP_DATA then
    ports[r].srsp.data := data;
  else
    undefine ports[r].srsp.data;
  endif;
end;

procedure send_gnt(r: unit_t; failed: boolean; data: value_t);
begin
  assert !ports[r].gnt.valid "GNT channel already holds a message";
  ports[r].gnt.valid := true;
  ports[r].gnt.failed := failed;
  if failed then
    undefine ports[r].gnt.data;
  else
    ports[r].gnt.data := data;
  endif;
end;

procedure send_rsp(r: unit_t; kind: rsp_e);
begin
  assert !ports[r].rsp.valid "RSP channel already holds a message";
  ports[r].rsp.valid := true;
  ports[r].rsp.kind := kind;
end;

procedure clear_wb(r: unit_t);
begin
  ports[r].wb.valid := false;
  undefine ports[r].wb.kind;
  undefine ports[r].wb.data;
end;

procedure clear_srsp(r: unit_t);
begin
  ports[r].srsp.valid := false;
  undefine ports[r].srsp.kind;
  undefine ports[r].srsp.data;
end;

procedure clear_gnt(r: unit_t);
begin
  ports[r].gnt.valid := false;
  undefine ports[r].gnt.failed;
  undefine ports[r].gnt.data;
end;

procedure clear_rsp(r: unit_t);
begin
  ports[r].rsp.valid := false;
  undefine ports[r].rsp.kind;
end;

-- REQUESTER HELPERS

function held(r: unit_t): boolean;
begin
  return units[r].line = L_FILLING | units[r].line = L_CLEAN | units[r].line = L_DIRTY;
end;

function quiet(r: unit_t): boolean;
begin
  return units[r].count = 0 & !units[r].flight;
end;

-- Answer one op in order (performed or failed) and check its sequence number.
procedure answer(r: unit_t; seq: seq_t);
begin
  assert seq = units[r].done_seq "op answered out of order";
  units[r].done_seq := (units[r].done_seq + 1) % SEQS;
  units[r].tenure_ops := true;
  if units[r].closed then
    units[r].snoop_ops := true;
  endif;
end;

procedure pop_head(r: unit_t);
begin
  for i: 0..CHAIN_MAX-2 do
    if i + 1 < units[r].count then
      units[r].chain[i] := units[r].chain[i+1];
    else
      undefine units[r].chain[i];
    endif;
  end;
  undefine units[r].chain[CHAIN_MAX-1];
  units[r].count := units[r].count - 1;
end;

procedure start_fetch(r: unit_t);
begin
  assert !units[r].wb_out "fetch started while our writeback is outstanding";
  units[r].line := L_FETCHING;
  units[r].fetch := F_WAIT;
end;

procedure go_invalid(r: unit_t);
begin
  undefine units[r].data;
  undefine units[r].fill;
  undefine units[r].wb_dirty;
  units[r].closed := false;
  units[r].forced := false;
  undefine units[r].snoop_ops;
  undefine units[r].snoop_owed;
  if units[r].count > 0 then
    start_fetch(r);
  else
    units[r].line := L_INVALID;
    undefine units[r].fetch;
  endif;
end;

procedure reset_unit(r: unit_t);
begin
  units[r].line := L_INVALID;
  undefine units[r].data;
  undefine units[r].fill;
  undefine units[r].fetch;
  undefine units[r].chain;
  units[r].count := 0;
  units[r].flight := false;
  undefine units[r].flight_seq;
  undefine units[r].flight_fill;
  units[r].closed := false;
  units[r].forced := false;
  undefine units[r].wb_dirty;
  units[r].wb_out := false;
  units[r].draining := false;
  units[r].tenure_ops := false;
  undefine units[r].snoop_ops;
  undefine units[r].snoop_owed;
end;

startstate "reset"
begin
  for r: unit_t do
    reset_unit(r);
    units[r].next_seq := 0;
    units[r].done_seq := 0;
    ports[r].req := false;
    clear_wb(r);
    clear_srsp(r);
    clear_gnt(r);
    clear_rsp(r);
    ports[r].snp := false;
  end;
  home.owner_valid := false;
  undefine home.owner;
  home.ack_valid := false;
  undefine home.ack_unit;
  home.snp_valid := false;
  home.target_valid := false;
  undefine home.target;
  home.mem := 0;
  last_written := 0;
end;

-- REQUESTER RULES

ruleset r: unit_t do

  -- A request for the line joins its chain. A miss starts a fetch; a request
  -- to an Evicting or snoop-closed line waits for the WbAck or the release.
  rule "request arrives"
    units[r].count < CHAIN_MAX & !units[r].draining
  ==>
  begin
    units[r].chain[units[r].count] := units[r].next_seq;
    units[r].next_seq := (units[r].next_seq + 1) % SEQS;
    units[r].count := units[r].count + 1;
    if units[r].line = L_INVALID then
      start_fetch(r);
    endif;
    cover "request joins an Evicting line" units[r].line = L_EVICTING;
    cover "request joins a snoop-closed line" units[r].closed;
  end;

  rule "send ReadUnique"
    units[r].line = L_FETCHING & units[r].fetch = F_WAIT & !ports[r].req
  ==>
  begin
    assert !units[r].wb_out "ReadUnique while our writeback is outstanding";
    ports[r].req := true;
    units[r].fetch := F_SENT;
  end;

  -- Backoff length is abstracted as nondeterminism.
  rule "retry backoff ends"
    units[r].line = L_FETCHING & units[r].fetch = F_BACKOFF
  ==>
  begin
    units[r].fetch := F_WAIT;
  end;

  rule "receive Retry"
    ports[r].rsp.valid & ports[r].rsp.kind = RSP_RETRY
  ==>
  begin
    if !(units[r].line = L_FETCHING & units[r].fetch = F_SENT) then
      error "Retry without a ReadUnique outstanding";
    endif;
    clear_rsp(r);
    units[r].fetch := F_BACKOFF;
    cover "Retry" true;
  end;

  -- GrantAck goes out with every Grant, also with an error. The Grant waits in
  -- the channel while SRSP is busy.
  rule "receive Grant"
    ports[r].gnt.valid & !ports[r].srsp.valid
  ==>
  begin
    if !(units[r].line = L_FETCHING & units[r].fetch = F_SENT) then
      error "Grant without a ReadUnique outstanding";
    endif;
    assert units[r].count > 0 "fetch without a waiting op";
    undefine units[r].fetch;
    send_srsp(r, SRSP_GRANT_ACK, 0);
    if ports[r].gnt.failed then
      while units[r].count > 0 do
        answer(r, units[r].chain[0]);
        pop_head(r);
      end;
      units[r].line := L_INVALID;
      cover "Grant with error fails the chain" true;
    else
      units[r].line := L_FILLING;
      units[r].fill := ports[r].gnt.data;
      units[r].tenure_ops := false;
    endif;
    clear_gnt(r);
  end;

  -- Issue of the head op. A Filling line issues only its head, with the fill.
  -- A closed line issues only the op that the snoop allowed.
  rule "issue head op"
    units[r].count > 0 & !units[r].flight &
    ((units[r].line = L_FILLING & (FILL_HEAD_FIRST | !units[r].closed)) |
     ((units[r].line = L_CLEAN | units[r].line = L_DIRTY) &
      (!units[r].closed | units[r].forced)))
  ==>
  begin
    units[r].flight := true;
    units[r].flight_seq := units[r].chain[0];
    units[r].flight_fill := units[r].line = L_FILLING;
    pop_head(r);
    cover "snooped Filling line issues its head" units[r].closed & units[r].line = L_FILLING;
    cover "snooped held line issues one waiting op" units[r].forced;
    units[r].forced := false;
  end;

  -- The write stage. The op either writes old + 1 or nothing.
  ruleset writes: boolean do
    rule "op writes the line"
      units[r].flight
    ==>
    var old: value_t;
    begin
      if !held(r) then
        error "op performed on a line not Filling, UniqueClean or UniqueDirty";
      endif;
      assert home.owner_valid & home.owner = r "op performed without ownership at the home";
      if units[r].flight_fill then
        old := units[r].fill;
        undefine units[r].fill;
        units[r].line := L_CLEAN;
      else
        old := units[r].data;
      endif;
      assert old = last_written "op read a stale value";
      answer(r, units[r].flight_seq);
      if writes then
        units[r].data := (old + 1) % VALUES;
        last_written := units[r].data;
        units[r].line := L_DIRTY;
      else
        units[r].data := old;
      endif;
      units[r].flight := false;
      undefine units[r].flight_seq;
      undefine units[r].flight_fill;
    end;
  end;

  rule "receive Snoop"
    ports[r].snp & !ports[r].srsp.valid
  ==>
  begin
    ports[r].snp := false;
    switch units[r].line
    case L_INVALID:
      -- A home that keeps its rules never sends this. The RTL answers it
      -- at once without data and logs a protocol error.
      error "snoop to a line not held";
    case L_FETCHING:
      error "snoop to a Fetching line";
    case L_EVICTING:
      -- Writeback outstanding: answer at once, with the data if dirty.
      if units[r].wb_dirty then
        send_srsp(r, SRSP_SNP_RESP_DATA, units[r].data);
      else
        send_srsp(r, SRSP_SNP_RESP, 0);
      endif;
      cover "snoop crosses our WriteBack" units[r].wb_dirty;
      cover "snoop crosses our Evict" !units[r].wb_dirty;
    else
      if units[r].closed then
        error "second snoop before the release";
      endif;
      units[r].closed := true;
      units[r].snoop_ops := false;
      units[r].snoop_owed := !quiet(r);
      units[r].forced := FORCE_ONE_OP & units[r].line != L_FILLING &
                         !units[r].flight & units[r].count > 0;
      cover "snoop to Filling line before its head issued" units[r].line = L_FILLING & !units[r].flight;
      cover "snoop to Filling line with its head in flight" units[r].line = L_FILLING & units[r].flight;
      cover "snoop to held line with an op in flight" units[r].line != L_FILLING & units[r].flight;
      cover "snoop to held line with nothing pending" units[r].line != L_FILLING & quiet(r);
    endswitch;
  end;

  -- Release of a closed line: after the ops in flight and the allowed op.
  rule "snoop release"
    units[r].closed & !units[r].flight & !units[r].forced &
    (units[r].line != L_FILLING | !FILL_HEAD_FIRST) & !ports[r].srsp.valid
  ==>
  begin
    assert units[r].tenure_ops "line released with no op performed since its Grant";
    assert units[r].snoop_ops | !units[r].snoop_owed
      "snooped line released with ops pending and none performed since the snoop";
    if units[r].line = L_DIRTY | (units[r].line = L_EVICTING & units[r].wb_dirty) then
      send_srsp(r, SRSP_SNP_RESP_DATA, units[r].data);
    else
      send_srsp(r, SRSP_SNP_RESP, 0);
    endif;
    cover "release with a chain left refetches" units[r].count > 0;
    go_invalid(r);
  end;

  rule "evict line"
    (units[r].line = L_CLEAN | units[r].line = L_DIRTY) & quiet(r) &
    (!units[r].closed | !EVICT_SKIPS_CLOSED) & !ports[r].wb.valid
  ==>
  begin
    units[r].wb_dirty := units[r].line = L_DIRTY;
    if units[r].wb_dirty then
      send_wb(r, WB_WRITEBACK, units[r].data);
    else
      send_wb(r, WB_EVICT, 0);
    endif;
    units[r].line := L_EVICTING;
    units[r].wb_out := true;
  end;

  rule "receive WbAck"
    ports[r].rsp.valid & ports[r].rsp.kind = RSP_WB_ACK
  ==>
  begin
    if units[r].line != L_EVICTING then
      error "WbAck for a line not Evicting";
    endif;
    clear_rsp(r);
    units[r].wb_out := false;
    cover "WbAck turns the slot into a fetch" units[r].count > 0;
    go_invalid(r);
  end;

  -- Drain: intake stops, every op finishes and the line is written back.
  rule "start drain"
    !units[r].draining
  ==>
  begin
    units[r].draining := true;
  end;

  -- A reset after DRAIN_DONE. Flits that left the port before link-up fell
  -- are still delivered.
  rule "reset after drain done"
    units[r].draining & quiet(r) & units[r].line = L_INVALID & !units[r].wb_out
  ==>
  begin
    assert !ports[r].gnt.valid & !ports[r].rsp.valid & !ports[r].snp
      "home message to us in flight at DRAIN_DONE";
    assert !(home.owner_valid & home.owner = r) | home.snp_valid
      "home still counts us as owner at DRAIN_DONE";
    reset_unit(r);
    cover "reset after drain done" true;
  end;

end;

-- HOME RULES

ruleset r: unit_t do

  -- A ReadUnique is refused while the line is in transfer, and may be
  -- refused at any time (resources).
  rule "home retries ReadUnique"
    ports[r].req & !ports[r].rsp.valid
  ==>
  begin
    ports[r].req := false;
    send_rsp(r, RSP_RETRY);
  end;

  rule "home takes ReadUnique"
    ports[r].req & !home.target_valid &
    (!home.ack_valid | (!HOME_SNP_WAIT & home.owner_valid))
  ==>
  begin
    ports[r].req := false;
    if !home.owner_valid then
      home.target_valid := true;
      home.target := r;
    elsif home.owner = r then
      error "ReadUnique from the owner";
    else
      home.target_valid := true;
      home.target := r;
      home.snp_valid := true;
      assert !ports[home.owner].snp "SNP channel already holds a message";
      ports[home.owner].snp := true;
    endif;
  end;

  ruleset error_grant: boolean do
    rule "home grants"
      home.target_valid & !home.owner_valid & !home.ack_valid & !home.snp_valid
    ==>
    var t: unit_t;
    begin
      t := home.target;
      home.target_valid := false;
      undefine home.target;
      send_gnt(t, error_grant, home.mem);
      if !error_grant then
        home.owner_valid := true;
        home.owner := t;
      endif;
      home.ack_valid := true;
      home.ack_unit := t;
    end;
  end;

  rule "home receives GrantAck"
    ports[r].srsp.valid & ports[r].srsp.kind = SRSP_GRANT_ACK
  ==>
  begin
    if !(home.ack_valid & home.ack_unit = r) then
      error "unexpected GrantAck";
    endif;
    clear_srsp(r);
    home.ack_valid := false;
    undefine home.ack_unit;
  end;

  rule "home receives snoop response"
    ports[r].srsp.valid & ports[r].srsp.kind != SRSP_GRANT_ACK
  ==>
  begin
    if !(home.snp_valid & home.owner_valid & home.owner = r) then
      error "unexpected snoop response";
    endif;
    if ports[r].srsp.kind = SRSP_SNP_RESP_DATA then
      home.mem := ports[r].srsp.data;
    endif;
    clear_srsp(r);
    home.snp_valid := false;
    home.owner_valid := false;
    undefine home.owner;
  end;

  -- WriteBack or Evict. From a requester that is no longer the owner it is
  -- stale: dropped and acked.
  rule "home receives WriteBack or Evict"
    ports[r].wb.valid & !ports[r].rsp.valid &
    !(HOME_ACK_WAIT & home.snp_valid & home.owner_valid & home.owner = r)
  ==>
  begin
    if home.owner_valid & home.owner = r then
      if ports[r].wb.kind = WB_WRITEBACK then
        home.mem := ports[r].wb.data;
      endif;
      if !home.snp_valid then
        home.owner_valid := false;
        undefine home.owner;
      endif;
      cover "WriteBack taken before the GrantAck" home.ack_valid & home.ack_unit = r;
    else
      cover "stale WriteBack dropped" ports[r].wb.kind = WB_WRITEBACK;
    endif;
    clear_wb(r);
    send_rsp(r, RSP_WB_ACK);
  end;

end;

-- INVARIANTS

invariant "at most one owner"
  forall a: unit_t do forall b: unit_t do
    (a != b & held(a)) -> !held(b)
  end end;

ruleset r: unit_t do
  invariant "holder is the owner at the home"
    held(r) -> (home.owner_valid & home.owner = r);

  invariant "held line carries the last written value"
    (units[r].line = L_CLEAN | units[r].line = L_DIRTY) -> units[r].data = last_written;

  invariant "clean line equals memory"
    units[r].line = L_CLEAN -> home.mem = last_written;

  invariant "ghost sequence bookkeeping"
    units[r].next_seq = (units[r].done_seq + units[r].count +
                         (units[r].flight ? 1 : 0)) % SEQS;
end;

invariant "memory holds the last written value when nobody owns the line"
  (!home.owner_valid & !home.snp_valid) -> home.mem = last_written;

-- From every reachable state the ops of both requesters can all complete.
liveness "every pending op can complete"
  forall r: unit_t do quiet(r) end;

cover "both requesters have ops waiting"
  forall r: unit_t do units[r].count > 0 end;
