const
  SLOTS: 2;
  ENTRIES: 3;
  ADDRS: 1;
  VALUES: 2;
  SEQS: 4;
  SNOOP_BOUND: 27;           -- cycles from the snoop on SNP to the answer on SRSP, 17 + 5 * HIT_YIELDS
  HIT_YIELDS: 2;             -- cycles in a row a claim on E1 gives way to hits (7 in the design)
  CHECK_BOUND: true;         -- count snoop age (multiplies the state count)

  -- Another line's issue hold starts in the classify cycle of our snoop and
  -- in any cycle in which our forced op in P2 meets a firm claim. Set true,
  -- it may instead start in any cycle of our snoop with no hold on, up to
  -- OTHER_TRACKERS times in one run of hold cycles. That copy reaches 3.5
  -- million states, past the time limit, and needs a SNOOP_BOUND of 37 at
  -- HIT_YIELDS = 2.
  OTHER_HOLD_ANYWHERE: false;
  OTHER_TRACKERS: 3;         -- snoop trackers besides ours

  -- Each switch is true in the checked model. Setting one false brings back
  -- the rule as it stood before the fix, and the checker finds its
  -- counterexample.
  EVICT_SKIPS_CLOSED: true;  -- evictor leaves snoop-closed lines alone
  EVICT_SKIPS_LOOKUP: true;  -- evictor leaves the line a snoop looks up or classifies alone
  FILL_HEAD_FIRST: true;     -- snooped Filling line performs its head op first
  FORCE_ONE_OP: true;        -- snooped held line performs one waiting op first
  P2_RECHECK: true;          -- P2 checks the line record before it issues
  BYPASS_AFTER_ISSUE: true;  -- head bypass only when the P2 op of the cycle issued
  PICK_MASK: true;           -- pick masks a line whose last op or fill head P2 holds
  APPEND_POP_ONE_PLACE: true; -- append meeting the pop of the last entry
  FREE_SEES_APPEND: true;    -- WbAck or release counts an append of the same cycle
  FORCE_FROM_ISSUE: true;    -- classify forces by the op that issues, not by P2's slot
  HOLD_TURNS: true;          -- the op in P2 issues on its turn under the hold

type
  slot_t: 0..SLOTS-1;
  entry_t: 0..ENTRIES-1;
  addr_t: 0..ADDRS-1;
  value_t: 0..VALUES-1;
  seq_t: 0..SEQS-1;
  flight_t: 0..5;
  wait_t: 0..4+HIT_YIELDS;
  age_t: 0..SNOOP_BOUND+1;
  yields_t: 0..HIT_YIELDS;

  line_e: enum {L_INVALID, L_FETCHING, L_FILLING, L_CLEAN, L_DIRTY, L_EVICTING};
  snoop_e: enum {SN_NONE, SN_CLOSED, SN_SENT, SN_EVICTING};  -- SN_SENT: answered, given up next cycle
  wb_e: enum {WB_NONE, WB_REGISTERED, WB_READ, WB_SENT};  -- WB_REGISTERED: in the eviction register
  env_e: enum {ENV_NONE, ENV_GRANT, ENV_SNOOP, ENV_OTHER_SNOOP, ENV_WB_ACK};

  -- Lines of other addresses, as seen by this line: a line ready in the
  -- class of this one, which P1 picks in turn, or a fast-path hit that takes
  -- E1 when P2 is empty or when the op in P2 yields it.
  other_e: enum {OTHER_IDLE, OTHER_READY, OTHER_FAST};

  req_t: record
    valid: boolean;
    addr: addr_t;
    seq: seq_t;
  end;

  i2_t: record
    valid: boolean;
    addr: addr_t;
    seq: seq_t;
    hit: boolean;
    slot: slot_t;
  end;

  op_t: record
    valid: boolean;
    slot: slot_t;
    addr: addr_t;
    seq: seq_t;              -- checked in E2
    fill: boolean;
    rdata: value_t;          -- E2: RAM data read in E1
    value: value_t;          -- E3 to E5: result
    writes: boolean;
  end;

  retire_t: record
    valid: boolean;
    slot: slot_t;
    value: value_t;
  end;

  line_t: record
    state: line_e;
    tag: addr_t;
    empty: boolean;          -- chain
    head: entry_t;
    tail: entry_t;
    inflight: flight_t;      -- ops issued, not yet past E5
    fill: value_t;           -- fill buffer
    fill_issued: boolean;
    data: value_t;           -- line store
    snoop: snoop_e;
    forced: boolean;         -- one waiting op may issue after the close
    read_wait: wait_t;       -- cycles the release read was refused the port
    evict_dirty: boolean;    -- Evicting: the line store still holds dirty data
    victim_read: boolean;    -- Evicting: WriteBack waits for its victim read
    snoop_owed: boolean;     -- ghost, ops were pending at the close
    snoop_ops: boolean;      -- ghost, an op of the line passed E2 since the close
  end;

  entry_rec_t: record
    valid: boolean;
    seq: seq_t;
    next: entry_t;
  end;

  home_t: record
    owned: boolean;          -- home counts us as owner
    snooped: boolean;        -- snoop sent, unanswered
    wb: wb_e;
    wb_data: value_t;
    mem: value_t;
  end;

  snp_t: record
    valid: boolean;
    other: boolean;          -- snoop to another line, takes the CAM port only
    addr: addr_t;
  end;

  pipe_t: record
    i1: req_t;               -- head register, I1
    i2: i2_t;
    p2_valid: boolean;
    p2_other: boolean;       -- P1 picked another line
    p2_slot: slot_t;
    p2_head: entry_t;        -- entry read at the pick, P2 issues it
    yield_run: yields_t;     -- cycles in a row a hit took E1 from a claim
    p2_turn: boolean;        -- the hold kept the op in P2 in a cycle no hit took
    ready: array[slot_t] of boolean;      -- registered ready vector
    ready_first: array[slot_t] of boolean; -- fills and snooped lines
    rr_other: boolean;       -- round robin between this line and the others
    e1_other: boolean;       -- op of another line in E1, reads the line store
    e1: op_t;
    e2: op_t;
    e3: op_t;
    e4: op_t;
    e5: op_t;
    retire: retire_t;
    lines: array[slot_t] of line_t;
    entries: array[entry_t] of entry_rec_t;
    snp: snp_t;              -- snoop captured, CAM lookup this cycle
    cls: boolean;            -- classify cycle of a snoop of this line
    cls_slot: slot_t;        -- slot found by its lookup
    home: array[addr_t] of home_t;
    age: array[addr_t] of age_t;          -- ghost, snoop age
    val: array[addr_t] of value_t;        -- ghost, value in line order
    next_seq: array[addr_t] of seq_t;     -- ghost
    next_exec: array[addr_t] of seq_t;    -- ghost
    other_read_seen: boolean;             -- a read of another line held back our answer
    other_hold_run: 0..OTHER_TRACKERS;    -- other lines' holds started in this run of hold cycles
    other_hold_again: boolean;            -- a line op entered E1 under that hold, so it stays
  end;

var
  p: pipe_t;

-- HELPERS

procedure clear_op(var op: op_t);
begin
  op.valid := false;
  undefine op.slot;
  undefine op.addr;
  undefine op.seq;
  undefine op.fill;
  undefine op.rdata;
  undefine op.value;
  undefine op.writes;
