const
  NODES: 2;                  -- 3 adds the reader
  CORE: 0;                   -- ReadShared, ReadUnique, ReadOnce, WriteUnique, WriteBack, Evict
  AMU: 1;                    -- ReadUnique, WriteBack, Evict, every snoop invalidates
  READER: 2;                 -- ReadShared and ReadOnce, drops clean lines
  LINES: 2;                  -- both lines map to the one set of one way
  VALUES: 2;
  CHAIN_MAX: NODES + 1;      -- one transaction per node and line, and a back-invalidation
  RETRIES: true;             -- the home may answer any REQ with Retry
  READ_ERRORS: true;         -- a memory read may come back with an error

  -- Each switch is true in the checked model. Setting one false brings back
  -- the rule as it stood before the fix, and the checker finds the
  -- counterexample.
  OWNER_SNOOP_GRANTS_SHARED: true;  -- ReadShared on owner B grants Shared whatever B answers
  OWNER_SNOOP_KEEPS_OWNER: true;    -- ReadShared and ReadOnce on owner B keep B (NODES 3 to fail)
  VICTIM_SKIPS_BUSY_LINE: true;     -- the victim line has no tracker
  SNOOP_AFTER_GRANT_ACK: true;      -- a Grant that wants a GrantAck holds the line until it

  -- The AMU counts a snoop of a line it is fetching as a protocol error and
  -- answers it as a miss. A filter that keeps an owner which answered Invalid
  -- (ReadShared or ReadOnce on owner B) can snoop the AMU in that window, so
  -- the checked model accepts it. Set false to stop at the first such snoop.
  AMU_FETCH_SNOOP_ALLOWED: true;

type
  node_t: 0..NODES-1;
  line_t: scalarset(LINES);
  value_t: 0..VALUES-1;
  count_t: 0..CHAIN_MAX;
  index_t: 0..CHAIN_MAX-1;

  copy_e: enum {N_INVALID, N_SHARED, N_CLEAN, N_DIRTY};  -- N_CLEAN, N_DIRTY: Unique
  op_e: enum {OP_READ_SHARED, OP_READ_UNIQUE, OP_READ_ONCE, OP_WRITE_UNIQUE,
              OP_WRITE_BACK, OP_EVICT, OP_BACK_INVAL, OP_NONE};

  -- CHANNELS, one message per node and line
  snp_e: enum {SNP_UNIQUE, SNP_SHARED};
  gnt_e: enum {GNT_INVALID, GNT_SHARED, GNT_UNIQUE};
  rsp_e: enum {RSP_RETRY, RSP_WB_ACK, RSP_COMP};

  gnt_msg_t: record
    valid: boolean;
    state: gnt_e;
    failed: boolean;
    data: value_t;
  end;

  rsp_msg_t: record
    valid: boolean;
    kind: rsp_e;
  end;

  snp_msg_t: record
    valid: boolean;
    kind: snp_e;
  end;

  port_t: record
    gnt: gnt_msg_t;
    rsp: rsp_msg_t;
    snp: snp_msg_t;
  end;

  -- REQUESTERS
  copy_t: record
    state: copy_e;
    data: value_t;
    pending: op_e;           -- request or writeback outstanding
  end;

  -- HOME NODE
  sf_e: enum {SF_SHARED, SF_UNIQUE};
  phase_e: enum {T_CHAINED, T_LOOKUP, T_SLEEP, T_WORK, T_ACK};
  read_e: enum {RD_NONE, RD_LATER, RD_DONE};

  entry_t: record
    valid: boolean;
    tag: line_t;
    state: sf_e;
    holders: array[node_t] of boolean;
  end;

  tracker_t: record
    op: op_e;
    node: node_t;
    phase: phase_e;
    found: sf_e;             -- state of the snooped holders at the lookup
    waiting: array[node_t] of boolean;  -- snoop answers outstanding
    read: read_e;
    has_data: boolean;
    data: value_t;           -- line buffer
    failed: boolean;
    grant: gnt_e;
    owner_kept: boolean;     -- answer of owner B kept Shared
  end;

  chain_t: record
    count: count_t;
    trk: array[index_t] of tracker_t;
  end;

