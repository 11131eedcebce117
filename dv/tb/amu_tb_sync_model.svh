// SYNC OP RECORD
// One per barrier op or wait that passed decode. The expectations hold every
// answer that some order allowed by the specification gives.
class amu_sync_rec;
  amu_op op;
  bit [63:0] key;
  bit is_wait;
  int barrier;
  bit resolved;
  bit can_err;  // ERR_BARRIER
  bit [63:0] ok_data[$];
  bit can_park;
  bit [63:0] np_data[$];
  bit np_window;  // the key table or the park quota was full near it

  // wake obligation
  bit obliged;
  int unsigned oblige_cycle;
  int unsigned oblige_extra;
  longint unsigned oblige_starved;
  string oblige_what;

  function string expectations();
    string s = "";
    if (can_err) s = {s, " ERR_BARRIER"};
    foreach (ok_data[i]) s = {s, $sformatf(" OK 0x%0h", ok_data[i])};
    if (can_park) s = {s, " parked (WOKEN)"};
    foreach (np_data[i]) s = {s, $sformatf(" NOT_PARKED 0x%0h", np_data[i])};
    return s;
  endfunction
endclass

class amu_bar_hyp;
  bit enable;
  int unsigned participants;
  int unsigned count;
  bit [15:0] generation;
  int unsigned next;  // setups applied so far

  function amu_bar_hyp copy();
    amu_bar_hyp h = new();
    h.enable = enable;
    h.participants = participants;
    h.count = count;
    h.generation = generation;
    h.next = next;
    return h;
  endfunction

  function bit same(amu_bar_hyp h);
    return enable == h.enable && participants == h.participants && count == h.count &&
        generation == h.generation && next == h.next;
  endfunction
endclass

typedef struct {
  int unsigned access;  // first access cycle
  int unsigned done;  // cycle PREADY was seen, 0 while held
  bit is_gen;
  bit enable;
  int unsigned participants;
  bit [15:0] generation;
} amu_bar_setup_t;

class amu_bar_rec;
  amu_bar_hyp hyps[$];
  amu_bar_setup_t setups[$];
  amu_op pending[$];
  amu_sync_rec parked[$];
  int unsigned arrivals;
  int unsigned completions;
  int unsigned wraps;

  function new();
    amu_bar_hyp h = new();
    h.enable = 1'b0;
    h.participants = 1;
    h.count = 0;
    h.generation = '0;
    h.next = 0;
    hyps.push_back(h);
  endfunction
endclass

class amu_key_snap;
  int unsigned waits;
  int unsigned keys[bit [63:0]];
endclass