end;

procedure clear_req(var req: req_t);
begin
  req.valid := false;
  undefine req.addr;
  undefine req.seq;
end;

procedure clear_i2(var i2: i2_t);
begin
  i2.valid := false;
  undefine i2.addr;
  undefine i2.seq;
  undefine i2.hit;
  undefine i2.slot;
end;

procedure clear_line(var line: line_t);
begin
  line.state := L_INVALID;
  undefine line.tag;
  line.empty := true;
  undefine line.head;
  undefine line.tail;
  line.inflight := 0;
  undefine line.fill;
  undefine line.fill_issued;
  undefine line.data;
  line.snoop := SN_NONE;
  line.forced := false;
  line.read_wait := 0;
  undefine line.evict_dirty;
  undefine line.victim_read;
  undefine line.snoop_owed;
  undefine line.snoop_ops;
end;

function in_stage(op: op_t; s: slot_t): boolean;
begin
  return op.valid & op.slot = s;
end;

function ops_in_pipe(var o: pipe_t; s: slot_t): boolean;
begin
  return in_stage(o.e1, s) | in_stage(o.e2, s) | in_stage(o.e3, s) |
         in_stage(o.e4, s) | in_stage(o.e5, s);
end;

function held(state: line_e): boolean;
begin
  return state = L_FILLING | state = L_CLEAN | state = L_DIRTY;
end;

-- Ready as P2 sees it, from the line record of this cycle.
function issuable(var line: line_t): boolean;
begin
  if line.empty then
    return false;
  endif;
  if line.state = L_FILLING then
    return !line.fill_issued & (FILL_HEAD_FIRST | line.snoop = SN_NONE);
  endif;
  return (line.state = L_CLEAN | line.state = L_DIRTY) &
         (line.snoop = SN_NONE | line.forced);
end;

-- P2 holds the last op of the line, its fill head or its forced op, so the
-- pick may not take the line again until its record shows the pop.
function last_taken(var line: line_t): boolean;
begin
  if line.empty then
    return false;
  endif;
  return line.head = line.tail | line.forced |
         (line.state = L_FILLING & !line.fill_issued);
end;

function priority(var line: line_t): boolean;
begin
  return line.state = L_FILLING | line.forced;
end;

-- A fetch may start only with no writeback of the line outstanding.
procedure start_fetch(var line: line_t; var home: home_t);
begin
  assert home.wb = WB_NONE "line fetched again while its writeback is outstanding";
  assert !home.owned "fetch of a line the home counts as ours";
  line.state := L_FETCHING;
  undefine line.data;
  undefine line.fill;
  undefine line.fill_issued;
  undefine line.evict_dirty;
  undefine line.victim_read;
end;

-- INPUTS THAT CHANGE NOTHING
-- The guard of the clock rule leaves out an input value that cannot change
-- the outcome of the cycle, so that no cycle is computed twice. Each function
-- below repeats when an input takes effect, and the clock rule asserts that
-- it agrees with the rule's own result, so a change to the rule must be made
-- here too.

-- Our release read has been refused 3 cycles, or was refused after a hold
-- cycle by a line op that entered E1 under the hold (a hit, or the op in P2
-- on its turn). The cycle after a hold in which no line op entered E1
-- grants the read and holds nothing.
function read_hold(var o: pipe_t): boolean;
begin
  return exists s: slot_t do
           o.lines[s].read_wait = 3 |
           (o.lines[s].read_wait > 3 & ((o.e1.valid & !o.e1.fill) | o.e1_other))
         end;
end;

function hold_on(var o: pipe_t): boolean;
begin
  return read_hold(o) | o.other_hold_again;
end;

-- The hold stops P2 and P1, unless the op in P2 has its turn. The hold has
-- already kept that op once in a cycle no hit took, so it issues now in a
-- cycle that no hit takes either.
function hold_keeps(var o: pipe_t; hold_start: boolean): boolean;
begin
  return (hold_on(o) | hold_start) & !(HOLD_TURNS & (o.p2_valid | o.p2_other) & o.p2_turn);
end;

-- A closed line waits for the pick (its snoop-first bit).
function urgent(var o: pipe_t): boolean;
begin
  return exists s: slot_t do o.ready_first[s] & o.lines[s].snoop = SN_CLOSED end;
end;

-- The claim on E1, the op in P2 or the hold, has given way HIT_YIELDS
-- times in a row, so a hit in I2 appends to its chain.
function claim_firm(var o: pipe_t): boolean;
begin
  return o.yield_run = HIT_YIELDS;
end;

-- An op of the line is in P2, or in I2 while P2 is empty, so it may issue
-- in this cycle. Both come from registers only.
function may_issue(var o: pipe_t; s: slot_t): boolean;
begin
  if o.p2_valid | o.p2_other then
    return o.p2_valid & o.p2_slot = s;
  endif;
  return o.i2.valid & o.i2.hit & o.i2.slot = s;
end;

-- An entry can be allocated: the table counts ops in E1 to E3 as held.
function entry_free(var o: pipe_t): boolean;
var
  used: 0..ENTRIES+3;
begin
  used := (o.e1.valid ? 1 : 0) + (o.e2.valid ? 1 : 0) + (o.e3.valid ? 1 : 0);
  for x: entry_t do
    if o.entries[x].valid then
      used := used + 1;
    endif;
  end;
  return used < ENTRIES & (exists x: entry_t do !o.entries[x].valid end);
end;

-- Our request in I2 hits its line open with an empty chain and finds an
-- entry, so it takes E1 unless a firm claim holds it.
function i2_fast_ok(var o: pipe_t): boolean;
begin
  if !o.i2.valid | !o.i2.hit then
    return false;
  endif;
  return entry_free(o) &
         (o.lines[o.i2.slot].state = L_CLEAN | o.lines[o.i2.slot].state = L_DIRTY) &
         o.lines[o.i2.slot].snoop = SN_NONE & o.lines[o.i2.slot].empty;
end;

-- P2 issues its pick in a cycle with no yield, with the FP hold as given.
function p2_issues(var o: pipe_t; fp_hold: boolean; hold_start: boolean): boolean;
begin
  return o.p2_valid & !o.lines[o.p2_slot].empty & !hold_keeps(o, hold_start) & !fp_hold &
         (issuable(o.lines[o.p2_slot]) | !P2_RECHECK);
end;

-- A request is taken: the head register is free at the end of the cycle.
function port_free(var o: pipe_t): boolean;
begin
  if !o.i1.valid then
    return true;
  endif;
  if o.snp.valid & !o.snp.other & o.snp.addr = o.i1.addr then
    return false;
  endif;
  if !o.i2.valid then
    return true;
  endif;
  return entry_free(o) &
         ((o.i2.hit & o.lines[o.i2.slot].state != L_INVALID) |
          exists s: slot_t do o.lines[s].state = L_INVALID end);
end;

-- The evictor finds a line to take.
function evict_takes(var o: pipe_t): boolean;
begin
  return exists s: slot_t do
           (o.lines[s].state = L_CLEAN | o.lines[s].state = L_DIRTY) &
           !(o.snp.valid & !o.snp.other & o.snp.addr = o.lines[s].tag & EVICT_SKIPS_LOOKUP) &
           !(o.cls & o.cls_slot = s & EVICT_SKIPS_LOOKUP) &
           !(o.i1.valid & o.i1.addr = o.lines[s].tag) &
           !(o.i2.valid & o.i2.addr = o.lines[s].tag) &
           o.lines[s].empty & o.lines[s].inflight = 0 &
           (o.lines[s].snoop = SN_NONE | !EVICT_SKIPS_CLOSED)
         end;