var
  ports: array[node_t] of array[line_t] of port_t;
  copies: array[node_t] of array[line_t] of copy_t;
  entry: entry_t;
  chains: array[line_t] of chain_t;
  mem: array[line_t] of value_t;
  last: array[line_t] of value_t;       -- ghost, last value written to the line

-- CHANNEL HELPERS

procedure send_gnt(n: node_t; l: line_t; state: gnt_e; failed: boolean; data: value_t);
begin
  assert !ports[n][l].gnt.valid "GNT already holds a message for this line";
  ports[n][l].gnt.valid := true;
  ports[n][l].gnt.state := state;
  ports[n][l].gnt.failed := failed;
  if failed then
    undefine ports[n][l].gnt.data;
  else
    ports[n][l].gnt.data := data;
  endif;
end;

procedure send_rsp(n: node_t; l: line_t; kind: rsp_e);
begin
  assert !ports[n][l].rsp.valid "RSP already holds a message for this line";
  ports[n][l].rsp.valid := true;
  ports[n][l].rsp.kind := kind;
end;

procedure clear_gnt(n: node_t; l: line_t);
begin
  ports[n][l].gnt.valid := false;
  undefine ports[n][l].gnt.state;
  undefine ports[n][l].gnt.failed;
  undefine ports[n][l].gnt.data;
end;

procedure clear_rsp(n: node_t; l: line_t);
begin
  ports[n][l].rsp.valid := false;
  undefine ports[n][l].rsp.kind;
end;

procedure clear_snp(n: node_t; l: line_t);
begin
  ports[n][l].snp.valid := false;
  undefine ports[n][l].snp.kind;
end;

-- REQUESTER HELPERS

function giving_back(n: node_t; l: line_t): boolean;
begin
  return copies[n][l].pending = OP_WRITE_BACK | copies[n][l].pending = OP_EVICT;
end;

-- A copy the node may read. A line being given back is not one.
function has_copy(n: node_t; l: line_t): boolean;
begin
  return copies[n][l].state != N_INVALID & !giving_back(n, l);
end;

function has_unique(n: node_t; l: line_t): boolean;
begin
  return (copies[n][l].state = N_CLEAN | copies[n][l].state = N_DIRTY) & !giving_back(n, l);
end;

function is_read(op: op_e): boolean;
begin
  return op = OP_READ_SHARED | op = OP_READ_UNIQUE | op = OP_READ_ONCE;
end;

procedure drop_copy(n: node_t; l: line_t);
begin
  copies[n][l].state := N_INVALID;
  undefine copies[n][l].data;
end;

-- HOME HELPERS

procedure clear_entry();
begin
  entry.valid := false;
  undefine entry.tag;
  undefine entry.state;
  for n: node_t do
    entry.holders[n] := false;
  end;
end;

procedure set_entry(l: line_t; state: sf_e);
begin
  entry.valid := true;
  entry.tag := l;
  entry.state := state;
  for n: node_t do
    entry.holders[n] := false;
  end;
end;

function present(l: line_t): boolean;
begin
  return entry.valid & entry.tag = l;
end;

function no_holders(): boolean;
begin
  return forall n: node_t do !entry.holders[n] end;
end;

function answers_in(t: tracker_t): boolean;
begin
  return forall n: node_t do !t.waiting[n] end;
end;

procedure clear_tracker(var t: tracker_t);
begin
  undefine t.op;
  undefine t.node;
  undefine t.phase;
  undefine t.found;
  for n: node_t do
    undefine t.waiting[n];
  end;
  undefine t.read;
  undefine t.has_data;
  undefine t.data;
  undefine t.failed;
  undefine t.grant;
  undefine t.owner_kept;
end;