// BARRIERS AND THE WAIT MONITOR
class amu_sync_model;
  amu_tb_cfg cfg;
  amu_ref_model model;
  amu_rsp_sink rsp_sink;
  amu_apb_driver apb;

  amu_bar_rec bars[];  // barriers 0 to BARRIERS-1 of the build
  amu_sync_rec waits_out[bit [15:0]];
  amu_sync_rec line_parked[line_addr_t][$];
  amu_op line_waits[line_addr_t][$];  // every WAIT_ADDR, kept a while after its answer
  amu_sync_rec obliged[$];
  amu_key_snap recent[$];
  int unsigned select;  // BAR_SELECT keeps its 6 bits, also at BARRIERS or more
  bit drain_started;
  int unsigned drain_cycle;
  int unsigned cycle;
  longint unsigned rsp_starved;
  longint unsigned starved_at[int unsigned];  // rsp_starved by cycle, for events found late

  // figures for the tests
  int unsigned wake_bound = 200;
  int unsigned drain_bound_extra = 1000;
  int unsigned hyp_max_seen;
  int unsigned woken_count;
  int unsigned not_parked_count;
  int unsigned obliged_count;
  int unsigned worst_wake;  // cycles from an obligation to its answer, less starved cycles

  function new(amu_tb_cfg cfg, amu_ref_model model);
    this.cfg   = cfg;
    this.model = model;
    bars = new[cfg.barriers];
    foreach (bars[b]) bars[b] = new();
  endfunction

  function bit bar_exists(int b);
    return b >= 0 && b < int'(cfg.barriers);
  endfunction

  function int unsigned key_limit();
    return (cfg.lines / 2 < cfg.monitor_keys) ? cfg.lines / 2 : cfg.monitor_keys;
  endfunction

  function int unsigned park_quota();
    return 3 * cfg.entries / 4;
  endfunction

  // DECODE AND ARRIVAL
  function void decode(amu_op op);
    amu_sync_rec w;
    if (op.flit.opcode != OP_WAIT_ADDR && op.flit.addr >= cfg.barriers) begin
      op.dec_status = ST_ERR_BARRIER;
      return;
    end
    w = new();
    w.op = op;
    w.is_wait = op.flit.opcode != OP_BARRIER_ARRIVE;
    if (op.flit.opcode == OP_WAIT_ADDR) begin
      op.line_op = 1'b1;
      w.barrier = -1;
      w.key = {1'b1, 18'd0, line_of(op.flit.addr), op.flit.addr[5:3]};
    end else begin
      w.barrier = int'(op.flit.addr[5:0]);
      w.key = 64'(op.flit.addr[5:0]);
    end
    op.sync = w;
  endfunction

  function void on_request(amu_op op, int unsigned now);
    amu_sync_rec w = op.sync;
    if (w == null) return;
    if (w.is_wait) begin
      waits_out[{op.flit.src, op.flit.txn}] = w;
      foreach (recent[i]) if (snap_allows(recent[i], w.key)) w.np_window = 1'b1;
    end
    if (w.barrier >= 0) bars[w.barrier].pending.push_back(op);
    else line_waits[line_of(op.flit.addr)].push_back(op);
  endfunction

  function bit snap_allows(amu_key_snap s, bit [63:0] own);
    int unsigned others = s.keys.num() - (s.keys.exists(own) ? 1 : 0);
    return s.waits >= park_quota() || others >= key_limit();
  endfunction

  // RESPONSES
  // Returns 1 when the response belongs to the sync model.
  function bit on_response(amu_op op, int unsigned now);
    amu_sync_rec w = op.sync;
    if (w == null) return 1'b0;
    cycle = now;
    poll_apb();
    if (w.is_wait) begin
      amu_key_snap s = snapshot();
      if (snap_allows(s, w.key)) w.np_window = 1'b1;
      waits_out.delete({op.flit.src, op.flit.txn});
    end
    if (op.rsp.status == ST_WOKEN) woken_count++;
    if (op.rsp.status == ST_NOT_PARKED) not_parked_count++;
    if (w.obliged) begin
      longint unsigned starved = rsp_starved - w.oblige_starved;
      longint unsigned took = now - w.oblige_cycle;
      if (took > starved && took - starved > worst_wake) worst_wake = int'(took - starved);
    end
    if (w.barrier < 0) begin
      if (!w.resolved) return 1'b0;
      mark_answered(model.line_rec(line_of(op.flit.addr)), op);
      check_wait_addr(model.line_rec(line_of(op.flit.addr)), w);
      return 1'b1;
    end
    if (w.resolved) check_against(w);
    else resolve_barrier(w.barrier);
    return 1'b1;
  endfunction

  // WAIT_ADDR AT ITS TURN IN ITS LINE
  // The wait writes nothing, so later ops of the line resolve without
  // waiting for its answer.
  function void resolve_wait(amu_line_rec rec, amu_op op);
    amu_sync_rec w = op.sync;
    bit [63:0] mask = size_mask(op.flit.size);
    bit [63:0] old = '0;
    int unsigned offset = op.flit.addr[LINE_OFFSET_W-1:0];
    for (int b = 0; b < size_bytes(op.flit.size); b++) old[8*b+:8] = rec.value[8*(offset+b)+:8];
    w.resolved   = 1'b1;
    op.resolved  = 1'b1;
    op.performed = 1'b1;
    if (old != (op.flit.compare & mask)) begin
      w.ok_data.push_back(old);
      op.exp_status = ST_OK;
      op.exp_data   = old;
    end else begin
      w.can_park = 1'b1;
      w.np_data.push_back(old);
      op.exp_status = ST_WOKEN;
      op.exp_data   = '0;
      if (!op.have_rsp) begin
        line_parked[rec.line].push_back(w);
        if (drain_started)
          oblige(w, (cycle > drain_cycle) ? cycle : drain_cycle, "the drain", drain_bound_extra);
      end
    end
    rec.hist.push_back('{op.arrival, op.have_rsp ? op.rsp_cycle : 32'hFFFF_FFFF, rec.value, 1'b0,
                       1'b1, op.have_rsp, 1'b0, op.ahead, op.flit.opcode, op.link_index});
    if (op.have_rsp) check_wait_addr(rec, w);
  endfunction

  function void mark_answered(amu_line_rec rec, amu_op op);
    foreach (rec.hist[i]) begin
      if (rec.hist[i].link_index == op.link_index && rec.hist[i].arrival == op.arrival) begin
        rec.hist[i].answered  = 1'b1;
        rec.hist[i].rsp_cycle = op.rsp_cycle;
      end
    end
  endfunction

  function void check_wait_addr(amu_line_rec rec, amu_sync_rec w);
    amu_op op = w.op;
    int unsigned beat;
    if (op.rsp.status == ST_ERR_FETCH) begin
      if (!model.fetch_error_allowed(rec, op) || op.rsp.data != 0)
        tb_fail($sformatf(
                "%s: ERR_FETCH data 0x%016h in cycle %0d without a Grant with error in reach",
                op.describe(),
                op.rsp.data,
                op.rsp_cycle
                ));
      return;
    end
    if (model.fetch_error_required(rec, op, beat))
      tb_fail($sformatf(
              "%s: expected ERR_FETCH (Grant with error in cycle %0d), seen %s in cycle %0d",
              op.describe(),
              beat,
              status_name(
                  op.rsp.status
              ),
              op.rsp_cycle
              ));
    check_against(w);
  endfunction

  function bit np_allowed(amu_sync_rec w);
    if (w.np_window) return 1'b1;
    return drain_started && w.op.rsp_cycle > drain_cycle;
  endfunction

  function bit rsp_matches(amu_sync_rec w, amu_status_e st, bit [63:0] data);
    case (st)
      ST_ERR_BARRIER: return w.can_err && data == 0;
      ST_OK: begin
        foreach (w.ok_data[i]) if (w.ok_data[i] == data) return 1'b1;
        return 1'b0;
      end
      ST_WOKEN: return w.can_park && data == 0;
      ST_NOT_PARKED: begin
        if (!w.can_park) return 1'b0;
        foreach (w.np_data[i]) if (w.np_data[i] == data) return np_allowed(w);
        return 1'b0;
      end
      default: return 1'b0;
    endcase
  endfunction

  function void check_against(amu_sync_rec w);
    amu_op op = w.op;
    if (rsp_matches(w, op.rsp.status, op.rsp.data)) return;
    if (op.rsp.status == ST_NOT_PARKED && w.can_park)
      tb_fail($sformatf(
              "%s: NOT_PARKED data 0x%016h in cycle %0d, but the wait had to park: no full key table or park quota from 8 cycles before it%s",
              op.describe(),
              op.rsp.data,
              op.rsp_cycle,
              drain_started ? $sformatf(
                  ", drain started in cycle %0d", drain_cycle
              ) : ""
              ));
    tb_fail($sformatf(
            "%s: seen %s data 0x%016h in cycle %0d, expected one of:%s",
            op.describe(),
            status_name(
                op.rsp.status
            ),
            op.rsp.data,
            op.rsp_cycle,
            w.expectations()
            ));
  endfunction

  // LINE EVENTS
  // A wait that arrived ahead of an op and had no answer at the snoop is the
  // oldest op the forward-progress rule names, and a parked wait has been
  // performed.
  function bit wait_ahead(amu_line_rec rec, amu_release_t rel, int unsigned link_index);
    amu_op keep[$];
    bit found = 1'b0;
    if (!line_waits.exists(rec.line)) return 1'b0;
    foreach (line_waits[rec.line][i]) begin
      amu_op w = line_waits[rec.line][i];
      if (w.have_rsp && w.rsp_cycle + 4000 < cycle) continue;
      keep.push_back(w);
      if (w.link_index < link_index && w.arrival + 2 <= rel.snoop_cycle &&
          (!w.have_rsp || w.rsp_cycle >= rel.snoop_cycle) &&
          w.link_index < model.requests_counted(
              rel.snoop_cycle
          ))
        found = 1'b1;
    end
    line_waits[rec.line] = keep;
    return found;
  endfunction

  function void on_line_write(amu_line_rec rec, amu_op op);
    amu_sync_rec keep[$];
    if (!line_parked.exists(rec.line)) return;
    foreach (line_parked[rec.line][i]) begin
      amu_sync_rec w = line_parked[rec.line][i];
      if (w.op.have_rsp) continue;
      if (w.op.flit.addr[5:3] == op.flit.addr[5:3])
        oblige(w, op.have_rsp ? op.rsp_cycle : cycle, $sformatf(
               "%s arrived in cycle %0d", op_name(op.flit.opcode), op.arrival));
      keep.push_back(w);
    end
    line_parked[rec.line] = keep;
  endfunction

  // Waits that must be in the released state lose their key with the line.
  function void on_release(amu_line_rec rec, amu_release_t rel, int lo);
    if (!line_parked.exists(rec.line)) return;
    for (int i = 0; i < lo && i < rec.hist.size(); i++) begin
      if (rec.hist[i].op != OP_WAIT_ADDR) continue;
      foreach (line_parked[rec.line][j]) begin
        amu_sync_rec w = line_parked[rec.line][j];
        if (!w.op.have_rsp && w.op.link_index == rec.hist[i].link_index &&
            w.op.arrival == rec.hist[i].arrival)
          oblige(w, rel.cycle, $sformatf("%s of the line", rel.what));
      end
    end
  endfunction

  // BARRIER ORDER
  function void apply_setup(amu_bar_hyp h, amu_bar_setup_t s);
    if (s.is_gen) h.generation = s.generation;
    else begin
      h.enable = s.enable;
      h.participants = s.participants;
      h.count = 0;
    end
    h.next++;
  endfunction

  function void add_hyp(ref amu_bar_hyp list[$], input amu_bar_hyp h);
    foreach (list[i]) if (list[i].same(h)) return;
    list.push_back(h);
  endfunction

  // The state the op meets: every setup write whose first access cycle is
  // at or before the op's arrival is applied ahead of it.
  function void expand(amu_bar_rec bar, amu_bar_hyp h, int unsigned arrival,
                       ref amu_bar_hyp out[$]);
    amu_bar_hyp cur = h.copy();
    while (cur.next < bar.setups.size() && arrival >= bar.setups[cur.next].access)
    apply_setup(cur, bar.setups[cur.next]);
    out.push_back(cur);
  endfunction

  // Applies the op to one state and records its answer.
  function void apply_op(amu_bar_hyp h, amu_op op, amu_sync_rec exp);
    if (!h.enable) begin
      exp.can_err = 1'b1;
      return;
    end
    if (op.flit.opcode == OP_BARRIER_ARRIVE) begin
      bit done = h.count + 1 >= h.participants;
      exp.ok_data.push_back({31'd0, done, 16'd0, h.generation});
      if (done) begin
        h.count = 0;
        h.generation++;
      end else h.count++;
    end else if (h.generation != op.flit.compare[15:0]) exp.ok_data.push_back(64'(h.generation));
    else begin
      exp.can_park = 1'b1;
      exp.np_data.push_back(64'(h.generation));
    end
  endfunction

  function void merge_exp(amu_sync_rec w, amu_sync_rec e);
    if (e.can_err) w.can_err = 1'b1;
    foreach (e.ok_data[i])
    if (!(e.ok_data[i] inside {w.ok_data})) w.ok_data.push_back(e.ok_data[i]);
    if (e.can_park) w.can_park = 1'b1;
    foreach (e.np_data[i])
    if (!(e.np_data[i] inside {w.np_data})) w.np_data.push_back(e.np_data[i]);
  endfunction

  // Barrier ops are checked in arrival order. An arrival waits for its
  // answer, a wait is taken once no later setup can come before it.
  function void resolve_barrier(int b);
    amu_bar_rec bar = bars[b];
    while (bar.pending.size() > 0) begin
      amu_op op = bar.pending[0];
      amu_sync_rec w = op.sync;
      amu_bar_hyp next_hyps[$];
      bit park_then_setup = 1'b1;  // every order that parks it has a setup after it
      int unsigned park_wake = 0;
      if (!op.have_rsp && !(w.is_wait && cycle >= op.arrival)) break;
      void'(bar.pending.pop_front());
      foreach (bar.hyps[i]) begin
        amu_bar_hyp options[$];
        expand(bar, bar.hyps[i], op.arrival, options);
        foreach (options[k]) begin
          amu_sync_rec e = new();
          e.op = op;
          e.np_window = w.np_window;
          apply_op(options[k], op, e);
          if (op.have_rsp && !rsp_matches(e, op.rsp.status, op.rsp.data)) continue;
          if (e.can_park && options[k].next < bar.setups.size()) begin
            if (bar.setups[options[k].next].done > park_wake)
              park_wake = bar.setups[options[k].next].done;
          end else if (e.can_park) park_then_setup = 1'b0;
          merge_exp(w, e);
          add_hyp(next_hyps, options[k]);
        end
      end
      w.resolved  = 1'b1;
      op.resolved = 1'b1;
      if (next_hyps.size() == 0) begin
        // no order explains the answer, so show what each would give
        amu_sync_rec all = new();
        all.op = op;
        foreach (bar.hyps[i]) begin
          amu_bar_hyp options[$];
          expand(bar, bar.hyps[i], op.arrival, options);
          foreach (options[k]) apply_op(options[k], op, all);
        end
        foreach (all.ok_data[i]) w.ok_data.push_back(all.ok_data[i]);
        w.can_err  = all.can_err;
        w.can_park = all.can_park;
        foreach (all.np_data[i]) w.np_data.push_back(all.np_data[i]);
        dump_barrier(b);
        check_against(w);
        tb_fail($sformatf("%s: no order of barrier %0d explains the answer", op.describe(), b));
      end
      bar.hyps = next_hyps;
      if (bar.hyps.size() > hyp_max_seen) hyp_max_seen = bar.hyps.size();
      if (bar.hyps.size() > 4096)
        tb_fail($sformatf("barrier %0d has %0d possible states", b, bar.hyps.size()));

      if (op.flit.opcode == OP_BARRIER_ARRIVE) begin
        if (op.rsp.status == ST_OK) bar.arrivals++;
        if (op.rsp.status == ST_OK && op.rsp.data[32]) begin
          bar.completions++;
          if (op.rsp.data[15:0] == 16'hFFFF) bar.wraps++;
          foreach (bar.parked[i])
          if (!bar.parked[i].op.have_rsp)
            oblige(bar.parked[i], op.rsp_cycle, $sformatf(
                   "completion by the arrival in cycle %0d", op.arrival));
        end
      end else if (!op.have_rsp && w.can_park) begin
        // a wait that parks in some order is a waiter while it is unanswered
        bar.parked.push_back(w);
        foreach (bar.setups[s])
        if (bar.setups[s].access > op.arrival && bar.setups[s].done != 0)
          oblige(w, bar.setups[s].done, setup_name(bar.setups[s]));
        if (park_then_setup && park_wake != 0)
          oblige(w, park_wake, "the setup that follows it in every order in which it parks");
        if (drain_started)
          oblige(w, (cycle > drain_cycle) ? cycle : drain_cycle, "the drain", drain_bound_extra);
      end
      prune_parked(bar);
    end
  endfunction

  function void prune_parked(amu_bar_rec bar);
    amu_sync_rec keep[$];
    foreach (bar.parked[i]) if (!bar.parked[i].op.have_rsp) keep.push_back(bar.parked[i]);
    bar.parked = keep;
  endfunction

  function string setup_name(amu_bar_setup_t s);
    return $sformatf("the %s write in cycle %0d", s.is_gen ? "BAR_GEN" : "BAR_CONFIG", s.access);
  endfunction

  function void dump_barrier(int b);
    amu_bar_rec bar = bars[b];
    foreach (bar.hyps[i])
    $display(
        "INFO barrier %0d possible state %0d: enable %0d participants %0d count %0d generation 0x%04h, setups applied %0d",
        b,
        i,
        bar.hyps[i].enable,
        bar.hyps[i].participants,
        bar.hyps[i].count,
        bar.hyps[i].generation,
        bar.hyps[i].next
    );
    foreach (bar.setups[i])
    $display(
        "INFO barrier %0d setup %0d: %s value enable %0d participants %0d generation 0x%04h",
        b,
        i,
        setup_name(
            bar.setups[i]
        ),
        bar.setups[i].enable,
        bar.setups[i].participants,
        bar.setups[i].generation
    );
  endfunction

  // A setup is applied in every state once no op still unchecked may come
  // before it.
  function void settle_setups(int b);
    amu_bar_rec bar = bars[b];
    amu_bar_hyp next_hyps[$];
    bit changed = 1'b0;
    foreach (bar.hyps[i]) begin
      amu_bar_hyp h = bar.hyps[i];
      while (h.next < bar.setups.size() && cycle + 1 >= bar.setups[h.next].access &&
             (bar.pending.size() == 0 || bar.pending[0].arrival >= bar.setups[h.next].access))
      begin
        apply_setup(h, bar.setups[h.next]);
        changed = 1'b1;
      end
      add_hyp(next_hyps, h);
    end
    if (changed) bar.hyps = next_hyps;
  endfunction

  // The state of a barrier when every order agrees, for register checks.
  function bit barrier_state(int b, output bit enable, output int unsigned participants,
                             output int unsigned count, output bit [15:0] generation);
    amu_bar_rec bar = bars[b];
    settle_setups(b);
    enable = bar.hyps[0].enable;
    participants = bar.hyps[0].participants;
    count = bar.hyps[0].count;
    generation = bar.hyps[0].generation;
    return bar.hyps.size() == 1 && bar.pending.size() == 0 && bar.hyps[0].next == bar.setups.size();
  endfunction

  // Register reads keep the states that show the values read. Returns 0
  // when none does.
  function bit observe(int b, bit enable, int unsigned participants, int unsigned count,
                       bit [15:0] generation);
    amu_bar_rec bar = bars[b];
    amu_bar_hyp keep[$];
    settle_setups(b);
    foreach (bar.hyps[i]) begin
      amu_bar_hyp h = bar.hyps[i];
      if (h.next == bar.setups.size() && h.enable == enable && h.participants == participants &&
          h.count == count && h.generation == generation)
        keep.push_back(h);
    end
    if (keep.size() == 0) return 1'b0;
    bar.hyps = keep;
    return 1'b1;
  endfunction

  // APB WRITES SEEN AT THE PORT
  // A setup write takes its place among the barrier ops in its first access
  // cycle, so it is taken from the APB master while still held.
  amu_apb_xfer setup_xfer;
  int setup_barrier;
  int unsigned setup_index;
  amu_op setup_earlier[$];  // barrier ops taken in before the first access cycle
  int unsigned ready_from;  // first cycle the unit may take an APB access after reset
  int unsigned setup_writes;
  int unsigned setup_writes_past_end;  // while BAR_SELECT was BARRIERS or more
  int unsigned setup_held_cycles;
  int unsigned setup_worst_hold;

  function bit is_setup_write(amu_apb_xfer x);
    return x.write && x.addr inside {REG_BAR_CONFIG, REG_BAR_GEN};
  endfunction

  function bit is_barrier_flit(amu_op op);
    return op.flit.opcode inside {OP_BARRIER_ARRIVE, OP_WAIT_BARRIER};
  endfunction

  function void poll_apb();
    if (apb == null) return;
    while (apb.finished.size() > 0) begin
      amu_apb_xfer x = apb.finished.pop_front();
      if (x == setup_xfer) setup_done(x);
      if (!x.write || x.slverr) continue;
      if (x.addr == REG_CTRL && x.wdata[0] && !drain_started) start_drain(x.end_cycle);
      if (cfg.sync_en && x.addr == REG_BAR_SELECT) select = x.wdata[5:0];
    end
    if (cfg.sync_en && apb.current != null && apb.current != setup_xfer &&
        is_setup_write(apb.current) && cycle + 1 >= ready_from)
      setup_begin(apb.current);
  endfunction

  function void setup_begin(amu_apb_xfer x);
    int unsigned t = x.start_cycle + 1;
    amu_bar_setup_t s;
    if (t < ready_from) t = ready_from;
    setup_xfer = x;
    setup_barrier = int'(select);
    setup_earlier.delete();
    foreach (model.outstanding[k])
    if (is_barrier_flit(model.outstanding[k]) && model.outstanding[k].arrival < t)
      setup_earlier.push_back(model.outstanding[k]);
    if (x.addr == REG_BAR_CONFIG) s = '{t, 0, 1'b0, x.wdata[0], int'(x.wdata[15:8]) + 1, 16'd0};
    else s = '{t, 0, 1'b1, 1'b0, 0, x.wdata[15:0]};
    if (bar_exists(setup_barrier)) begin
      setup_index = bars[setup_barrier].setups.size();
      bars[setup_barrier].setups.push_back(s);
    end else setup_writes_past_end++;
    setup_writes++;
  endfunction

  // PREADY is low in the first access cycle t, and rises no earlier than
  // t+2 and by the later of t+2 and the cycle before the response of the
  // last earlier barrier op.
  function void setup_done(amu_apb_xfer x);
    int unsigned t = (x.start_cycle + 1 < ready_from) ? ready_from : x.start_cycle + 1;
    bit later_answer = 1'b0;
    setup_xfer = null;
    if (x.slverr)
      tb_fail($sformatf("PSLVERR on the setup write to 0x%03h in cycle %0d", x.addr, x.end_cycle));
    if (x.end_cycle < t + 2)
      tb_fail($sformatf(
              "setup write to 0x%03h completed in cycle %0d, its first access cycle was %0d",
              x.addr,
              x.end_cycle,
              t
              ));
    foreach (setup_earlier[i])
    if (!setup_earlier[i].have_rsp || setup_earlier[i].rsp_cycle > x.end_cycle) later_answer = 1'b1;
    if (x.end_cycle > t + 2 && !later_answer)
      tb_fail($sformatf(
              "setup write to 0x%03h from cycle %0d held until cycle %0d, after every one of its %0d earlier barrier ops was answered%s",
              x.addr,
              t,
              x.end_cycle,
              setup_earlier.size(),
              setup_earlier.size() ? $sformatf(
                  " (last %s)", last_answer(setup_earlier)) : ""
              ));
    setup_held_cycles += x.end_cycle - t;
    if (x.end_cycle - t > setup_worst_hold) setup_worst_hold = x.end_cycle - t;
    if (bar_exists(setup_barrier)) begin
      amu_bar_rec bar = bars[setup_barrier];
      bar.setups[setup_index].done = x.end_cycle;
      foreach (bar.parked[i])
      if (!bar.parked[i].op.have_rsp && bar.parked[i].op.arrival < t)
        oblige(bar.parked[i], x.end_cycle, setup_name(bar.setups[setup_index]));
    end
    setup_earlier.delete();
  endfunction

  function string last_answer(amu_op ops[$]);
    amu_op last = ops[0];
    foreach (ops[i]) if (ops[i].rsp_cycle > last.rsp_cycle) last = ops[i];
    return $sformatf("%s answered in cycle %0d", last.describe(), last.rsp_cycle);
  endfunction

  function void on_reset_release(int unsigned release_cycle);
    ready_from = release_cycle + 2;
  endfunction

  function void start_drain(int unsigned access);
    drain_started = 1'b1;
    drain_cycle   = access;
    foreach (waits_out[k])
    if (waits_out[k].resolved && waits_out[k].can_park)
      oblige(waits_out[k], access, "the drain", drain_bound_extra);
  endfunction

  // WAKE OBLIGATIONS
  function void oblige(amu_sync_rec w, int unsigned at, string what, int unsigned extra = 0);
    if (w.op.have_rsp || (w.obliged && at >= w.oblige_cycle)) return;
    if (!w.obliged) begin
      obliged.push_back(w);
      obliged_count++;
    end
    w.obliged = 1'b1;
    w.oblige_cycle = at;
    w.oblige_extra = extra + waits_out.num();
    w.oblige_starved = starved_at.exists(at) ? starved_at[at] : rsp_starved;
    w.oblige_what = what;
  endfunction

  function void check_obligations();
    amu_sync_rec keep[$];
    foreach (obliged[i]) begin
      amu_sync_rec w = obliged[i];
      longint unsigned limit;
      if (w.op.have_rsp) continue;
      limit = longint'(wake_bound) + w.oblige_extra + (rsp_starved - w.oblige_starved);
      if (cycle > w.oblige_cycle && cycle - w.oblige_cycle > limit)
        tb_fail($sformatf(
                "%s parked and not woken %0d cycles after %s in cycle %0d (bound %0d, %0d waits outstanding)",
                w.op.describe(),
                cycle - w.oblige_cycle,
                w.oblige_what,
                w.oblige_cycle,
                limit,
                waits_out.num()
                ));
      keep.push_back(w);
    end
    obliged = keep;
  endfunction

  // KEY TABLE AND QUOTA
  function amu_key_snap snapshot();
    amu_key_snap s = new();
    s.waits = waits_out.num();
    // a wait known to answer without parking holds no key
    foreach (waits_out[k])
    if (!waits_out[k].resolved || waits_out[k].can_park) s.keys[waits_out[k].key] = 1;
    return s;
  endfunction

  // EVERY CYCLE
  function void tick(int unsigned now);
    amu_key_snap s;
    cycle = now;
    poll_apb();
    if (rsp_sink != null && rsp_sink.dut_credits <= 0) rsp_starved++;
    starved_at[now] = rsp_starved;
    if (now >= 100000) starved_at.delete(now - 100000);
    s = snapshot();
    foreach (waits_out[k]) if (snap_allows(s, waits_out[k].key)) waits_out[k].np_window = 1'b1;
    recent.push_back(s);
    while (recent.size() > 9) void'(recent.pop_front());
    foreach (bars[b]) begin
      if (bars[b].setups.size() == 0 && bars[b].pending.size() == 0) continue;
      settle_setups(b);
      resolve_barrier(b);
    end
    check_obligations();
  endfunction

  // Every outstanding request is a wait that should be parked.
  function bit only_parked_left();
    if (model.outstanding.num() == 0) return 1'b0;
    foreach (model.outstanding[k]) begin
      amu_op op = model.outstanding[k];
      if (op.sync == null || !op.sync.is_wait || !op.sync.resolved || !op.sync.can_park ||
          op.sync.obliged)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // RESET
  function void on_unit_reset();
    foreach (bars[b]) bars[b] = new();
    waits_out.delete();
    line_parked.delete();
    line_waits.delete();
    obliged.delete();
    recent.delete();
    select = 0;
    drain_started = 1'b0;
    setup_xfer = null;
    setup_earlier.delete();
    ready_from = 32'hFFFF_FFFF;
    if (apb != null) apb.finished.delete();
  endfunction

  function void final_check();
    foreach (bars[b])
    if (bars[b].pending.size() != 0)
      tb_fail($sformatf("barrier %0d has %0d unchecked ops", b, bars[b].pending.size()));
  endfunction
endclass