end;

-- A fast-path hit of another line takes E1 unless E1 is claimed and the
-- claim is firm. The hit it leaves idle appends to its own chain.
function other_fast_issues(var o: pipe_t; hold_start: boolean): boolean;
begin
  return !((o.p2_valid | o.p2_other | hold_on(o) | hold_start) & claim_firm(o));
end;

-- A ready line of another address wins the round robin. P1 makes no pick
-- under the issue hold, except on the turn of the op in P2, or while our
-- hit takes E1 from the op in P2.
function other_ready_wins(var o: pipe_t; hold_start: boolean): boolean;
begin
  return !hold_keeps(o, hold_start) &
         (o.rr_other |
          !exists s: slot_t do
            o.ready[s] & !(PICK_MASK & o.p2_valid & o.p2_slot = s & last_taken(o.lines[s]))
          end) &
         !(i2_fast_ok(o) & (o.p2_valid | o.p2_other) & !claim_firm(o));
end;

-- A line read for the answer of another line is granted while our line has
-- a SnpResp ready that gives it up. Such a read needs E1 to need no read. No
-- SnpRespData is picked while an older SnpResp is ready, so the read belongs
-- to an answer ahead of ours, and the one competing line has one such read
-- per snoop.
function other_read_blocks(var o: pipe_t): boolean;
begin
  return !o.other_read_seen & !((o.e1.valid & !o.e1.fill) | o.e1_other) &
         exists s: slot_t do
           o.lines[s].snoop = SN_CLOSED & o.lines[s].inflight = 0 & !o.lines[s].forced &
           (o.lines[s].state != L_FILLING | !FILL_HEAD_FIRST) &
           o.lines[s].state != L_DIRTY &
           !(o.lines[s].state = L_EVICTING & o.lines[s].evict_dirty)
         end;
end;

-- SYMMETRY
-- Values are only incremented and compared, and sequence numbers only
-- incremented, compared and tested for parity. Subtracting a constant from
-- every value, or an even constant from every sequence number, therefore
-- maps each run onto another run that passes the same checks and covers.
-- After each cycle the state is stored with the ghost value of the line at
-- 0 and its next sequence number to execute at 0 or 1. This needs one line
-- address and an even SEQS.
procedure shift_value(var v: value_t; k: value_t);
begin
  if !isundefined(v) then
    v := (v + VALUES - k) % VALUES;
  endif;
end;

procedure shift_seq(var q: seq_t; k: seq_t);
begin
  if !isundefined(q) then
    q := (q + SEQS - k) % SEQS;
  endif;
end;

procedure shift_op(var op: op_t; kv: value_t; ks: seq_t);
begin
  shift_seq(op.seq, ks);
  shift_value(op.rdata, kv);
  shift_value(op.value, kv);
end;

procedure normalize();
var
  kv: value_t;
  ks: seq_t;
begin
  kv := p.val[0];
  ks := p.next_exec[0] - p.next_exec[0] % 2;
  if kv != 0 | ks != 0 then
    shift_seq(p.i1.seq, ks);
    shift_seq(p.i2.seq, ks);
    shift_op(p.e1, kv, ks);
    shift_op(p.e2, kv, ks);
    shift_op(p.e3, kv, ks);
    shift_op(p.e4, kv, ks);
    shift_op(p.e5, kv, ks);
    shift_value(p.retire.value, kv);
    for s: slot_t do
      shift_value(p.lines[s].fill, kv);
      shift_value(p.lines[s].data, kv);
    end;
    for e: entry_t do
      shift_seq(p.entries[e].seq, ks);
    end;
    shift_value(p.home[0].wb_data, kv);
    shift_value(p.home[0].mem, kv);
    shift_value(p.val[0], kv);
    shift_seq(p.next_seq[0], ks);
    shift_seq(p.next_exec[0], ks);
  endif;
end;

startstate "reset"
begin
  clear_req(p.i1);
  clear_i2(p.i2);
  p.p2_valid := false;
  p.p2_other := false;
  undefine p.p2_slot;
  undefine p.p2_head;
  p.yield_run := 0;
  p.p2_turn := false;
  for s: slot_t do
    p.ready[s] := false;
    p.ready_first[s] := false;
    clear_line(p.lines[s]);
  end;
  p.rr_other := false;
  p.e1_other := false;
  clear_op(p.e1);
  clear_op(p.e2);
  clear_op(p.e3);
  clear_op(p.e4);
  clear_op(p.e5);
  p.retire.valid := false;
  undefine p.retire.slot;
  undefine p.retire.value;
  for e: entry_t do
    p.entries[e].valid := false;
    undefine p.entries[e].seq;
    undefine p.entries[e].next;
  end;
  p.snp.valid := false;
  p.snp.other := false;
  undefine p.snp.addr;
  p.cls := false;
  undefine p.cls_slot;
  for a: addr_t do
    p.home[a].owned := false;
    p.home[a].snooped := false;
    p.home[a].wb := WB_NONE;
    undefine p.home[a].wb_data;
    p.home[a].mem := 0;
    p.age[a] := 0;
    p.val[a] := 0;
    p.next_seq[a] := 0;
    p.next_exec[a] := 0;
  end;
  p.other_read_seen := false;
  p.other_hold_run := 0;
  p.other_hold_again := false;
end;

-- ONE CLOCK CYCLE
-- The parameters are the inputs of the cycle. Ops with an even sequence
-- number increment the word, the others write nothing (failed CAS).

ruleset req_valid: boolean; req_addr: addr_t;
        env: env_e; env_addr: addr_t;
        evict: boolean;
        fp_hold: boolean;
        other: other_e;
        other_read: boolean;
        other_hold: boolean do
rule "clock"
  (req_valid | req_addr = 0) &
  -- home rules for its inputs
  (env != ENV_GRANT |
   exists s: slot_t do p.lines[s].state = L_FETCHING & p.lines[s].tag = env_addr end) &
  (env != ENV_SNOOP |
   (p.home[env_addr].owned & !p.home[env_addr].snooped & !p.snp.valid)) &
  ((env != ENV_OTHER_SNOOP & env != ENV_NONE) | env_addr = 0) &
  (env != ENV_OTHER_SNOOP | !p.snp.valid) &
  (other != OTHER_FAST | !p.i2.valid) &
  -- An FP add holds the next op of its line while it is in E1 or E2. Only
  -- the E1 case is modelled, which is enough for a drop and a second pick of
  -- the same line in one cycle.
  (!fp_hold | (p.p2_valid & in_stage(p.e1, p.p2_slot) &
               p.lines[p.p2_slot].snoop = SN_NONE &
               (p.lines[p.p2_slot].state = L_CLEAN | p.lines[p.p2_slot].state = L_DIRTY))) &
  (env != ENV_WB_ACK | (p.home[env_addr].wb = WB_SENT & !p.home[env_addr].snooped)) &
  -- The issue hold of a release read of another line. Each of the other
  -- snoop trackers holds once for a read that has waited, so at most
  -- OTHER_TRACKERS such holds start in one run of hold cycles. A hold stays
  -- up from there while line ops enter E1 under it.
  (!other_hold |
   (OTHER_HOLD_ANYWHERE & p.other_hold_run < OTHER_TRACKERS &
    exists x: addr_t do p.home[x].snooped end) |
   (!OTHER_HOLD_ANYWHERE &
    (p.cls | (p.p2_valid & claim_firm(p) & p.lines[p.p2_slot].forced)))) &
  -- inputs that change nothing
  (!req_valid | port_free(p)) &
  (!evict | evict_takes(p)) &
  (!other_hold | !hold_on(p)) &
  (other != OTHER_FAST | other_fast_issues(p, other_hold)) &
  (other != OTHER_READY | other_ready_wins(p, other_hold)) &
  (!fp_hold | (p2_issues(p, false, other_hold) & !(other = OTHER_FAST & !claim_firm(p)))) &
  (!other_read | other_read_blocks(p))