procedure new_tracker(var t: tracker_t; op: op_e; n: node_t; phase: phase_e);
begin
  clear_tracker(t);
  t.op := op;
  if op = OP_BACK_INVAL then
    undefine t.node;
  else
    t.node := n;
  endif;
  t.phase := phase;
end;

procedure append(l: line_t; op: op_e; n: node_t);
var
  c: count_t;
begin
  c := chains[l].count;
  assert c < CHAIN_MAX "chain of the line is full";
  cover "request waits behind a back-invalidation" c > 0 & chains[l].trk[0].op = OP_BACK_INVAL;
  if c = 0 then
    new_tracker(chains[l].trk[c], op, n, T_LOOKUP);
  else
    new_tracker(chains[l].trk[c], op, n, T_CHAINED);
  endif;
  chains[l].count := c + 1;
end;

-- The next tracker of the line starts its lookup. A lookup that waits for a
-- way looks up again when any tracker of its set ends, and with one set in
-- the model that is every tracker.
procedure end_head(l: line_t);
begin
  for i: index_t do
    if i + 1 < chains[l].count then
      chains[l].trk[i] := chains[l].trk[i+1];
    else
      clear_tracker(chains[l].trk[i]);
    endif;
  end;
  chains[l].count := chains[l].count - 1;
  if chains[l].count > 0 then
    assert chains[l].trk[0].phase = T_CHAINED "chained tracker was not waiting";
    chains[l].trk[0].phase := T_LOOKUP;
  endif;
  for k: line_t do
    if chains[k].count > 0 & chains[k].trk[0].phase = T_SLEEP then
      chains[k].trk[0].phase := T_LOOKUP;
    endif;
  end;
end;

-- The home rules towards a requester, checked at every snoop.
procedure send_snoop(var t: tracker_t; n: node_t; l: line_t; kind: snp_e);
begin
  assert !ports[n][l].snp.valid "second snoop to a node for a line";
  assert !(ports[n][l].gnt.valid & copies[n][l].pending != OP_READ_ONCE)
    "snoop to a node before its GrantAck for the line";
  cover "snoop overtakes the Grant of a ReadOnce" ports[n][l].gnt.valid;
  ports[n][l].snp.valid := true;
  ports[n][l].snp.kind := kind;
  t.waiting[n] := true;
end;

-- Memory read. Nothing else reads or writes the line while its tracker is
-- active, so the data comes back in the same step.
procedure send_read(var t: tracker_t; l: line_t; read_error: boolean);
begin
  t.read := RD_DONE;
  if read_error then
    t.failed := true;
  else
    t.has_data := true;
    t.data := mem[l];
  endif;
end;
procedure start_work(var t: tracker_t; found: sf_e; read: read_e; grant: gnt_e);
begin
  t.phase := T_WORK;
  t.found := found;
  for n: node_t do
    t.waiting[n] := false;
  end;
  t.has_data := false;
  t.failed := false;
  t.grant := grant;
  t.read := read;
end;

-- A memory write. Memory keeps the order of one line, so a later read of the
-- line sees it at once.
procedure write_memory(l: line_t; data: value_t);
begin
  mem[l] := data;
end;

-- Values are only incremented and compared, so subtracting the last value
-- written from every value of the line turns a run into another run with
-- the same checks. Every write does it, and the ghost last value stays 0.
procedure normalize(l: line_t);
var
  d: value_t;
begin
  d := last[l];
  mem[l] := (mem[l] + VALUES - d) % VALUES;
  for n: node_t do
    if !isundefined(copies[n][l].data) then
      copies[n][l].data := (copies[n][l].data + VALUES - d) % VALUES;
    endif;
    if !isundefined(ports[n][l].gnt.data) then
      ports[n][l].gnt.data := (ports[n][l].gnt.data + VALUES - d) % VALUES;
    endif;
  end;
  for i: index_t do
    if !isundefined(chains[l].trk[i].data) then
      chains[l].trk[i].data := (chains[l].trk[i].data + VALUES - d) % VALUES;
    endif;
  end;
  last[l] := 0;
end;

