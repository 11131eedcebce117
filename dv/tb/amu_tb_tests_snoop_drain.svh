  // SNOOPS AGAINST VICTIM READS AND GRANTACKS
  // Groups of snoops of idle held lines meet the victim reads of a drain or of
  // a heavy eviction stream, or a run of Grants whose GrantAcks share SRSP with
  // the snoop answers. Neither a victim read nor a queued GrantAck shows at the
  // ports, so a WriteBack on WB stands for the victim read before it, and a
  // Grant taken on GNT whose GrantAck has not yet been on SRSP stands for a
  // queued GrantAck. An Evict reads no line and is not counted.

  typedef enum int {
    WATCH_GRANT_ACK,
    WATCH_ACK_OWED
  } amu_watch_e;

  typedef enum int {
    PICK_MIXED,
    PICK_DIRTY,
    PICK_CLEAN_FIRST
  } amu_pick_e;

  localparam int CONTEND_DRAIN = 0;
  localparam int CONTEND_EVICTION = 1;
  localparam int CONTEND_GRANTS = 2;

  localparam int CASE_DIRTY_GROUP = 0;  // youngest of three or four dirty snoops, victim reads running
  localparam int CASE_CLEAN = 1;  // a clean line, victim reads running
  localparam int CASE_GRANT_ACK = 2;  // an answer with GrantAcks queued and leaving

  string contend_phase_name[3] = '{"drain", "eviction stream", "Grant run"};
  string contend_phase_key[3] = '{"drain", "eviction", "grants"};
  string contend_case_name[3] = '{
      "youngest of 3 or more dirty snoops against victim reads",
      "clean line against victim reads",
      "snoop answer against queued GrantAcks"
  };

  // port events by cycle
  line_addr_t write_back_at[int unsigned];  // line of the WriteBack valid on WB
  bit grant_ack_at[int unsigned];
  bit ack_owed_at[int unsigned];
  int unsigned regrant_log[line_addr_t][$];  // Grants of lines a group snooped
  bit watch_running;

  // lines a phase took and may snoop
  line_addr_t cand_line[$];
  bit cand_dirty[$];
  amu_op cand_op[$];
  bit contend_snooped[line_addr_t];
  amu_op lead_op[line_addr_t];  // one op sent a few cycles ahead of the line's snoop
  bit [LINE_W-1:0] lead_before[line_addr_t];
  int unsigned lead_exact;
  int unsigned lead_either;
  int unsigned found_giving_back;  // answers to snoops that found the line being given back

  // results per phase and case
  int unsigned contend_reached[3][3];
  int unsigned contend_case_worst[3][3];
  int unsigned contend_answers[3];
  int unsigned contend_worst[3];
  int unsigned contend_dropped[3];
  int unsigned contend_most_victim_reads[3];
  int unsigned contend_most_grant_acks[3];

  // PORT WATCH
  task automatic watch_home_ports();
    forever begin
      int unsigned c;
      @(env.tick);
      c = env.cycle - 1;
      if (env.o_home_wb_valid === 1'b1 && env.o_home_wb_flit.kind == WB_WRITEBACK)
        write_back_at[c] = env.o_home_wb_flit.line_addr;
      if (env.o_home_srsp_valid === 1'b1 && env.o_home_srsp_flit.kind == SRSP_GRANT_ACK)
        grant_ack_at[c] = 1'b1;
      if (env.home.ack_wait.size() != 0) ack_owed_at[c] = 1'b1;
      if (env.i_home_gnt_valid === 1'b1 && !env.i_home_gnt_flit.error) begin
        line_addr_t line = env.home.fetch_line[env.i_home_gnt_flit.id];
        if (contend_snooped.exists(line)) regrant_log[line].push_back(c);
      end
    end
  endtask

  task automatic start_port_watch();
    if (watch_running) return;
    watch_running = 1'b1;
    fork
      watch_home_ports();
    join_none
  endtask

  function int unsigned watched(amu_watch_e what, int unsigned from, int unsigned to);
    int unsigned n = 0;
    for (int unsigned c = from; c <= to; c++) begin
      case (what)
        WATCH_GRANT_ACK: if (grant_ack_at.exists(c)) n++;
        default: if (ack_owed_at.exists(c)) n++;
      endcase
    end
    return n;
  endfunction

  // A WriteBack valid in cycle w had its victim read in cycle w-1 or before.
  // The snoop is in the unit from the cycle after the Snoop to the cycle of
  // its answer, so only a WriteBack from two cycles after the Snoop to the
  // cycle after the answer can have had its read while the snoop was there.
  // A WriteBack in the cycle after the Snoop read its line before the snoop
  // arrived. The line's own give-back is not counted.
  function int unsigned victim_reads(line_addr_t line, int unsigned sent, int unsigned answer);
    int unsigned n = 0;
    for (int unsigned c = sent + 2; c <= answer + 1; c++)
    if (write_back_at.exists(c) && write_back_at[c] != line) n++;
    return n;
  endfunction

  // GIVE-BACK EXCEPTION
  // The home sees that the snoop found the line being given back when our
  // WriteBack or Evict of it arrives from the cycle of the Snoop on, before
  // the line is granted to us again. A give-back valid in the cycle of the
  // Snoop counts, because its line was picked before the Snoop could be
  // looked up.
  function bit found_being_given_back(line_addr_t line, int unsigned sent,
                                      output amu_wb_kind_e kind);
    int unsigned regrant = 32'hFFFF_FFFF;
    kind = WB_WRITEBACK;
    if (regrant_log.exists(line))
      foreach (regrant_log[line][i])
        if (regrant_log[line][i] > sent) begin
          regrant = regrant_log[line][i];
          break;
        end
    if (!env.home.wb_log.exists(line)) return 1'b0;
    foreach (env.home.wb_log[line][i]) begin
      int unsigned w = env.home.wb_log[line][i].cycle;
      if (w >= sent && w < regrant) begin
        kind = env.home.wb_log[line][i].kind;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // CANDIDATE LINES
  task automatic take_candidates(int unsigned n, int unsigned clean_percent, int clean_at = -1);
    line_addr_t block = fresh_block(n);
    for (int unsigned i = 0; i < n; i++) begin
      amu_op op;
      bit dirty = (i == clean_at) ? 1'b0 : !chance(clean_percent);
      wait_queue_below(8);
      if (dirty) op = mk(OP_XOR, SIZE_8B, addr_of(block + i, 8 * $urandom_range(7)), rand64());
      else op = clean_op(block + i);
      send(op);
      cand_line.push_back(block + i);
      cand_dirty.push_back(dirty);
      cand_op.push_back(op);
    end
  endtask

  function void clear_candidates();
    cand_line.delete();
    cand_dirty.delete();
    cand_op.delete();
  endfunction

  function bit idle_held(int i);
    line_addr_t line = cand_line[i];
    if (contend_snooped.exists(line) || !cand_op[i].have_rsp) return 1'b0;
    if (env.home.state_of(line) != HL_HELD || !env.home.acked(line)) return 1'b0;
    if (env.home.snp_out.exists(line)) return 1'b0;
    return !(env.model.lines.exists(line) && env.model.lines[line].pending.size() != 0);
  endfunction

  // Three or four dirty lines, and at random one of them swapped for a clean
  // line at a random place in the group. PICK_DIRTY takes four dirty lines,
  // and PICK_CLEAN_FIRST a clean line snooped ahead of three dirty ones, so
  // that it is answered while the victim reads still run. Either takes fewer
  // if fewer are idle.
  function void pick_group(ref line_addr_t lines[$], ref bit dirty[$],
                           input amu_pick_e pick = PICK_MIXED);
    int dirty_idx[$];
    int clean_idx[$];
    int unsigned size = (pick != PICK_MIXED || chance(50)) ? 4 : 3;
    bit with_clean;
    lines.delete();
    dirty.delete();
    foreach (cand_line[i]) begin
      if (!idle_held(i)) continue;
      if (cand_dirty[i]) dirty_idx.push_back(i);
      else clean_idx.push_back(i);
    end
    with_clean = clean_idx.size() != 0 && (pick == PICK_CLEAN_FIRST || (pick == PICK_MIXED && chance(50)));
    while (lines.size() < size - with_clean && dirty_idx.size() != 0) begin
      int k = $urandom_range(dirty_idx.size() - 1);
      lines.push_back(cand_line[dirty_idx[k]]);
      dirty.push_back(1'b1);
      dirty_idx.delete(k);
    end
    if (with_clean) begin
      int k = $urandom_range(clean_idx.size() - 1);
      int at = (pick == PICK_CLEAN_FIRST) ? 0 : $urandom_range(lines.size());
      lines.insert(at, cand_line[clean_idx[k]]);
      dirty.insert(at, 1'b0);
    end
  endfunction

  // Fresh lines, each written once except a clean one at `clean_at`, so they
  // are the newest lines the unit holds and the least likely victims. Lines
  // already given back by the time their ops are answered are left out.
  task automatic take_fresh_group(int unsigned n, int clean_at, ref line_addr_t lines[$],
                                  ref bit dirty[$]);
    line_addr_t block = fresh_block(n);
    amu_op ops[$];
    lines.delete();
    dirty.delete();
    // Sent at once, since a stream that tops up the queue every cycle would hold them back.
    for (int unsigned i = 0; i < n; i++) begin
      amu_op op;
      if (i == clean_at) op = clean_op(block + i);
      else op = mk(OP_XOR, SIZE_8B, addr_of(block + i, 8 * $urandom_range(7)), rand64());
      send(op);
      ops.push_back(op);
    end
    foreach (ops[i]) wait_response(ops[i]);
    for (int unsigned i = 0; i < n; i++) begin
      if (env.home.state_of(block + i) != HL_HELD || !env.home.acked(block + i)) continue;
      lines.push_back(block + i);
      dirty.push_back(i != clean_at);
    end
  endtask

  // ANSWER CHECKS
  function bit planned(line_addr_t line);
    foreach (env.home.snp_plan[i]) if (env.home.snp_plan[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function bit answered_since(line_addr_t line, int unsigned since);
    return env.home.snp_sent_cycle.exists(line) && env.home.snp_sent_cycle[line] >= since &&
        env.home.snp_answer_cycle.exists(line) && env.home.snp_answer_cycle[line] >= since;
  endfunction

  // Kind, data against the reference model, and time against the bound. An
  // op answered before the snoop, or one that arrived 2 or more cycles ahead
  // of it and is counted from the credits up to two cycles after it, is in the
  // answer. Any other may be performed after the refetch instead, and so may
  // every op when the snoop found the line being given back. Such an answer
  // repeats the give-back, so its kind follows the WriteBack or Evict.
  function int unsigned check_contended(line_addr_t line, bit dirty, int phase,
                                        output bit given_back);
    int unsigned sent = env.home.snp_sent_cycle[line];
    int unsigned waited = env.home.snp_answer_waited[line];
    int unsigned latency = env.home.snp_answer_cycle[line] - sent - waited;
    bit data = env.home.snp_answer[line] == SRSP_SNP_RESP_DATA;
    bit with_lead = lead_op.exists(line);
    bit either;
    bit match_now;
    bit match_before = 1'b0;
    amu_wb_kind_e give_back_kind;
    given_back = found_being_given_back(line, sent, give_back_kind);
    either = with_lead && !(lead_op[line].have_rsp && lead_op[line].rsp_cycle < sent) &&
        (given_back || lead_op[line].arrival + 2 > sent ||
         lead_op[line].link_index >= env.model.requests_counted(sent));
    if (env.home.snp_sent_state[line] != HL_HELD)
      tb_fail($sformatf("line 0x%011h was not held when its snoop was sent", line));
    if (with_lead && !lead_op[line].sent)
      tb_fail($sformatf("op ahead of the snoop of line 0x%011h never sent", line));
    if (given_back) begin
      found_giving_back++;
      if (data != (give_back_kind == WB_WRITEBACK))
        tb_fail($sformatf(
                "%s: snoop of line 0x%011h in cycle %0d found it being given back with %s and was answered %s",
                contend_phase_name[phase],
                line,
                sent,
                give_back_kind == WB_WRITEBACK ? "WriteBack" : "Evict",
                srsp_name(env.home.snp_answer[line])
                ));
    end
    match_now = (data == (dirty || with_lead)) && (!data || env.home.snp_answer_data[line] == shadow_line(line));
    if (either)
      match_before = (data == dirty) && (!data || env.home.snp_answer_data[line] == lead_before[line]);
    if (with_lead) begin
      if (either) lead_either++;
      else lead_exact++;
    end
    if (!match_now && !match_before) begin
      string ahead = "";
      string expected = (dirty || with_lead) ? "SnpRespData" : "SnpResp";
      if (with_lead) ahead = $sformatf(" with an op arrived %0d cycles ahead", sent - lead_op[line].arrival);
      if (either) expected = {expected, " or the line before the op"};
      tb_fail($sformatf(
              "%s: snoop of %s line 0x%011h%s answered %s, expected %s from the reference model (first differing word %0d)",
              contend_phase_name[phase],
              dirty ? "dirty" : "clean",
              line,
              ahead,
              srsp_name(env.home.snp_answer[line]),
              expected,
              env.model.first_diff(
                  env.home.snp_answer_data[line], shadow_line(line)
              )
              ));
    end
    if (latency > cfg.snoop_bound)
      tb_fail($sformatf(
              "%s: snoop of %s line 0x%011h valid on SNP in cycle %0d answered in cycle %0d, %0d cycles not counting %0d without an SRSP credit, bound %0d",
              contend_phase_name[phase],
              dirty ? "dirty" : "clean",
              line,
              sent,
              env.home.snp_answer_cycle[line],
              latency,
              waited,
              cfg.snoop_bound
              ));
    return latency;
  endfunction

  function void note_case(int phase, int kind, int unsigned latency);
    contend_reached[phase][kind]++;
    if (latency > contend_case_worst[phase][kind]) contend_case_worst[phase][kind] = latency;
  endfunction

  // Plans a snoop of every line for cycle `at`, so they leave on SNP in
  // consecutive cycles, and checks every answer once all are back. A line
  // given back before its snoop could leave drops its plan.
  task automatic snoop_group(line_addr_t lines[$], bit dirty[$], int phase, int unsigned at,
                             int unsigned lead_percent = 0);
    int unsigned start = env.cycle;
    int youngest_dirty = -1;
    bit gave_back[$];
    foreach (lines[i]) begin
      if (chance(lead_percent) && at >= env.cycle + 10) begin
        lead_before[lines[i]] = shadow_line(lines[i]);
        lead_op[lines[i]] = mk(OP_ADD, SIZE_8B, addr_of(lines[i], 8 * $urandom_range(7)), rand64());
        send(lead_op[lines[i]], at - $urandom_range(8, 2));
      end
      env.home.snoop_at(lines[i], at, SNP_HELD, 1'b0);
      contend_snooped[lines[i]] = 1'b1;
    end
    forever begin
      bit open = 1'b0;
      foreach (lines[i])
      if (!answered_since(lines[i], at) && (planned(lines[i]) || env.home.snp_out.exists(lines[i])))
        open = 1'b1;
      if (!open) break;
      @(env.tick);
      if (env.cycle > start + 3000)
        tb_fail($sformatf("%s: snoop group planned for cycle %0d still open after 3000 cycles",
                          contend_phase_name[phase], at));
    end

    foreach (lines[i]) begin
      amu_wb_kind_e kind;
      gave_back.push_back(1'b0);
      if (!answered_since(lines[i], at)) begin
        if (lead_op.exists(lines[i])) lead_op.delete(lines[i]);
        contend_dropped[phase]++;
        continue;
      end
      gave_back[i] = found_being_given_back(lines[i], env.home.snp_sent_cycle[lines[i]], kind);
      if (dirty[i] && (youngest_dirty < 0 ||
                       env.home.snp_sent_cycle[lines[i]] > env.home.snp_sent_cycle[lines[youngest_dirty]]))
        youngest_dirty = i;
    end

    // the port watch has seen the cycle after the last answer
    wait_cycles(2);
    foreach (lines[i]) if (lead_op.exists(lines[i])) wait_response(lead_op[lines[i]]);
    foreach (lines[i]) begin
      int unsigned sent;
      int unsigned answer;
      int unsigned latency;
      int unsigned victims;
      int unsigned grant_acks;
      int unsigned dirty_overlap = 0;
      bit given_back;
      if (!answered_since(lines[i], at)) continue;
      sent = env.home.snp_sent_cycle[lines[i]];
      answer = env.home.snp_answer_cycle[lines[i]];
      latency = check_contended(lines[i], dirty[i], phase, given_back);
      contend_answers[phase]++;
      if (latency > contend_worst[phase]) contend_worst[phase] = latency;

      victims = given_back ? 0 : victim_reads(lines[i], sent, answer);
      grant_acks = watched(WATCH_GRANT_ACK, sent, answer);
      if (victims > contend_most_victim_reads[phase]) contend_most_victim_reads[phase] = victims;
      if (grant_acks > contend_most_grant_acks[phase]) contend_most_grant_acks[phase] = grant_acks;
      foreach (lines[j]) begin
        if (!dirty[j] || gave_back[j] || !answered_since(lines[j], at)) continue;
        if (env.home.snp_sent_cycle[lines[j]] <= answer && env.home.snp_answer_cycle[lines[j]] >= sent)
          dirty_overlap++;
      end
      if (i == youngest_dirty && dirty_overlap >= 3 && victims != 0)
        note_case(phase, CASE_DIRTY_GROUP, latency);
      if (!dirty[i] && victims != 0) note_case(phase, CASE_CLEAN, latency);
      if (grant_acks != 0 && answer > sent && watched(WATCH_ACK_OWED, sent, answer - 1) != 0)
        note_case(phase, CASE_GRANT_ACK, latency);
      tb_trace(env.cycle, $sformatf(
               "%s snoop of line 0x%011h: sent %0d, answered %0d, %0d cycles, %0d victim reads and %0d GrantAcks in the span, %0d dirty snoops overlap",
               dirty[i] ? "dirty" : "clean",
               lines[i],
               sent,
               answer,
               latency,
               victims,
               grant_acks,
               dirty_overlap
               ));
    end
  endtask

  function void contend_report(int phase);
    $display(
        "INFO %s: %0d snoop answers checked, %0d plans dropped, worst %0d cycles, at most %0d victim reads and %0d GrantAcks in one span",
        contend_phase_name[phase], contend_answers[phase], contend_dropped[phase],
        contend_worst[phase], contend_most_victim_reads[phase], contend_most_grant_acks[phase]);
    for (int k = 0; k < 3; k++)
    if (contend_reached[phase][k] != 0)
      $display("INFO %s: %s reached %0d times, worst %0d cycles, bound %0d",
               contend_phase_name[phase], contend_case_name[k], contend_reached[phase][k],
               contend_case_worst[phase][k], cfg.snoop_bound);
  endfunction

  function void contend_require(int phase, int kind);
    string key = $sformatf("%s_%0d", contend_phase_key[phase], kind);
    tb_measure({"snoop_contended_cycles_", key}, $sformatf("%0d", contend_case_worst[phase][kind]));
    if (contend_reached[phase][kind] == 0)
      tb_fail($sformatf("%s: case never reached: %s", contend_phase_name[phase],
                        contend_case_name[kind]));
  endfunction

  // DRAIN ROUND
  // The unit holds every line it can keep without the evictor running, most
  // of them dirty. A few more lines are being fetched with chains of ops, so
  // op reads join the victim reads once their Grants arrive. Snoop groups
  // then follow each other through the drain. The first of them after the
  // drain write is four dirty lines, snooped as the first victim reads start,
  // and the second starts with a clean line.
  task automatic drain_contention_round();
    int unsigned busy = (cfg.lines >= 64) ? 8 : 2;
    int unsigned per_busy = (cfg.entries - 8) / busy;
    int unsigned held = cfg.lines - cfg.evict_low_water - busy;
    line_addr_t busy_block;
    line_addr_t lines[$];
    bit dirty[$];
    int unsigned access;
    int unsigned done_cycle;
    bit left[line_addr_t];

    clear_candidates();
    cfg.grant_latency_min = 8;
    cfg.grant_latency_max = 30;
    take_candidates(held, knob("DRAIN_CLEAN_PERCENT", (cfg.lines >= 64) ? 5 : 30));
    wait_quiet();
    foreach (cand_line[i]) wait_held(cand_line[i]);

    cfg.wback_latency_min = 2;
    cfg.wback_latency_max = urange(4, (cfg.wb_ids >= 16) ? 30 : 8);
    busy_block = fresh_block(busy);
    for (int unsigned b = 0; b < busy; b++) env.home.line_latency[busy_block+b] = urange(5, 150);
    for (int unsigned k = 0; k < per_busy; k++)
    for (int unsigned b = 0; b < busy; b++) send(random_op(busy_block + b, 60));
    while (env.drv.queue.size() != 0) @(env.tick);
    wait_cycles($urandom_range(8));

    // The first group may have an op on some of its lines, sent just before the drain write.
    fork
      begin
        drain_start(access);
        drain_wait_done($sformatf("%0d held lines under snoop groups", held), done_cycle);
      end
      begin
        int unsigned group = 0;
        if (chance(50)) begin
          pick_group(lines, dirty);
          if (lines.size() >= 2) snoop_group(lines, dirty, CONTEND_DRAIN, env.cycle + 10, 60);
        end
        while (!env.model.draining) @(env.tick);
        wait_cycles($urandom_range(4));
        forever begin
          pick_group(lines, dirty, (group == 0) ? PICK_DIRTY : (group == 1) ? PICK_CLEAN_FIRST : PICK_MIXED);
          group++;
          if (lines.size() < 2) break;
          snoop_group(lines, dirty, CONTEND_DRAIN, env.cycle);
          wait_cycles($urandom_range(10));
        end
      end
    join
    env.model.final_check(left);
    reset_after_drain(null);
    need_snoop_credits();
  endtask

  // EVICTION STREAM
  // Writes and failing CAS ops to lines never used before, so every fetch
  // needs an eviction, and hits on three hot lines that keep E1 reading.
  // Snoop groups take idle held lines meanwhile, some with an op sent ahead.
  // Every other group is four lines just taken, snooped in consecutive
  // cycles while the stream keeps the victim reads going. Half of these
  // groups are four dirty lines, so the youngest dirty answer waits behind
  // three others, and the rest have one clean line at a random place.
  task automatic eviction_contention(int unsigned ops);
    line_addr_t hot = fresh_block(3);
    line_addr_t lines[$];
    bit dirty[$];
    bit stream_done = 1'b0;
    clear_candidates();
    cfg.grant_latency_min = 4;
    cfg.grant_latency_max = 16;
    cfg.wback_latency_min = 2;
    cfg.wback_latency_max = urange(4, 16);
    fork
      begin
        for (int unsigned i = 0; i < ops; i++) begin
          if (chance(30)) begin
            wait_queue_below(8);
            send(random_op(hot + $urandom_range(2), 60));
          end
          take_candidates(1, 20);
        end
        stream_done = 1'b1;
      end
      for (int unsigned group = 0; !stream_done; group++) begin
        wait_cycles($urandom_range(20, 2));
        if (group % 2 == 0) begin
          take_fresh_group(4, (group % 4 == 0) ? -1 : $urandom_range(3), lines, dirty);
          if (lines.size() >= 3) snoop_group(lines, dirty, CONTEND_EVICTION, env.cycle + 1);
        end else begin
          pick_group(lines, dirty);
          if (lines.size() >= 2) snoop_group(lines, dirty, CONTEND_EVICTION, env.cycle + 10, 30);
        end
      end
    join
    wait_quiet();
  endtask

  task automatic test_snoop_during_drain();
    int unsigned rounds = knob("ROUNDS", cfg.lines >= 64 ? 4 : 24);
    start();
    need_snoop_credits();
    start_port_watch();
    fadd_percent = 0;
    cfg.snoop_reuse = 0;
    for (int unsigned r = 0; r < rounds; r++) drain_contention_round();
    eviction_contention(knob("EVICTION_OPS", cfg.lines >= 64 ? 2000 : 1200));
    contend_report(CONTEND_DRAIN);
    contend_report(CONTEND_EVICTION);
    $display("INFO %0d answers checked with an op 2 or more cycles ahead of the snoop, %0d with one closer, %0d found their line being given back",
             lead_exact, lead_either, found_giving_back);
    snoop_summary();
    contend_require(CONTEND_DRAIN, CASE_DIRTY_GROUP);
    contend_require(CONTEND_DRAIN, CASE_CLEAN);
    contend_require(CONTEND_EVICTION, CASE_DIRTY_GROUP);
    contend_require(CONTEND_EVICTION, CASE_CLEAN);
    if (env.home.snoop_worst > cfg.snoop_bound)
      tb_fail($sformatf(
              "snoop answered after %0d cycles, bound %0d", env.home.snoop_worst, cfg.snoop_bound));
    finish();
  endtask

  // GRANT RUN
  // As many fetches as there are fill buffers (or fetch slots, if fewer) have
  // their Grants held at the home until every ReadUnique is in, so the Grants
  // then arrive in consecutive cycles, and a snoop group of idle held lines,
  // at least one of them clean, is planned around the first Grant. SRSP
  // entries at the home are held one cycle in even rounds and longer in odd
  // ones. With `scarce` the home has two SRSP entries, so GrantAcks and
  // answers also queue for credits.
  localparam int unsigned GRANT_PARKED = 100_000;  // Grant latency until the run is released

  task automatic grant_ack_round(int unsigned round, bit scarce);
    int unsigned fetches = (cfg.gnt_credits < cfg.fetch_slots) ? cfg.gnt_credits : cfg.fetch_slots;
    int unsigned group = chance(50) ? 4 : 3;
    int unsigned hold = (round[0] || scarce) ? urange(2, 8) : 1;
    line_addr_t fetch_block = fresh_block(fetches);
    line_addr_t lines[$];
    bit dirty[$];
    int unsigned ru;
    int unsigned last_ru = 0;
    int unsigned grant_start;
    int unsigned at;

    clear_candidates();
    cfg.grant_latency_min = 8;
    cfg.grant_latency_max = 20;
    take_candidates(group, 25, $urandom_range(group - 1));
    wait_quiet();
    foreach (cand_line[i]) wait_held(cand_line[i]);
    wait_cycles(4);
    foreach (cand_line[i]) begin
      lines.push_back(cand_line[i]);
      dirty.push_back(cand_dirty[i]);
    end

    env.home.rx_srsp.hold_min = hold;
    env.home.rx_srsp.hold_max = hold;
    for (int unsigned f = 0; f < fetches; f++) begin
      env.home.line_latency[fetch_block+f] = GRANT_PARKED;
      for (int k = $urandom_range(2); k >= 0; k--) send(random_op(fetch_block + f, 60));
    end

    // The Grants wait at the home until every ReadUnique is in, then all become ready at once.
    for (int unsigned f = 0; f < fetches; f++) begin
      wait_ru(fetch_block + f, ru);
      if (ru > last_ru) last_ru = ru;
    end
    grant_start = last_ru + urange(8, 20);
    if (grant_start <= env.cycle) grant_start = env.cycle + 1;
    foreach (env.home.gnt_q[i])
    if (env.home.gnt_q[i].line - fetch_block < fetches) env.home.gnt_q[i].ready = grant_start;
    env.home.gnt_q.sort() with (item.ready);
    for (int unsigned f = 0; f < fetches; f++) env.home.line_latency.delete(fetch_block + f);

    at = grant_start + $urandom_range(14);
    at = (at > 6) ? at - 6 : 0;
    if (at < env.cycle) at = env.cycle;
    snoop_group(lines, dirty, CONTEND_GRANTS, at, 40);
    wait_quiet();

    // give the fetched lines back, so the next round finds free slots
    for (int unsigned f = 0; f < fetches; f++) env.home.snoop(fetch_block + f);
    for (int unsigned f = 0; f < fetches; f++) wait_line_free(fetch_block + f);
    env.home.rx_srsp.hold_min = 0;
    wait_cycles(hold + 4);
  endtask

  task automatic test_snoop_grantack_contention();
    int unsigned rounds = knob("ROUNDS", 60);
    start();
    need_snoop_credits();
    start_port_watch();
    cfg.snoop_reuse = 0;
    for (int unsigned r = 0; r < rounds; r++) grant_ack_round(r, 1'b0);

    wait_quiet();
    wait_home_idle();
    env.home.rx_srsp.entries = 2;
    unit_reset(4);
    need_snoop_credits();
    for (int unsigned r = 0; r < rounds; r++) grant_ack_round(r, 1'b1);
    contend_report(CONTEND_GRANTS);
    $display("INFO %0d answers checked with an op 2 or more cycles ahead of the snoop, %0d with one closer, %0d found their line being given back",
             lead_exact, lead_either, found_giving_back);
    snoop_summary();
    contend_require(CONTEND_GRANTS, CASE_GRANT_ACK);
    if (env.home.snoop_worst > cfg.snoop_bound)
      tb_fail($sformatf(
              "snoop answered after %0d cycles, bound %0d", env.home.snoop_worst, cfg.snoop_bound));
    finish();
  endtask