==>
var
  o: pipe_t;
  issue: op_t;
  issue_block: boolean;
  hold: boolean;
  classified: slot_t;
  snoop_first: boolean;
  busy: boolean;
  cam_busy: boolean;
  i2_done: boolean;
  i2_alloc: boolean;
  i2_alloc_slot: slot_t;
  free_e: entry_t;
  found: boolean;
  pop: array[slot_t] of boolean;
  append: array[slot_t] of boolean;
  append_e: entry_t;
  pop_e: entry_t;
  masked: array[slot_t] of boolean;
  old: value_t;
  writes: boolean;
  port_busy: boolean;
  a: addr_t;
  e: entry_t;
  fast: boolean;
  pick_valid: boolean;
  pick: slot_t;
  pick_other: boolean;
  other_issue: boolean;
  answered: boolean;
  clean_ready: boolean;
  wb_ack: boolean;
  wb_ack_slot: slot_t;
  victim: slot_t;
  eligible: boolean;
  evict_ok: boolean;
  other_fast: boolean;
  other_wins: boolean;
  hit_ok: boolean;
  other_hit: boolean;
  p2_full: boolean;
  claimed: boolean;
  other_held: boolean;
  yield: boolean;
  turn: boolean;
  p2_go: boolean;
  hit_e1: boolean;
  other_e1: boolean;