-- A flit is accepted in the step it is sent. One waiting in the channel or
-- the front FIFO behaves as one chained behind the active tracker.
procedure send_request(n: node_t; l: line_t; op: op_e; retry: boolean);
begin
  copies[n][l].pending := op;
  if retry then
    send_rsp(n, l, RSP_RETRY);
  else
    append(l, op, n);
  endif;
end;

procedure send_writeback(n: node_t; l: line_t; op: op_e);
begin
  copies[n][l].pending := op;
  append(l, op, n);
  if op = OP_WRITE_BACK then
    chains[l].trk[chains[l].count - 1].data := copies[n][l].data;
  endif;
end;

-- GrantAck and snoop answers reach the home in the step they are sent.
procedure home_grant_ack(n: node_t; l: line_t);
begin
  if !(chains[l].count > 0 & chains[l].trk[0].phase = T_ACK &
       chains[l].trk[0].node = n) then
    error "GrantAck that no Grant waits for";
  endif;
  end_head(l);
end;

procedure home_snoop_answer(n: node_t; l: line_t; with_data: boolean; kept: boolean;
                            data: value_t; read_error: boolean);
begin
  if !(chains[l].count > 0 & chains[l].trk[0].phase = T_WORK &
       chains[l].trk[0].waiting[n]) then
    error "snoop answer that no tracker waits for";
  endif;
  alias t: chains[l].trk[0] do
    t.waiting[n] := false;
    if t.op = OP_READ_SHARED | t.op = OP_READ_ONCE then
      t.owner_kept := kept;
    endif;
    -- Data from a node found Shared is ignored. With state Invalid it comes
    -- from a node whose WriteBack is outstanding, and memory has it already.
    if with_data & t.found = SF_SHARED then
      if kept then
        error "SnpRespData with state Shared from a node the lookup found Shared";
      endif;
      cover "SnpRespData from a node found Shared ignored" true;
    elsif with_data then
      assert data = last[l] "snoop data is not the last value written";
      t.has_data := true;
      t.data := data;
      if t.op != OP_WRITE_UNIQUE then
        write_memory(l, t.data);
      endif;
    endif;
    if answers_in(t) & t.read = RD_LATER & !t.has_data then
      send_read(t, l, read_error);
    endif;
  end;
end;

startstate "reset"
begin
  for n: node_t do
    for l: line_t do
      clear_gnt(n, l);
      clear_rsp(n, l);
      clear_snp(n, l);
      drop_copy(n, l);
      copies[n][l].pending := OP_NONE;
    end;
  end;
  clear_entry();
  for l: line_t do
    chains[l].count := 0;
    for i: index_t do
      clear_tracker(chains[l].trk[i]);
    end;
    mem[l] := 0;
    last[l] := 0;
  end;
end;

-- REQUESTER RULES

