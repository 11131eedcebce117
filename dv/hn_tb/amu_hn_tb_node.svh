// REQUESTER MODEL
class hn_cache_line;
  hn_gnt_state_e state;
  bit            dirty;
  line_data_t    data;
endclass

class hn_req_rec;
  id_t         id;
  logic [1:0]  opcode;
  line_addr_t  line;
  int unsigned first_cycle;  // first send
  int unsigned sent_cycle;   // latest send
  int unsigned retries;
  bit          in_flight;    // sent and not yet answered
  int unsigned resend_at;
endclass

class hn_wb_rec;
  id_t         id;
  logic [1:0]  kind;
  line_addr_t  line;
  byte_mask_t  mask;
  line_data_t  data;
  int unsigned sent_cycle;
  bit          data_given;  // a snoop answer already carried the data
endclass

class hn_node;
  hn_env            env;
  hn_ref            ref_model;
  node_t            id;
  bit               amu_like;
  bit               active;  // starts its own random traffic

  // behaviour
  int unsigned      snoop_delay_min = 1;
  int unsigned      snoop_delay_max = 6;
  int unsigned      gack_delay_min = 0;
  int unsigned      gack_delay_max = 3;
  int unsigned      backoff_min = 4;
  int unsigned      backoff_max = 24;
  int unsigned      capacity = 8;
  int unsigned      max_outstanding = 6;
  int unsigned      rate_pct = 10;
  int unsigned      keep_shared_pct = 50;   // an owner keeps Shared after SnpShared
  int unsigned      clean_data_pct = 30;    // a clean owner answers with data
  bit               wb_data_always;         // every snoop answer carries the outstanding WriteBack's data
  int unsigned      silent_pct = 50;        // a clean line is given up without an Evict
  int unsigned      write_unique_pct = 10;
  bit               resend_retry = 1'b1;
  bit               shared_gives_data;      // a Shared holder answers SnpRespData
  hn_snp_state_e    shared_data_state = SNP_LEFT_INVALID;  // with this state, Shared is an error
  line_addr_t       pool[$];

  // state
  hn_cache_line     cache[line_addr_t];
  hn_req_rec        reqs[int unsigned];        // by request id
  hn_req_rec        line_req[line_addr_t];
  hn_wb_rec         wbs[int unsigned];         // by WB id
  hn_wb_rec         line_wb[line_addr_t];
  int unsigned      gack_due[line_addr_t];     // Grant taken, GrantAck not yet on the port
  id_t              gack_id[line_addr_t];
  bit               gack_queued[line_addr_t];
  int unsigned      snoop_due[line_addr_t];    // snoop taken, answer not yet on the port
  hn_snp_kind_e     snoop_kind[line_addr_t];
  bit               snoop_queued[line_addr_t];
  hn_req_rec        resend[$];
  int unsigned      next_req_id;
  int unsigned      next_wb_id;

  // flits waiting for the channel
  hn_req_flit_t     req_q[$];
  hn_wb_flit_t      wb_q[$];
  hn_srsp_flit_t    srsp_q[$];

  // statistics
  int unsigned      grants;
  int unsigned      retries;
  int unsigned      snoops;
  int unsigned      wb_data_repeats;  // answers that gave the WriteBack's data once more
  int unsigned      last_grant_cycle;

  function new(hn_env env, hn_ref ref_model, node_t id);
    this.env = env;
    this.ref_model = ref_model;
    this.id = id;
  endfunction

  function string name();
    return $sformatf("node %0d", id);
  endfunction

  function int unsigned outstanding();
    return reqs.size() + wbs.size();
  endfunction

  function bit line_busy(line_addr_t line);
    return line_req.exists(line) || line_wb.exists(line) || gack_due.exists(line) ||
        snoop_due.exists(line);
  endfunction

  function bit idle();
    return reqs.size() == 0 && wbs.size() == 0 && gack_due.size() == 0 && snoop_due.size() == 0 &&
        req_q.size() == 0 && wb_q.size() == 0 && srsp_q.size() == 0;
  endfunction

  function void set_cache(line_addr_t line, hn_gnt_state_e state);
    ref_model.cache_set(env.cycle, id, line, state);
    if (state == GNT_INVALID) cache.delete(line);
  endfunction

  // SENDING
  function void request(logic [1:0] opcode, line_addr_t line);
    hn_req_rec rec = new();
    if (line_req.exists(line)) tb_fail($sformatf("%s: second request to line %0h", name(), line));
    if (line_wb.exists(line))
      tb_fail($sformatf("%s: request to line %0h with its own WB outstanding", name(), line));
    if (reqs.size() >= (1 << ID_W)) tb_fail($sformatf("%s: every request id in use", name()));
    while (reqs.exists(next_req_id % (1 << ID_W))) next_req_id++;
    rec.id = id_t'(next_req_id);
    next_req_id++;
    rec.opcode = opcode;
    rec.line = line;
    reqs[rec.id] = rec;
    line_req[line] = rec;
    send_req(rec);
  endfunction

  function void send_req(hn_req_rec rec);
    hn_req_flit_t flit;
    flit.node = id;
    flit.opcode = rec.opcode;
    flit.id = rec.id;
    flit.line_addr = rec.line;
    rec.in_flight = 1'b1;
    ref_model.on_req_queued(rec.line);
    req_q.push_back(flit);
  endfunction

  function hn_wb_rec new_wb(logic [1:0] kind, line_addr_t line);
    hn_wb_rec rec = new();
    if (line_wb.exists(line)) tb_fail($sformatf("%s: second WB flit to line %0h", name(), line));
    if (wbs.size() >= (1 << ID_W)) tb_fail($sformatf("%s: every WB id in use", name()));
    while (wbs.exists(next_wb_id % (1 << ID_W))) next_wb_id++;
    rec.id = id_t'(next_wb_id);
    next_wb_id++;
    rec.kind = kind;
    rec.line = line;
    rec.mask = '0;
    rec.data = random_line();
    wbs[rec.id] = rec;
    line_wb[line] = rec;
    return rec;
  endfunction

  function void push_wb(hn_wb_rec rec);
    hn_wb_flit_t flit;
    flit.node = id;
    flit.kind = rec.kind;
    flit.id = rec.id;
    flit.line_addr = rec.line;
    flit.mask = rec.mask;
    flit.data = rec.data;
    wb_q.push_back(flit);
  endfunction

  function void write_back(line_addr_t line);
    hn_wb_rec rec;
    if (!cache.exists(line) || cache[line].state != GNT_UNIQUE)
      tb_fail($sformatf("%s: WriteBack of line %0h it does not own", name(), line));
    rec = new_wb(2'(WB_WRITE_BACK), line);
    rec.data = cache[line].data;
    set_cache(line, GNT_INVALID);
    ref_model.on_leave(id, line);
    push_wb(rec);
  endfunction

  function void evict(line_addr_t line);
    hn_wb_rec rec;
    if (cache.exists(line) && cache[line].dirty)
      tb_fail($sformatf("%s: Evict of dirty line %0h", name(), line));
    rec = new_wb(2'(WB_EVICT), line);
    if (cache.exists(line)) set_cache(line, GNT_INVALID);
    ref_model.on_leave(id, line);
    push_wb(rec);
  endfunction

  function void write_unique(line_addr_t line, byte_mask_t mask, line_data_t data);
    hn_wb_rec rec;
    if (cache.exists(line)) tb_fail($sformatf("%s: WriteUnique of line %0h it holds", name(), line));
    rec = new_wb(2'(WB_WRITE_UNIQUE), line);
    rec.mask = mask;
    rec.data = data;
    ref_model.on_wu_sent(line, mask, data);
    push_wb(rec);
  endfunction

  // Unknown WB kind: answered WbAck and the data dropped
  function void write_unknown(line_addr_t line);
    hn_wb_rec rec = new_wb(2'd3, line);
    rec.mask = '1;
    push_wb(rec);
  endfunction

  function void drop(line_addr_t line);
    if (cache.exists(line) && cache[line].dirty)
      tb_fail($sformatf("%s: silent drop of dirty line %0h", name(), line));
    if (cache.exists(line)) set_cache(line, GNT_INVALID);
  endfunction

  function void write(line_addr_t line);
    line_data_t value;
    if (!cache.exists(line) || cache[line].state != GNT_UNIQUE)
      tb_fail($sformatf("%s: write to line %0h it does not own", name(), line));
    value = cache[line].data;
    for (int b = 0; b < LINE_BYTES; b++) if (chance(25)) value[b*8+:8] = 8'($urandom());
    value[63:0] = value[63:0] + 64'd1;
    cache[line].data = value;
    cache[line].dirty = 1'b1;
    ref_model.owner_write(id, line, value);
  endfunction

  // Gives a cached line up the way a cache would
  function void give_up(line_addr_t line);
    if (cache[line].dirty) write_back(line);
    else if (amu_like || !chance(silent_pct)) evict(line);
    else drop(line);
  endfunction

  // RECEIVING
  function void on_gnt(int unsigned cycle, hn_gnt_flit_t flit);
    hn_req_rec rec;
    if (!reqs.exists(flit.id) || !reqs[flit.id].in_flight)
      tb_fail($sformatf("%s: Grant id %0d in cycle %0d answers no request", name(), flit.id, cycle));
    rec = reqs[flit.id];
    if (amu_like && !flit.error && flit.state != GNT_UNIQUE)
      tb_fail($sformatf("%s: AMU-like node granted state %0d in cycle %0d", name(), flit.state, cycle));
    ref_model.check_grant(cycle, id, rec.opcode, rec.line, flit);
    grants++;
    last_grant_cycle = cycle;
    reqs.delete(flit.id);
    line_req.delete(rec.line);
    ref_model.on_req_done(rec.line);
    // after a Grant with error the node keeps no copy, not even one it held before
    if (flit.error && cache.exists(rec.line)) set_cache(rec.line, GNT_INVALID);
    if (!flit.error && flit.state != GNT_INVALID) begin
      hn_cache_line entry = new();
      entry.state = flit.state;
      entry.dirty = 1'b0;
      entry.data = flit.data;
      cache[rec.line] = entry;
      set_cache(rec.line, flit.state);
    end
    if (rec.opcode != 2'(REQ_READ_ONCE)) begin
      gack_due[rec.line] = cycle + urange(gack_delay_min, gack_delay_max);
      gack_id[rec.line] = flit.id;
      gack_queued[rec.line] = 1'b0;
    end
    env.on_grant(cycle, this, rec, flit);
  endfunction

  function void on_snp(int unsigned cycle, hn_snp_flit_t flit);
    line_addr_t line = flit.line_addr;
    string where = $sformatf("%s: snoop of line %0h in cycle %0d", name(), line, cycle);
    if (gack_due.exists(line)) tb_fail({where, " before the node's GrantAck for the line"});
    if (snoop_due.exists(line)) tb_fail({where, " while an earlier snoop of the line is unanswered"});
    snoops++;
    snoop_due[line] = cycle + urange(snoop_delay_min, snoop_delay_max);
    snoop_kind[line] = flit.kind;
    snoop_queued[line] = 1'b0;
  endfunction

  function void on_rsp(int unsigned cycle, hn_rsp_flit_t flit);
    string where = $sformatf("%s: %s id %0d in cycle %0d", name(),
                             flit.kind == RSP_RETRY ? "Retry" : flit.kind == RSP_WB_ACK ? "WbAck" :
                             flit.kind == RSP_COMP ? "Comp" : "unknown RSP", flit.id, cycle);
    case (flit.kind)
      RSP_RETRY: begin
        hn_req_rec rec;
        if (!reqs.exists(flit.id) || !reqs[flit.id].in_flight) tb_fail({where, " answers no request"});
        rec = reqs[flit.id];
        rec.in_flight = 1'b0;
        rec.retries++;
        retries++;
        ref_model.on_req_done(rec.line);
        rec.resend_at = cycle + urange(backoff_min, backoff_max);
        resend.push_back(rec);
        env.on_retry(cycle, this, rec);
      end
      RSP_WB_ACK, RSP_COMP: begin
        hn_wb_rec rec;
        if (!wbs.exists(flit.id)) tb_fail({where, " answers no WB flit"});
        rec = wbs[flit.id];
        if ((flit.kind == RSP_COMP) != (rec.kind == 2'(WB_WRITE_UNIQUE)))
          tb_fail({where, $sformatf(" answers a %s", wb_name(rec.kind))});
        if (snoop_due.exists(rec.line))
          tb_fail({where, $sformatf(" for line %0h while a snoop of it is unanswered", rec.line)});
        wbs.delete(flit.id);
        line_wb.delete(rec.line);
        if (rec.kind == 2'(WB_WRITE_UNIQUE)) begin
          ref_model.on_wu_comp(rec.line);
        end else begin
          ref_model.on_wb_ack(id, rec.line, rec.kind);
        end
        env.on_wb_done(cycle, this, rec);
      end
      default: tb_fail({where, " has an unknown kind"});
    endcase
  endfunction

  // Called when the channel has taken a flit of ours
  function void on_srsp_sent(hn_srsp_flit_t flit);
    if (flit.kind == 2'(SRSP_GRANT_ACK) && gack_due.exists(flit.line_addr) &&
        gack_queued[flit.line_addr] && gack_id[flit.line_addr] == flit.id) begin
      gack_due.delete(flit.line_addr);
      gack_queued.delete(flit.line_addr);
      gack_id.delete(flit.line_addr);
    end else if (flit.kind != 2'(SRSP_GRANT_ACK) && snoop_due.exists(flit.line_addr) &&
                 snoop_queued[flit.line_addr]) begin
      snoop_due.delete(flit.line_addr);
      snoop_queued.delete(flit.line_addr);
      snoop_kind.delete(flit.line_addr);
    end
  endfunction

  // SNOOP ANSWER
  function void answer(line_addr_t line);
    hn_srsp_flit_t flit;
    // the atomic unit treats every snoop as SnpUnique
    hn_snp_kind_e kind = amu_like ? SNP_UNIQUE : snoop_kind[line];
    flit.node = id;
    flit.kind = 2'(SRSP_SNP_RESP);
    flit.state = SNP_LEFT_INVALID;
    flit.id = id_t'($urandom());
    flit.line_addr = line;
    flit.data = random_line();
    if (line_wb.exists(line)) begin
      // Our WriteBack crosses the snoop, so its data goes with the first answer.
      // By default a later snoop is answered as a sharer would, without data.
      // With wb_data_always every answer carries the data while the WriteBack
      // is outstanding, as the requesters' obligations ask.
      if (line_wb[line].kind == 2'(WB_WRITE_BACK) && (!line_wb[line].data_given || wb_data_always)) begin
        if (line_wb[line].data_given) wb_data_repeats++;
        flit.kind = 2'(SRSP_SNP_RESP_DATA);
        flit.data = line_wb[line].data;
        line_wb[line].data_given = 1'b1;
      end
    end else if (cache.exists(line)) begin
      hn_cache_line entry = cache[line];
      if (entry.state == GNT_UNIQUE) begin
        if (entry.dirty || chance(clean_data_pct)) begin
          flit.kind = 2'(SRSP_SNP_RESP_DATA);
          flit.data = entry.data;
        end
        if (kind == SNP_SHARED && chance(keep_shared_pct)) begin
          flit.state = SNP_LEFT_SHARED;
          entry.dirty = 1'b0;
          set_cache(line, GNT_SHARED);
          entry.state = GNT_SHARED;
        end else begin
          set_cache(line, GNT_INVALID);
        end
      end else begin
        if (shared_gives_data) begin
          flit.kind = 2'(SRSP_SNP_RESP_DATA);
          flit.state = shared_data_state;
          flit.data = random_line();
        end
        if (kind == SNP_SHARED) flit.state = SNP_LEFT_SHARED;
        else set_cache(line, GNT_INVALID);
      end
    end
    ref_model.on_snoop_answer(id, snoop_kind[line], line);
    snoop_queued[line] = 1'b1;
    srsp_q.push_back(flit);
  endfunction

  // CYCLE
  function void tick(int unsigned cycle, bit traffic);
    line_addr_t lines[$];

    // GrantAcks due
    foreach (gack_due[line]) if (!gack_queued[line] && gack_due[line] <= cycle) lines.push_back(line);
    foreach (lines[i]) begin
      hn_srsp_flit_t flit;
      flit.node = id;
      flit.kind = 2'(SRSP_GRANT_ACK);
      flit.state = SNP_LEFT_INVALID;
      flit.id = gack_id[lines[i]];
      flit.line_addr = lines[i];
      flit.data = random_line();
      gack_queued[lines[i]] = 1'b1;
      srsp_q.push_back(flit);
    end

    // snoop answers due
    lines.delete();
    foreach (snoop_due[line]) if (!snoop_queued[line] && snoop_due[line] <= cycle) lines.push_back(line);
    foreach (lines[i]) answer(lines[i]);

    // resends after Retry
    for (int i = 0; i < resend.size(); i++) begin
      if (resend[i].resend_at <= cycle && resend_retry) begin
        hn_req_rec rec = resend[i];
        resend.delete(i);
        send_req(rec);
        break;
      end
    end

    if (traffic && active && pool.size() > 0 && chance(rate_pct)) random_step();
  endfunction

  // RANDOM TRAFFIC
  function void random_step();
    line_addr_t line = pool[$urandom_range(pool.size() - 1)];
    int unsigned pick = $urandom_range(99);
    if (line_busy(line) || env.line_locked(line)) return;
    if (cache.exists(line)) begin
      hn_cache_line entry = cache[line];
      if (entry.state == GNT_UNIQUE) begin
        if (pick < 45) write(line);
        else if (pick < 70) write_back(line);
        else if (!entry.dirty) give_up(line);
      end else begin
        if (pick < 30 && outstanding() < max_outstanding) request(2'(REQ_READ_UNIQUE), line);
        else if (pick >= 50) give_up(line);
      end
      return;
    end
    if (outstanding() >= max_outstanding) return;
    if (cache.size() >= capacity) begin
      line_addr_t victims[$];
      foreach (cache[l]) if (!line_busy(l)) victims.push_back(l);
      if (victims.size() > 0) give_up(victims[$urandom_range(victims.size() - 1)]);
      return;
    end
    if (amu_like) begin
      request(2'(REQ_READ_UNIQUE), line);
    end else if (pick < write_unique_pct) begin
      if (env.line_idle(line)) write_unique(line, byte_mask_t'({$urandom(), $urandom()}) | 64'h1,
                                            random_line());
    end else if (pick < 45) begin
      request(2'(REQ_READ_SHARED), line);
    end else if (pick < 80) begin
      request(2'(REQ_READ_UNIQUE), line);
    end else begin
      request(2'(REQ_READ_ONCE), line);
    end
  endfunction

  // A reset of the home node resets every requester with it
  function void reset();
    cache.delete();
    reqs.delete();
    line_req.delete();
    wbs.delete();
    line_wb.delete();
    gack_due.delete();
    gack_id.delete();
    gack_queued.delete();
    snoop_due.delete();
    snoop_kind.delete();
    snoop_queued.delete();
    resend.delete();
    req_q.delete();
    wb_q.delete();
    srsp_q.delete();
  endfunction
endclass