begin
  o := p;
  clear_op(issue);
  for s: slot_t do
    pop[s] := false;
    append[s] := false;
    masked[s] := PICK_MASK & o.p2_valid & o.p2_slot = s & last_taken(o.lines[s]);
  end;
  undefine append_e;
  undefine pop_e;
  wb_ack := false;

  -- Release reads that have waited 3 cycles hold issue, so the read port is
  -- free for them in the next cycle. P2 keeps its op and P1 makes no pick.
  -- A hit, or the op in P2 on its turn, may still enter E1 under the hold,
  -- and the refused read then holds issue again in the next cycle.
  issue_block := read_hold(o);
  other_held := other_hold | o.other_hold_again;
  hold := issue_block | other_held;
  if other_hold & OTHER_HOLD_ANYWHERE then
    p.other_hold_run := o.other_hold_run + 1;
  elsif !hold then
    p.other_hold_run := 0;
  endif;
  cover "issue hold with our op in P2 after a yield" hold & o.p2_valid & o.yield_run > 0;
  cover "issue hold in the classify cycle with the line's op in P2"
    hold & o.cls & o.p2_valid & o.p2_slot = o.cls_slot;

  -- HOME EVENTS
  switch env
  case ENV_GRANT:
    for s: slot_t do
      if o.lines[s].state = L_FETCHING & o.lines[s].tag = env_addr then
        assert o.home[env_addr].mem = o.val[env_addr] "Grant data is stale";
        assert !o.lines[s].empty "Grant for a line with an empty chain";
        p.lines[s].state := L_FILLING;
        p.lines[s].fill := o.home[env_addr].mem;
        p.lines[s].fill_issued := false;
      endif;
    end;
    -- GrantAck goes out now. The home may snoop from the next cycle.
    p.home[env_addr].owned := true;
  case ENV_SNOOP:
    p.snp.valid := true;
    p.snp.other := false;
    p.snp.addr := env_addr;
    p.home[env_addr].snooped := true;
  case ENV_OTHER_SNOOP:
    p.snp.valid := true;
    p.snp.other := true;
  case ENV_WB_ACK:
    -- The home takes the WriteBack or Evict and acks it in one cycle.
    if o.home[env_addr].owned then
      p.home[env_addr].owned := false;
      if !isundefined(o.home[env_addr].wb_data) then
        p.home[env_addr].mem := o.home[env_addr].wb_data;
      endif;
    else
      cover "stale WriteBack dropped" !isundefined(o.home[env_addr].wb_data);
    endif;
    p.home[env_addr].wb := WB_NONE;
    undefine p.home[env_addr].wb_data;
    found := false;
    for s: slot_t do
      if !isundefined(o.lines[s].tag) & o.lines[s].tag = env_addr &
         o.lines[s].state != L_INVALID then
        found := true;
        if o.lines[s].state != L_EVICTING then
          error "WbAck for a line not Evicting";
        endif;
        wb_ack := true;
        wb_ack_slot := s;
      endif;
    end;
    if !found then
      error "WbAck for a line not held";
    endif;
  else
  endswitch;

  -- SNOOP LOOKUP
  -- The snoop has its own CAM port. A request in I1 to the snooped line
  -- waits this cycle. The result is registered for the classify.
  cam_busy := o.snp.valid & !o.snp.other & o.i1.valid & o.snp.addr = o.i1.addr;
  p.cls := false;
  undefine p.cls_slot;
  if o.snp.valid then
    p.snp.valid := false;
    p.snp.other := false;
    undefine p.snp.addr;
  endif;
  if o.snp.valid & !o.snp.other then
    a := o.snp.addr;
    found := false;
    for s: slot_t do
      if o.lines[s].state != L_INVALID & o.lines[s].tag = a then
        found := true;
        if o.lines[s].state = L_FETCHING then
          error "snoop to a Fetching line";
        endif;
        cover "snoop finds the line Evicting in the send cycle"
          o.lines[s].state = L_EVICTING & o.home[a].wb = WB_REGISTERED;
        p.cls := true;
        p.cls_slot := s;
      endif;
    end;
    if !found then
      error "snoop to a line not held";
    endif;
  endif;

  -- YIELD
  -- The op in P2 and the issue hold each claim E1. A hit in I2 takes E1
  -- from either claim until the stage has given way HIT_YIELDS cycles in a
  -- row. Both claims share the count, and a cycle without a yield clears
  -- it. P2 keeps its op and P1 makes no pick, and the op tries again next
  -- cycle.
  hit_ok := i2_fast_ok(o);
  other_hit := other = OTHER_FAST;
  p2_full := o.p2_valid | o.p2_other;
  claimed := p2_full | hold;
  yield := (hit_ok | other_hit) & claimed & !claim_firm(o);
  hit_e1 := hit_ok & (!claimed | yield);
  other_e1 := other_hit & (!claimed | yield);
  if yield then
    p.yield_run := o.yield_run + 1;
  else
    p.yield_run := 0;
  endif;

  -- TURN
  -- In a cycle that no hit takes, the hold wins over the op in P2 once and
  -- the op issues on its turn the next time, with P1 picking as usual. An
  -- issue on the turn is no yield, so the count above is cleared.
  turn := HOLD_TURNS & hold & p2_full & o.p2_turn & !yield;
  p2_go := !yield & (!hold | turn);
  if hold & p2_full & !yield & !o.p2_turn then
    p.p2_turn := true;
  elsif p2_go then
    p.p2_turn := false;
  endif;
  cover "the hold keeps our op in P2 once" hold & o.p2_valid & !yield & !o.p2_turn;
  cover "the hold keeps an op of another line in P2 once" hold & o.p2_other & !yield & !o.p2_turn;

  if yield then
    assert o.yield_run < HIT_YIELDS "E1 claim gave way more than HIT_YIELDS times in a row";
    cover "a hit of another line takes E1 from our op in P2" o.p2_valid;
    cover "our hit takes E1 from an op of another line in P2" hit_ok & o.p2_other;
    cover "our op in P2 yields HIT_YIELDS times in a row"
      o.p2_valid & o.yield_run = HIT_YIELDS - 1 & !hold;
    cover "the classified line's op yields in the classify cycle"
      o.cls & o.p2_valid & o.p2_slot = o.cls_slot;
    cover "forced op yields HIT_YIELDS times in a row"
      o.p2_valid & o.lines[o.p2_slot].forced & o.yield_run = HIT_YIELDS - 1 & !hold;
    cover "fill head of a closed line yields"
      o.p2_valid & o.lines[o.p2_slot].snoop = SN_CLOSED & o.lines[o.p2_slot].state = L_FILLING;
    cover "our op yields while a snoop-first bit is set" o.p2_valid & urgent(o);
    cover "op of another line yields while a snoop-first bit is set" o.p2_other & urgent(o);
    cover "hit of another line takes E1 under our release read's hold" other_hit & issue_block;
    cover "our hit takes E1 under another line's hold" hit_ok & other_held;
    cover "a run of yields carries into the hold"
      o.yield_run > 0 & exists s: slot_t do o.lines[s].read_wait = 3 end;
  endif;
  cover "issue hold with the claim firm" hold & claim_firm(o);
  cover "another line's hold raised again" o.other_hold_again;

  -- P2: ISSUE FROM THE TABLE
  other_issue := o.p2_other & p2_go;
  if o.p2_valid then
    -- fp_hold stands for an FP add of the line still in E1 or E2 on the
    -- same lanes. The op is dropped and the line stays ready.
    if !o.lines[o.p2_slot].empty & p2_go & !fp_hold &
       (issuable(o.lines[o.p2_slot]) | !P2_RECHECK) then
      if isundefined(o.p2_head) then
        error "P2 issues with no entry read";
      endif;
      e := o.p2_head;
      pop_e := e;
      issue.valid := true;
      issue.slot := o.p2_slot;
      issue.addr := o.lines[o.p2_slot].tag;
      issue.seq := o.entries[e].seq;
      issue.fill := o.lines[o.p2_slot].state = L_FILLING;
      pop[o.p2_slot] := true;
      if issue.fill then
        p.lines[o.p2_slot].fill_issued := true;
      endif;
      if o.lines[o.p2_slot].forced then
        p.lines[o.p2_slot].forced := false;
        cover "snooped held line issues one waiting op" true;
      endif;
      cover "snooped Filling line issues its head" issue.fill & o.lines[o.p2_slot].snoop = SN_CLOSED;
      cover "our op issues after HIT_YIELDS yields" o.yield_run = HIT_YIELDS;
    endif;
    cover "P2 finds its pick closed"
      o.lines[o.p2_slot].snoop = SN_CLOSED & !o.lines[o.p2_slot].forced;
    assert !o.lines[o.p2_slot].empty "P2 finds its pick empty";
  endif;

  -- I2: ALLOCATE, APPEND OR FAST PATH
  i2_done := false;
  i2_alloc := false;
  fast := false;
  if o.i2.valid then
    -- An entry is held from I2 until the response leaves in E3. Chained
    -- entries keep their place in the table, issued ones are counted.
    found := false;
    for x: entry_t do
      if !found & !o.entries[x].valid then
        found := true;
        free_e := x;
      endif;
    end;
    found := entry_free(o);
    if found then
      if !o.i2.hit | o.lines[o.i2.slot].state = L_INVALID then
        -- Miss: take an Invalid slot, or wait for one.
        for s: slot_t do
          if !i2_alloc & o.lines[s].state = L_INVALID then
            i2_alloc := true;
            i2_alloc_slot := s;
          endif;
        end;
        if i2_alloc then
          i2_done := true;
          clear_line(p.lines[i2_alloc_slot]);
          p.lines[i2_alloc_slot].tag := o.i2.addr;
          start_fetch(p.lines[i2_alloc_slot], p.home[o.i2.addr]);
          append[i2_alloc_slot] := true;
          append_e := free_e;
        endif;
      else
        i2_done := true;
        assert hit_ok = ((o.lines[o.i2.slot].state = L_CLEAN | o.lines[o.i2.slot].state = L_DIRTY) &
                         o.lines[o.i2.slot].snoop = SN_NONE & o.lines[o.i2.slot].empty)
          "fast-path condition differs from the I2 record";
        if hit_e1 then
          assert !issue.valid & !other_issue "fast path meets an issue from P2";
          issue.valid := true;
          issue.slot := o.i2.slot;
          issue.addr := o.i2.addr;
          issue.seq := o.i2.seq;
          issue.fill := false;
          fast := true;
          cover "fast path" true;
        else
          append[o.i2.slot] := true;
          append_e := free_e;
          cover "append to a closed line" o.lines[o.i2.slot].snoop = SN_CLOSED;
          cover "append to an Evicting line" o.lines[o.i2.slot].state = L_EVICTING;
        endif;
      endif;
      if i2_done then
        if o.i2.hit & !i2_alloc then
          assert o.lines[o.i2.slot].tag = o.i2.addr "I2 hit on a slot of another line";
        endif;
        if !fast then
          p.entries[free_e].valid := true;
          p.entries[free_e].seq := o.i2.seq;
          undefine p.entries[free_e].next;
        endif;
      endif;
    endif;
    cover "I2 waits for a free entry" !found;
    assert found | !hit_ok "fast path without a free entry";
  endif;

  -- CHAIN UPDATE
  -- Head and tail are written here only. An append that meets the pop of the
  -- last entry makes the new entry the head.
  for s: slot_t do
    if pop[s] then
      p.entries[pop_e].valid := false;
      undefine p.entries[pop_e].seq;
      undefine p.entries[pop_e].next;
    endif;
    if pop[s] & append[s] then
      cover "append meets the pop of the last entry" o.lines[s].head = o.lines[s].tail;
      if o.lines[s].head = o.lines[s].tail then
        if APPEND_POP_ONE_PLACE then
          p.lines[s].head := append_e;
          p.lines[s].tail := append_e;
        else
          p.lines[s].empty := true;
          undefine p.lines[s].head;
          undefine p.lines[s].tail;
        endif;
      else
        p.lines[s].head := o.entries[pop_e].next;
        p.entries[o.lines[s].tail].next := append_e;
        p.lines[s].tail := append_e;
      endif;
    elsif pop[s] then
      if o.lines[s].head = o.lines[s].tail then
        p.lines[s].empty := true;
        undefine p.lines[s].head;
        undefine p.lines[s].tail;
      else
        p.lines[s].head := o.entries[pop_e].next;
      endif;
    elsif append[s] then
      if o.lines[s].empty | (i2_alloc & i2_alloc_slot = s) then
        p.lines[s].empty := false;
        p.lines[s].head := append_e;
        p.lines[s].tail := append_e;
      else
        p.entries[o.lines[s].tail].next := append_e;
        p.lines[s].tail := append_e;
      endif;
    endif;
  end;

  -- WBACK: THE SLOT IS FREED OR FETCHES AGAIN
  if wb_ack then
    if (FREE_SEES_APPEND & p.lines[wb_ack_slot].empty) |
       (!FREE_SEES_APPEND & o.lines[wb_ack_slot].empty) then
      clear_line(p.lines[wb_ack_slot]);
    else
      cover "WbAck turns the slot into a fetch" true;
      cover "WbAck meets an append" o.lines[wb_ack_slot].empty;
      start_fetch(p.lines[wb_ack_slot], p.home[env_addr]);
    endif;
  endif;

  -- I1: CAM SEARCH AND COMPARE WITH THE ALLOCATION IN I2
  if o.i1.valid & !cam_busy & (!o.i2.valid | i2_done) then
    p.i2.valid := true;
    p.i2.addr := o.i1.addr;
    p.i2.seq := o.i1.seq;
    p.i2.hit := false;
    undefine p.i2.slot;
    for s: slot_t do
      if o.lines[s].state != L_INVALID & o.lines[s].tag = o.i1.addr then
        p.i2.hit := true;
        p.i2.slot := s;
        cover "request hits an Evicting line in the send cycle"
          o.lines[s].state = L_EVICTING & o.home[o.i1.addr].wb = WB_REGISTERED;
      endif;
    end;
    if i2_alloc & o.i2.addr = o.i1.addr then
      p.i2.hit := true;
      p.i2.slot := i2_alloc_slot;
      cover "back-to-back misses to one line" true;
    endif;
    clear_req(p.i1);
  elsif i2_done then
    clear_i2(p.i2);
  endif;

  -- PORT: NEW REQUEST
  -- The fabric holds no credit while the head register stays occupied.
  assert p.i1.valid != port_free(o) "request input left out wrongly";
  if req_valid & !p.i1.valid then
    p.i1.valid := true;
    p.i1.addr := req_addr;
    p.i1.seq := o.next_seq[req_addr];
    p.next_seq[req_addr] := (o.next_seq[req_addr] + 1) % SEQS;
  endif;

  -- SNOOP CLASSIFY: CLOSE, FORCED OP AND OWED OPS
  -- The line is closed at the end of the cycle after its lookup, from the
  -- records of that cycle. Ops issued in the classify cycle count as in
  -- flight. The force is judged from the op that issues, which is I2's when
  -- the op in P2 yields, so an op of the line that stays in P2 becomes the
  -- forced op. The chain is taken after this cycle's append, which only a
  -- request waiting in I2 for an entry can make.
  if o.cls then
    classified := o.cls_slot;
    a := o.lines[classified].tag;
    if o.lines[classified].state = L_EVICTING then
      p.lines[classified].snoop := SN_EVICTING;
      cover "snoop to an Evicting line" true;
    elsif held(o.lines[classified].state) then
      assert o.lines[classified].snoop = SN_NONE "second snoop to a closed line";
      p.lines[classified].snoop := SN_CLOSED;
      cover "snoop to Filling line before its head issued"
        o.lines[classified].state = L_FILLING & !o.lines[classified].fill_issued;
      -- Ops in flight at the close complete before the release.
      busy := o.lines[classified].inflight > 0 | (issue.valid & issue.slot = classified);
      p.lines[classified].snoop_ops := busy;
      p.lines[classified].snoop_owed := !p.lines[classified].empty | busy;
      if !FORCE_FROM_ISSUE then
        busy := o.lines[classified].inflight > 0 | may_issue(o, classified);
      endif;
      p.lines[classified].forced := FORCE_ONE_OP & o.lines[classified].state != L_FILLING &
                                    !busy & !p.lines[classified].empty;
      cover "classify forces the line's op that stays in P2"
        p.lines[classified].forced & o.p2_valid & o.p2_slot = classified;
    else
      error "classify finds the line neither held nor Evicting";
    endif;
  endif;

  -- E5: LINE STORE WRITE
  if o.e5.valid then
    if !held(o.lines[o.e5.slot].state) then
      error "op wrote a line not Filling, UniqueClean or UniqueDirty";
    endif;
    assert o.lines[o.e5.slot].tag = o.e5.addr "op wrote a slot that holds another line";
    if o.e5.writes | o.e5.fill then
      p.lines[o.e5.slot].data := o.e5.value;
    endif;
    if o.e5.fill then
      p.lines[o.e5.slot].state := (o.e5.writes ? L_DIRTY : L_CLEAN);
      undefine p.lines[o.e5.slot].fill;
      undefine p.lines[o.e5.slot].fill_issued;
    elsif o.e5.writes then
      p.lines[o.e5.slot].state := L_DIRTY;
    endif;
    p.lines[o.e5.slot].inflight := p.lines[o.e5.slot].inflight - 1;
  endif;
  if o.e5.valid & (o.e5.writes | o.e5.fill) then
    p.retire.valid := true;
    p.retire.slot := o.e5.slot;
    p.retire.value := o.e5.value;
  else
    p.retire.valid := false;
    undefine p.retire.slot;
    undefine p.retire.value;
  endif;
  p.e5 := o.e4;
  p.e4 := o.e3;


  -- E2: FORWARDING AND ALU
  if o.e2.valid then
    if o.e2.fill then
      old := o.lines[o.e2.slot].fill;
      undefine p.lines[o.e2.slot].fill;
    elsif o.e3.valid & o.e3.slot = o.e2.slot & o.e3.writes then
      old := o.e3.value;
    elsif o.e4.valid & o.e4.slot = o.e2.slot & o.e4.writes then
      old := o.e4.value;
    elsif o.e5.valid & o.e5.slot = o.e2.slot & (o.e5.writes | o.e5.fill) then
      old := o.e5.value;
    elsif o.retire.valid & o.retire.slot = o.e2.slot then
      old := o.retire.value;
    else
      old := o.e2.rdata;
    endif;
    assert old = o.val[o.e2.addr] "op read a stale value";
    assert o.e2.seq = o.next_exec[o.e2.addr] "ops of one line out of order";
    assert held(o.lines[o.e2.slot].state) "op executed on a line not held";
    p.next_exec[o.e2.addr] := (o.e2.seq + 1) % SEQS;
    writes := o.e2.seq % 2 = 0;
    p.e3 := o.e2;
    undefine p.e3.rdata;
    undefine p.e3.seq;
    p.e3.writes := writes;
    if writes then
      p.e3.value := (old + 1) % VALUES;
      p.val[o.e2.addr] := (old + 1) % VALUES;
    elsif o.e2.fill then
      p.e3.value := old;
    else
      undefine p.e3.value;
    endif;
    if o.lines[o.e2.slot].snoop = SN_CLOSED then
      p.lines[o.e2.slot].snoop_ops := true;
    endif;
  else
    clear_op(p.e3);
  endif;

  -- E1: LINE STORE READ
  p.e2 := o.e1;
  if o.e1.valid & !o.e1.fill then
    p.e2.rdata := o.lines[o.e1.slot].data;
  endif;
  port_busy := (o.e1.valid & !o.e1.fill) | o.e1_other;

  -- ISSUE INTO E1
  p.e1 := issue;
  other_fast := !(claimed & claim_firm(o));
  p.e1_other := other_issue | other_e1;
  p.other_hold_again := other_held & ((issue.valid & !issue.fill) | other_issue | other_e1);
  cover "our forced op issues on its turn" turn & issue.valid & o.lines[issue.slot].forced;
  cover "another line's hold raised again by an op on its turn"
    turn & other_held & ((issue.valid & !issue.fill) | other_issue);
  assert other_e1 = (other = OTHER_FAST & other_fast) "fast-path hit of another line lost";
  assert o.i2.valid | other_fast = other_fast_issues(o, other_hold)
    "fast-path input left out wrongly";
  assert !o.p2_valid | fp_hold | yield | pop[o.p2_slot] = p2_issues(o, false, other_hold)
    "FP hold input left out wrongly";
  if issue.valid then
    p.lines[issue.slot].inflight := p.lines[issue.slot].inflight + 1;
  endif;

  -- EVICTION SEND
  -- Evict carries no data and leaves at once. WriteBack waits for its victim
  -- read, from the next cycle on.
  for s: slot_t do
    if o.lines[s].state = L_EVICTING & o.home[o.lines[s].tag].wb = WB_REGISTERED then
      a := o.lines[s].tag;
      if o.lines[s].evict_dirty then
        p.home[a].wb := WB_READ;
      else
        p.home[a].wb := WB_SENT;
        undefine p.home[a].wb_data;
      endif;
    endif;
  end;

  -- EVICTOR
  -- The check takes a held line that is not pinned by I1 or I2, with an empty
  -- chain and no op in flight, and marks it Evicting at the end of the cycle.
  -- It leaves alone the line a snoop looks up and the line it classifies,
  -- because the classify closes that line from the records of its cycle. The
  -- request goes out of the eviction register in the next cycle.
  eligible := false;
  for s: slot_t do
    if !eligible &
       (o.lines[s].state = L_CLEAN | o.lines[s].state = L_DIRTY) &
       !(o.snp.valid & !o.snp.other & o.snp.addr = o.lines[s].tag & EVICT_SKIPS_LOOKUP) &
       !(o.cls & o.cls_slot = s & EVICT_SKIPS_LOOKUP) &
       !(o.i1.valid & o.i1.addr = o.lines[s].tag) &
       !(o.i2.valid & o.i2.addr = o.lines[s].tag) &
       o.lines[s].empty & o.lines[s].inflight = 0 &
       (o.lines[s].snoop = SN_NONE | !EVICT_SKIPS_CLOSED) then
      eligible := true;
      victim := s;
    endif;
  end;
  evict_ok := eligible;
  assert evict_ok = evict_takes(o) "evict input left out wrongly";
  if evict & evict_ok then
    a := o.lines[victim].tag;
    assert !ops_in_pipe(o, victim) & !(issue.valid & issue.slot = victim)
      "eviction of a line with an op in flight";
    assert !append[victim] "eviction of a line that a request joins";
    -- Checked directly only with both rules on, so that a variant without
    -- one of them shows the consequence.
    assert p.lines[victim].snoop = SN_NONE | !(EVICT_SKIPS_CLOSED & EVICT_SKIPS_LOOKUP)
      "eviction of a snoop-closed line";
    assert o.home[a].wb = WB_NONE "eviction with a writeback outstanding";
    p.lines[victim].state := L_EVICTING;
    p.lines[victim].evict_dirty := o.lines[victim].state = L_DIRTY;
    p.lines[victim].victim_read := o.lines[victim].state = L_DIRTY;
    p.home[a].wb := WB_REGISTERED;
    cover "eviction" true;
  endif;

  -- SNOOP ANSWER
  -- The answer reads the line only when it is dirty, and only in a cycle in
  -- which E1 needs no read. A SnpResp that gives up its line waits while a
  -- line read of another line is granted, because that line is given up in
  -- the next cycle too.
  answered := false;
  clean_ready := false;
  for s: slot_t do
    if !answered &
       ((o.lines[s].snoop = SN_CLOSED & o.lines[s].inflight = 0 & !o.lines[s].forced &
         (o.lines[s].state != L_FILLING | !FILL_HEAD_FIRST)) |
        o.lines[s].snoop = SN_EVICTING) then
      a := o.lines[s].tag;
      if o.lines[s].state = L_DIRTY |
         (o.lines[s].state = L_EVICTING & o.lines[s].evict_dirty) then
        if port_busy then
          if o.lines[s].read_wait < 4 + HIT_YIELDS then
            p.lines[s].read_wait := o.lines[s].read_wait + 1;
          else
            error "release read waited more than 4 + HIT_YIELDS cycles";
          endif;
        else
          answered := true;
          port_busy := true;
          assert o.lines[s].data = o.val[a] "snoop answered with stale data";
          p.home[a].mem := o.lines[s].data;
        endif;
      elsif o.lines[s].snoop = SN_CLOSED then
        clean_ready := !port_busy & !o.other_read_seen;
        if other_read then
          port_busy := true;
          p.other_read_seen := true;
          cover "SnpResp waits for a line read of another line" true;
        else
          answered := true;
          assert o.home[a].mem = o.val[a] "clean snoop answer over stale memory";
        endif;
      else
        answered := true;
        assert o.home[a].mem = o.val[a] "clean snoop answer over stale memory";
      endif;
      if answered then
        cover "release read waited 4 + HIT_YIELDS cycles" o.lines[s].read_wait = 4 + HIT_YIELDS;
        cover "snoop answered at the bound" CHECK_BOUND & o.age[a] + 1 = SNOOP_BOUND;
        cover "snoop answered after a line read of another line" o.other_read_seen;
        assert !ops_in_pipe(o, s) & !(issue.valid & issue.slot = s)
          "snoop answered with an op of the line in flight";
        if o.lines[s].snoop = SN_CLOSED then
          assert o.lines[s].snoop_ops | !o.lines[s].snoop_owed
            "snooped line released with ops pending and none performed since the snoop";
        endif;
        assert o.home[a].owned & o.home[a].snooped "snoop answer the home does not wait for";
        p.home[a].owned := false;
        p.home[a].snooped := false;
        p.age[a] := 0;
        p.other_read_seen := false;
        p.lines[s].read_wait := 0;
        if o.lines[s].snoop = SN_EVICTING then
          p.lines[s].snoop := SN_NONE;
        else
          p.lines[s].snoop := SN_SENT;
        endif;
      endif;
    endif;
  end;
  assert clean_ready = other_read_blocks(o) "other-line read input left out wrongly";

  -- SNOOP RELEASE
  -- A line is given up in the cycle after its answer. The next state is
  -- decided from the chain after this cycle's append.
  for s: slot_t do
    if o.lines[s].snoop = SN_SENT then
      a := o.lines[s].tag;
      assert !ops_in_pipe(o, s) & !(issue.valid & issue.slot = s)
        "snoop released with an op of the line in flight";
      if (FREE_SEES_APPEND & p.lines[s].empty) |
         (!FREE_SEES_APPEND & o.lines[s].empty) then
        clear_line(p.lines[s]);
      else
        cover "release with a chain left refetches" true;
        cover "release meets an append" o.lines[s].empty;
        p.lines[s].snoop := SN_NONE;
        undefine p.lines[s].snoop_owed;
        undefine p.lines[s].snoop_ops;
        p.lines[s].forced := false;
        start_fetch(p.lines[s], p.home[a]);
      endif;
    endif;
  end;

  -- VICTIM READ FOR A WRITEBACK
  for s: slot_t do
    if o.lines[s].state = L_EVICTING & o.lines[s].victim_read &
       o.home[o.lines[s].tag].wb = WB_READ & !port_busy then
      port_busy := true;
      assert o.lines[s].data = o.val[o.lines[s].tag] "WriteBack carries stale data";
      p.lines[s].victim_read := false;
      p.home[o.lines[s].tag].wb := WB_SENT;
      p.home[o.lines[s].tag].wb_data := o.lines[s].data;
      cover "victim read" true;
    endif;
  end;

  -- P1: PICK FROM THE REGISTERED READY VECTOR
  -- Fills and snooped lines come first, then the others. A line of another
  -- address in the class of this one takes turns with it.
  pick_valid := false;
  pick_other := false;
  if !p2_go then
    -- The P2 registers and the round robin are held.
    assert other != OTHER_READY "other-line input left out wrongly";
  else
    for s: slot_t do
      if !pick_valid & o.ready[s] & o.ready_first[s] & !masked[s] then
        pick_valid := true;
        pick := s;
      endif;
    end;
    for s: slot_t do
      if !pick_valid & o.ready[s] & !masked[s] then
        pick_valid := true;
        pick := s;
      endif;
    end;
    other_wins := !pick_valid | o.rr_other;
    assert other_wins = other_ready_wins(o, other_hold) "other-line input left out wrongly";
    if other = OTHER_READY & other_wins then
      pick_valid := false;
      pick_other := true;
      p.rr_other := false;
    elsif pick_valid then
      p.rr_other := true;
    endif;
    p.p2_other := pick_other;
    p.p2_valid := pick_valid;
    undefine p.p2_head;
    if pick_valid then
      p.p2_slot := pick;
      -- HEAD REGISTER
      -- A line picked again while it is in P2 takes the entry after the P2
      -- op, read in this cycle, but only if that op issued.
      cover "line picked again while its P2 op is dropped"
        o.p2_valid & o.p2_slot = pick & !pop[pick];
      if o.p2_valid & o.p2_slot = pick & (pop[pick] | !BYPASS_AFTER_ISSUE) then
        cover "line picked two cycles running issues through the bypass" pop[pick];
        if !isundefined(o.p2_head) then
          if !isundefined(o.entries[o.p2_head].next) then
            p.p2_head := o.entries[o.p2_head].next;
          endif;
        endif;
      elsif !o.lines[pick].empty then
        p.p2_head := o.lines[pick].head;
      endif;
    else
      undefine p.p2_slot;
    endif;
  endif;
  -- The ready bits load from the records as they stand in this cycle, and
  -- from the P2 line of this cycle, so they lag the records by one cycle.
  -- The classify loads the first bit of its line at once when no op of the
  -- line is in flight or may issue, as the tracker does from registers.
  for s: slot_t do
    snoop_first := o.cls & o.cls_slot = s & !ops_in_pipe(o, s) & !may_issue(o, s);
    p.ready[s] := issuable(o.lines[s]) & !masked[s];
    p.ready_first[s] := issuable(o.lines[s]) & (priority(o.lines[s]) | snoop_first) &
                        !masked[s];
  end;

  -- SNOOP AGE
  for x: addr_t do
    if CHECK_BOUND & p.home[x].snooped then
      assert o.age[x] + 1 < SNOOP_BOUND "snoop not answered within the bound";
      p.age[x] := o.age[x] + 1;
    endif;
  end;

  -- IDLE FIELDS
  -- A field that no later cycle reads before it is written again is
  -- cleared, so that states which differ only there are stored once. The
  -- retire register matters only to an op of its slot in E2 next cycle, and
  -- E1 of another line only to a read of the port. Memory is stale while
  -- the home counts a dirty line of ours as owned, and the answer or the
  -- WbAck writes it before anything reads it.
  if p.retire.valid & !(p.e2.valid & !p.e2.fill & p.e2.slot = p.retire.slot) then
    p.retire.valid := false;
    undefine p.retire.slot;
    undefine p.retire.value;
  endif;
  if !exists s: slot_t do
       p.lines[s].snoop = SN_CLOSED | p.lines[s].snoop = SN_EVICTING |
       (p.lines[s].state = L_EVICTING & p.lines[s].victim_read)
     end then
    p.e1_other := false;
  endif;
  for s: slot_t do
    if p.lines[s].state = L_DIRTY |
       (p.lines[s].state = L_EVICTING & p.lines[s].evict_dirty) then
      if p.home[p.lines[s].tag].owned then
        undefine p.home[p.lines[s].tag].mem;
      endif;
    endif;
  end;

  normalize();