ruleset n: node_t; l: line_t do

  -- The home may answer any REQ with Retry.
  ruleset retry: boolean do
    rule "send ReadShared"
      (n = CORE | n = READER) & copies[n][l].state = N_INVALID & copies[n][l].pending = OP_NONE &
      (!retry | (RETRIES & !ports[n][l].rsp.valid))
    ==>
    begin
      send_request(n, l, OP_READ_SHARED, retry);
    end;

    rule "send ReadUnique"
      n != READER &
      (copies[n][l].state = N_INVALID | (n = CORE & copies[n][l].state = N_SHARED)) &
      copies[n][l].pending = OP_NONE &
      (!retry | (RETRIES & !ports[n][l].rsp.valid))
    ==>
    begin
      send_request(n, l, OP_READ_UNIQUE, retry);
    end;

    rule "send ReadOnce"
      (n = CORE | n = READER) & copies[n][l].state = N_INVALID & copies[n][l].pending = OP_NONE &
      (!retry | (RETRIES & !ports[n][l].rsp.valid))
    ==>
    begin
      send_request(n, l, OP_READ_ONCE, retry);
    end;
  end;

  rule "send WriteUnique"
    n = CORE & (copies[n][l].state = N_INVALID | copies[n][l].state = N_SHARED) &
    copies[n][l].pending = OP_NONE
  ==>
  begin
    send_writeback(n, l, OP_WRITE_UNIQUE);
  end;

  rule "send WriteBack"
    copies[n][l].state = N_DIRTY & copies[n][l].pending = OP_NONE
  ==>
  begin
    send_writeback(n, l, OP_WRITE_BACK);
  end;

  rule "send Evict"
    (copies[n][l].state = N_CLEAN | (n = CORE & copies[n][l].state = N_SHARED)) &
    copies[n][l].pending = OP_NONE
  ==>
  begin
    send_writeback(n, l, OP_EVICT);
  end;

  rule "drop clean line"
    n != AMU & (copies[n][l].state = N_SHARED | copies[n][l].state = N_CLEAN) &
    copies[n][l].pending = OP_NONE
  ==>
  begin
    drop_copy(n, l);
  end;

  rule "write line"
    has_unique(n, l) & copies[n][l].pending = OP_NONE
  ==>
  begin
    assert copies[n][l].data = last[l] "write to a stale copy";
    copies[n][l].data := (copies[n][l].data + 1) % VALUES;
    copies[n][l].state := N_DIRTY;
    last[l] := copies[n][l].data;
    normalize(l);
  end;

  -- GrantAck goes out with every Grant but that of a ReadOnce.
  rule "receive Grant"
    ports[n][l].gnt.valid
  ==>
  var
    g: gnt_msg_t;
  begin
    g := ports[n][l].gnt;
    clear_gnt(n, l);
    if !is_read(copies[n][l].pending) then
      error "Grant without a request outstanding";
    endif;
    if g.failed then
      assert g.state = GNT_INVALID "Grant with error gives a state";
      drop_copy(n, l);
    else
      switch copies[n][l].pending
      case OP_READ_ONCE:
        if g.state != GNT_INVALID then error "ReadOnce granted a state"; endif;
        assert copies[n][l].state = N_INVALID "ReadOnce from a holder";
      case OP_READ_SHARED:
        if g.state = GNT_INVALID then error "ReadShared granted Invalid"; endif;
      case OP_READ_UNIQUE:
        if g.state != GNT_UNIQUE then error "ReadUnique granted less than Unique"; endif;
      endswitch;
      if g.state = GNT_SHARED then
        copies[n][l].state := N_SHARED;
        copies[n][l].data := g.data;
      elsif g.state = GNT_UNIQUE then
        copies[n][l].state := N_CLEAN;
        copies[n][l].data := g.data;
      endif;
    endif;
    if copies[n][l].pending != OP_READ_ONCE then
      home_grant_ack(n, l);
    endif;
    copies[n][l].pending := OP_NONE;
    cover "Grant with error" g.failed;
  end;

  -- The request is given up. The requester may send it again later.
  rule "receive Retry"
    ports[n][l].rsp.valid & ports[n][l].rsp.kind = RSP_RETRY
  ==>
  begin
    clear_rsp(n, l);
    if !is_read(copies[n][l].pending) then
      error "Retry without a request outstanding";
    endif;
    copies[n][l].pending := OP_NONE;
  end;

  rule "receive WbAck"
    ports[n][l].rsp.valid & ports[n][l].rsp.kind = RSP_WB_ACK
  ==>
  begin
    clear_rsp(n, l);
    if !giving_back(n, l) then
      error "WbAck without a WriteBack or Evict outstanding";
    endif;
    drop_copy(n, l);
    copies[n][l].pending := OP_NONE;
  end;

  rule "receive Comp"
    ports[n][l].rsp.valid & ports[n][l].rsp.kind = RSP_COMP
  ==>
  begin
    clear_rsp(n, l);
    if copies[n][l].pending != OP_WRITE_UNIQUE then
      error "Comp without a WriteUnique outstanding";
    endif;
    if copies[n][l].state != N_INVALID then
      error "WriteUnique completed while the writer keeps a copy";
    endif;
    copies[n][l].pending := OP_NONE;
  end;

  -- The core's answer is free within the rules: an owner may give its data
  -- or not, and keep Shared after SnpShared. The AMU always invalidates and
  -- gives data when dirty. Both give the data of an outstanding WriteBack to
  -- every snoop, so they keep that data until the WbAck.
  ruleset give_data: boolean; keep: boolean; read_error: boolean do
    rule "receive Snoop"
      ports[n][l].snp.valid & (READ_ERRORS | !read_error) &
      (n != AMU |
       (give_data = (copies[n][l].state = N_DIRTY | copies[n][l].pending = OP_WRITE_BACK) &
        !keep)) &
      (give_data -> (copies[n][l].state = N_CLEAN | copies[n][l].state = N_DIRTY |
                     copies[n][l].pending = OP_WRITE_BACK)) &
      ((copies[n][l].state = N_DIRTY | copies[n][l].pending = OP_WRITE_BACK) -> give_data) &
      (keep -> (ports[n][l].snp.kind = SNP_SHARED & !giving_back(n, l) &
                copies[n][l].state != N_INVALID))
    ==>
    begin
      if n = AMU & is_read(copies[n][l].pending) then
        if !AMU_FETCH_SNOOP_ALLOWED then
          error "snoop to a line the AMU is fetching";
        endif;
        cover "snoop reaches the AMU while it fetches the line" true;
      endif;
      cover "snoop crosses the WriteBack of the line" copies[n][l].pending = OP_WRITE_BACK;
      cover "snoop to a line dropped silently" n = CORE & copies[n][l].state = N_INVALID &
        copies[n][l].pending = OP_NONE;
      home_snoop_answer(n, l, give_data, keep, copies[n][l].data, read_error);
      clear_snp(n, l);
      if keep then
        copies[n][l].state := N_SHARED;
      elsif copies[n][l].pending = OP_WRITE_BACK then
        copies[n][l].state := N_INVALID;
      else
        drop_copy(n, l);
      endif;
    end;
  end;

end;

-- HOME RULES

ruleset l: line_t; read_error: boolean do

  -- The lookup decides the snoops, the data source, the grant and the filter
  -- update, and writes the update at once.
  rule "lookup"
    chains[l].count > 0 & chains[l].trk[0].phase = T_LOOKUP & (READ_ERRORS | !read_error) &
    ((chains[l].trk[0].op != OP_WRITE_BACK & chains[l].trk[0].op != OP_EVICT) |
     !ports[chains[l].trk[0].node][l].rsp.valid)
  ==>
  var
    a: node_t;
    b: node_t;
    x: line_t;
    owner_a: boolean;
    owner_b: boolean;
  begin
    alias t: chains[l].trk[0] do
      a := t.node;
      owner_a := present(l) & entry.state = SF_UNIQUE & entry.holders[a];
      owner_b := present(l) & entry.state = SF_UNIQUE & !entry.holders[a];
      if owner_b then
        for k: node_t do
          if entry.holders[k] then b := k; endif;
        end;
      endif;

      switch t.op
      case OP_READ_SHARED, OP_READ_UNIQUE:
        if owner_a then
          start_work(t, SF_UNIQUE, RD_NONE, GNT_UNIQUE);
          send_read(t, l, read_error);

        elsif !present(l) then
          if entry.valid & chains[entry.tag].count > 0 & VICTIM_SKIPS_BUSY_LINE then
            t.phase := T_SLEEP;
            cover "lookup waits for a way" true;
          else
            if entry.valid then
              x := entry.tag;
              append(x, OP_BACK_INVAL, 0);
              alias v: chains[x].trk[chains[x].count - 1] do
                start_work(v, entry.state, RD_NONE, GNT_INVALID);
                undefine v.grant;
                for k: node_t do
                  if entry.holders[k] then
                    send_snoop(v, k, x, SNP_UNIQUE);
                  endif;
                end;
              end;
            endif;
            start_work(t, SF_UNIQUE, RD_NONE, GNT_UNIQUE);
            set_entry(l, SF_UNIQUE);
            entry.holders[a] := true;
            send_read(t, l, read_error);
          endif;

        elsif entry.state = SF_SHARED then
          start_work(t, SF_SHARED, RD_NONE, GNT_SHARED);
          if t.op = OP_READ_SHARED then
            entry.holders[a] := true;
          else
            t.grant := GNT_UNIQUE;
            for k: node_t do
              if entry.holders[k] & k != a then
                send_snoop(t, k, l, SNP_UNIQUE);
              endif;
            end;
            set_entry(l, SF_UNIQUE);
            entry.holders[a] := true;
          endif;
          send_read(t, l, read_error);

        else
          start_work(t, SF_UNIQUE, RD_LATER, GNT_UNIQUE);
          if t.op = OP_READ_SHARED then
            t.grant := GNT_SHARED;
            send_snoop(t, b, l, SNP_SHARED);
            if OWNER_SNOOP_KEEPS_OWNER then
              set_entry(l, SF_SHARED);
              entry.holders[b] := true;
            else
              set_entry(l, SF_UNIQUE);
            endif;
            entry.holders[a] := true;
          else
            send_snoop(t, b, l, SNP_UNIQUE);
            set_entry(l, SF_UNIQUE);
            entry.holders[a] := true;
          endif;
        endif;

      case OP_READ_ONCE:
        if owner_b then
          start_work(t, SF_UNIQUE, RD_LATER, GNT_INVALID);
          send_snoop(t, b, l, SNP_SHARED);
          if OWNER_SNOOP_KEEPS_OWNER then
            set_entry(l, SF_SHARED);
            entry.holders[b] := true;
          else
            clear_entry();
          endif;
        else
          start_work(t, SF_SHARED, RD_NONE, GNT_INVALID);
          send_read(t, l, read_error);
        endif;

      case OP_WRITE_UNIQUE:
        if present(l) then
          start_work(t, entry.state, RD_NONE, GNT_INVALID);
          for k: node_t do
            if entry.holders[k] then
              send_snoop(t, k, l, SNP_UNIQUE);
            endif;
          end;
          clear_entry();
        else
          start_work(t, SF_SHARED, RD_NONE, GNT_INVALID);
        endif;
        undefine t.grant;

      case OP_WRITE_BACK:
        if owner_a then
          assert t.data = last[l] "WriteBack of the owner is not the last value";
          write_memory(l, t.data);
          clear_entry();
        else
          cover "stale WriteBack dropped" true;
        endif;
        assert !ports[a][l].snp.valid
          "WbAck while a snoop of the line to the node is unanswered";
        send_rsp(a, l, RSP_WB_ACK);
        end_head(l);

      case OP_EVICT:
        if present(l) & entry.holders[a] then
          entry.holders[a] := false;
          if entry.state = SF_UNIQUE | no_holders() then
            clear_entry();
          endif;
        endif;
        send_rsp(a, l, RSP_WB_ACK);
        end_head(l);

      else
        error "lookup of a back-invalidation";
      endswitch;
    end;
  end;