end;
end;

-- INVARIANTS

ruleset s: slot_t do
  invariant "in-flight count matches the pipeline"
    p.lines[s].inflight =
      (in_stage(p.e1, s) ? 1 : 0) + (in_stage(p.e2, s) ? 1 : 0) +
      (in_stage(p.e3, s) ? 1 : 0) + (in_stage(p.e4, s) ? 1 : 0) +
      (in_stage(p.e5, s) ? 1 : 0);

  invariant "held line is owned at the home until its release"
    (held(p.lines[s].state) & p.lines[s].snoop != SN_SENT) -> p.home[p.lines[s].tag].owned;

  invariant "a line with a chain is not Invalid"
    !p.lines[s].empty -> p.lines[s].state != L_INVALID;

  invariant "one slot per line"
    forall t: slot_t do
      (s != t & p.lines[s].state != L_INVALID & p.lines[t].state != L_INVALID) ->
        p.lines[s].tag != p.lines[t].tag
    end;
end;

invariant "a turn belongs to an op in P2"
  p.p2_turn -> (p.p2_valid | p.p2_other);

ruleset x: addr_t do
  invariant "memory holds the line when the home owns it"
    (!p.home[x].owned & p.home[x].wb != WB_SENT) -> p.home[x].mem = p.val[x];
end;

-- Every entry in the table lies on the chain of a line, once.
function chained(e: entry_t): 0..ENTRIES;
var
  n: 0..ENTRIES;
  x: entry_t;
  more: boolean;
begin
  n := 0;
  for s: slot_t do
    if !p.lines[s].empty then
      x := p.lines[s].head;
      more := true;
      for step: entry_t do
        if more then
          if x = e then
            n := n + 1;
          endif;
          if x = p.lines[s].tail then
            more := false;
          else
            x := p.entries[x].next;
          endif;
        endif;
      end;
      assert !more "chain longer than the table";
    endif;
  end;
  return n;
end;

ruleset e: entry_t do
  invariant "every chained entry is on one chain"
    p.entries[e].valid = (chained(e) = 1) & chained(e) <= 1;
end;

-- From every reachable state, every chained entry can issue.
liveness "every chained entry can issue"
  forall e: entry_t do !p.entries[e].valid end;