end;

ruleset l: line_t do

  rule "send Grant"
    chains[l].count > 0 & chains[l].trk[0].phase = T_WORK &
    is_read(chains[l].trk[0].op) & answers_in(chains[l].trk[0]) &
    (chains[l].trk[0].has_data | chains[l].trk[0].failed) &
    !ports[chains[l].trk[0].node][l].gnt.valid
  ==>
  var
    a: node_t;
    state: gnt_e;
  begin
    alias t: chains[l].trk[0] do
      a := t.node;
      state := t.grant;
      if t.op = OP_READ_SHARED & !OWNER_SNOOP_GRANTS_SHARED &
         !isundefined(t.owner_kept) & !t.owner_kept then
        state := GNT_UNIQUE;
      endif;

      if t.failed then
        send_gnt(a, l, GNT_INVALID, true, 0);
        if present(l) then
          entry.holders[a] := false;
          if entry.state = SF_UNIQUE | no_holders() then
            clear_entry();
          endif;
        endif;
      else
        assert t.data = last[l] "Grant data is not the last value written";
        send_gnt(a, l, state, false, t.data);
      endif;

      if t.op = OP_READ_ONCE | !SNOOP_AFTER_GRANT_ACK then
        end_head(l);
      else
        t.phase := T_ACK;
      endif;
    end;
  end;

  -- WriteUnique: its bytes over a holder's data as a whole line, or alone as
  -- a masked write that memory merges. The write is one increment.
  rule "WriteUnique writes memory"
    chains[l].count > 0 & chains[l].trk[0].phase = T_WORK &
    chains[l].trk[0].op = OP_WRITE_UNIQUE & answers_in(chains[l].trk[0]) &
    !ports[chains[l].trk[0].node][l].rsp.valid
  ==>
  begin
    alias t: chains[l].trk[0] do
      if t.has_data then
        write_memory(l, (t.data + 1) % VALUES);
      else
        assert mem[l] = last[l] "masked write merged over stale memory";
        write_memory(l, (mem[l] + 1) % VALUES);
      endif;
      cover "WriteUnique merges a holder's data" t.has_data;
      last[l] := mem[l];
      send_rsp(t.node, l, RSP_COMP);
    end;
    normalize(l);
    end_head(l);
  end;

  rule "back-invalidation ends"
    chains[l].count > 0 & chains[l].trk[0].op = OP_BACK_INVAL &
    answers_in(chains[l].trk[0])
  ==>
  begin
    end_head(l);
  end;

end;

-- INVARIANTS

ruleset l: line_t do

  invariant "single owner or clean sharers"
    forall a: node_t do forall b: node_t do
      (a != b & has_unique(a, l)) -> !has_copy(b, l)
    end end;

  invariant "Unique grant only with no other copy"
    forall a: node_t do forall b: node_t do
      (a != b & ports[a][l].gnt.valid & ports[a][l].gnt.state = GNT_UNIQUE &
       !ports[a][l].gnt.failed) -> !has_copy(b, l)
    end end;

  -- The filter names every node with a copy, as owner if the copy is
  -- Unique, unless a snoop of the line to that node is still on SNP.
  invariant "filter covers every copy"
    forall n: node_t do
      (has_copy(n, l) & !ports[n][l].gnt.valid) ->
        (ports[n][l].snp.valid |
         (present(l) & entry.holders[n] &
          (has_unique(n, l) -> entry.state = SF_UNIQUE)))
    end;

  invariant "every copy holds the last value"
    forall n: node_t do
      has_copy(n, l) -> copies[n][l].data = last[l]
    end;

  invariant "clean copy equals memory"
    forall n: node_t do
      ((copies[n][l].state = N_SHARED | copies[n][l].state = N_CLEAN) &
       !giving_back(n, l)) -> mem[l] = last[l]
    end;

  invariant "one active tracker per line"
    forall i: index_t do
      (i > 0 & i < chains[l].count) -> chains[l].trk[i].phase = T_CHAINED
    end;

end;

invariant "valid entry names its holders"
  entry.valid ->
    (!no_holders() &
     (entry.state = SF_UNIQUE ->
        forall a: node_t do forall b: node_t do
          (entry.holders[a] & entry.holders[b]) -> a = b
        end end));

-- From every state, every request and writeback can be answered.
liveness "every request is answered"
  forall n: node_t do forall l: line_t do
    copies[n][l].pending = OP_NONE
  end end;

cover "both lines have a tracker"
  forall l: line_t do chains[l].count > 0 end;

cover "ReadOnce snoops its owner"
  exists l: line_t do
    chains[l].count > 0 & chains[l].trk[0].op = OP_READ_ONCE & chains[l].trk[0].phase = T_WORK &
    chains[l].trk[0].found = SF_UNIQUE
  end;
