  // PROTOCOL MODEL CASES
  function int unsigned set_of(line_addr_t line);
    return int'(line % line_addr_t'(env.sf_sets));
  endfunction

  function void snoop_delays(int unsigned delay);
    foreach (env.used[i]) begin
      env.nodes[env.used[i]].snoop_delay_min = delay;
      env.nodes[env.used[i]].snoop_delay_max = delay;
    end
  endfunction

  function void gack_delay(hn_node n, int unsigned delay);
    n.gack_delay_min = delay;
    n.gack_delay_max = delay;
  endfunction

  task automatic wait_grant(hn_node n, int unsigned grants);
    int unsigned start = env.cycle;
    while (n.grants == grants) begin
      if (env.cycle - start > 20_000) tb_fail($sformatf("node %0d got no Grant: %s", n.id, env.summary()));
      @(env.tick);
    end
  endtask

  function int unsigned first_cycle(hn_event_e kind, line_addr_t line, int node_id);
    foreach (env.log[i])
      if (env.log[i].kind == kind && env.log[i].line == line && env.log[i].node == node_id) return env.log[i].cycle;
    tb_fail($sformatf("no event %s of node %0d for line %0h in the log", kind.name(), node_id, line));
    return 0;
  endfunction

  // First snoop of a line of the set other than the one named
  function bit find_snoop(int unsigned set, line_addr_t except, output hn_event_t found);
    foreach (env.log[i])
      if (env.log[i].kind == EV_SNP && set_of(env.log[i].line) == set && env.log[i].line != except) begin
        found = env.log[i];
        return 1'b1;
      end
    return 1'b0;
  endfunction

  task automatic wait_snoop(int unsigned set, line_addr_t except, output hn_event_t found);
    int unsigned start = env.cycle;
    while (!find_snoop(set, except, found)) begin
      if (env.cycle - start > 5_000) tb_fail($sformatf("no back-invalidation in set %0d", set));
      @(env.tick);
    end
  endtask

  task automatic test_model_grant_ack_holds_line();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = amu(3);
    hn_node d = core(4);

    // acknowledged Grants hold the line
    for (int delay = 1; delay <= 20; delay++) begin
      for (int kind = 0; kind < 2; kind++) begin
        line_addr_t line = fresh_line();
        hn_node other = (delay + kind) % 2 != 0 ? b : c;
        int unsigned grants = a.grants;
        string what = $sformatf("%s with the GrantAck %0d cycles late", kind != 0 ? "ReadUnique" : "ReadShared", delay);
        hn_event_t grant;
        hn_event_t ack;
        if (delay % 4 == 0) make_unique(c, line, 1'b1);
        gack_delay(a, delay);
        log_start();
        a.request(kind != 0 ? 2'(REQ_READ_UNIQUE) : 2'(REQ_READ_SHARED), line);
        while (a.req_q.size() > 0) @(env.tick);
        cycles(delay % 3);
        other.request(other.amu_like || delay % 2 != 0 ? 2'(REQ_READ_UNIQUE) : 2'(REQ_READ_SHARED), line);
        wait_grant(a, grants);
        wait_line(a, line);
        wait_line(other, line);
        grant = last(EV_GNT, line, a.id);
        ack = last(EV_SRSP, line, a.id, SRSP_GRANT_ACK);
        if (ack.cycle < grant.cycle + delay) tb_fail({what, ": the GrantAck was not held back"});
        foreach (env.log[i])
          if ((env.log[i].kind == EV_SNP || env.log[i].kind == EV_MRD) && env.log[i].line == line &&
              env.log[i].cycle > grant.cycle && env.log[i].cycle <= ack.cycle)
            tb_fail($sformatf("%s: %s of the line in cycle %0d, Grant in %0d, GrantAck in %0d", what,
                              env.log[i].kind.name(), env.log[i].cycle, grant.cycle, ack.cycle));
        if (count(EV_GNT, line, other.id) == 0) tb_fail({what, ": the request queued behind got no Grant"});
        if (count(EV_SNP, line, a.id) == 0) tb_fail({what, ": the request queued behind did not snoop the node"});
        foreach (env.used[i]) if (env.nodes[env.used[i]].cache.exists(line)) env.nodes[env.used[i]].drop(line);
      end
    end
    gack_delay(a, 0);

    // a ReadOnce ends with its Grant, so its node may be snooped at once
    for (int round = 0; round < 8; round++) begin
      line_addr_t line = fresh_line();
      hn_node other = round % 2 ? c : d;
      string what = $sformatf("ReadOnce round %0d", round);
      hn_event_t grant;
      if (round % 4 < 2) make_shared('{b, a}, line);
      else make_unique(a, line, 1'b0);
      a.drop(line);
      log_start();
      a.request(2'(REQ_READ_ONCE), line);
      while (a.req_q.size() > 0) @(env.tick);
      other.request(2'(REQ_READ_UNIQUE), line);
      wait_line(a, line);
      wait_line(other, line);
      grant = last(EV_GNT, line, a.id);
      if (last(EV_SNP, line, a.id).cycle <= grant.cycle)
        tb_fail({what, ": the node was snooped before its ReadOnce Grant"});
      expect_count({what, ", GrantAcks of the ReadOnce"}, count(EV_SRSP, line, a.id, SRSP_GRANT_ACK), 0);
      expect_count({what, ", answers of the node"}, count(EV_SRSP, line, a.id, SRSP_SNP_RESP), 1);
      expect_grant(what, other, line, GNT_UNIQUE);
      other.drop(line);
    end
  endtask

  // The AMU-like node is listed for a line it no longer holds and is snooped while it fetches it
  task automatic test_model_stale_amu_snoop();
    hn_node m = amu(2);
    hn_node a = core(1);
    hn_node c = core(3);
    hn_node h = core(4);
    int unsigned set = $urandom_range(env.sf_sets - 1);
    line_addr_t line = fresh_set_line(set);
    line_addr_t busy = fresh_set_line(set);
    line_addr_t miss = fresh_set_line(set);
    int unsigned first_req = 0;
    hn_event_t snoop;
    hn_event_t grant;

    make_unique(m, line, 1'b1);
    log_start();
    req(a, 2'(REQ_READ_ONCE), line);
    expect_snooped("ReadOnce on the AMU-like owner", line, node_bit(m.id), SNP_SHARED);
    if (m.cache.exists(line)) tb_fail("the AMU-like node kept the line after SnpShared");

    // the other way stays busy until h's GrantAck
    gack_delay(h, 1500);
    h.request(2'(REQ_READ_UNIQUE), busy);
    while (!h.cache.exists(busy)) @(env.tick);

    // every other REQ tracker waits on slow memory
    env.mem.read_latency = 400;
    for (int i = 0; i < env.req_trackers - 2; i++)
      core(10 + i).request(2'(REQ_READ_UNIQUE), fresh_set_line((set + 1 + i) % env.sf_sets));
    foreach (env.used[i]) while (env.nodes[env.used[i]].req_q.size() > 0) @(env.tick);
    c.request(2'(REQ_READ_UNIQUE), miss);
    cycles(1);
    m.backoff_min = 10;
    m.backoff_max = 30;
    m.request(2'(REQ_READ_UNIQUE), line);
    wait_line(m, line);
    env.mem.read_latency = 60;
    wait_line(c, miss);

    foreach (env.log[i])
      if (env.log[i].kind == EV_REQ && env.log[i].node == m.id && env.log[i].line == line && first_req == 0)
        first_req = env.log[i].cycle;
    if (m.retries == 0) tb_fail("the AMU-like node's ReadUnique was never Retried");
    snoop = last(EV_SNP, line, m.id, SNP_UNIQUE);
    grant = last(EV_GNT, line, m.id);
    if (snoop.cycle < first_req || snoop.cycle > grant.cycle)
      tb_fail($sformatf("back-invalidation of the line in cycle %0d, outside the fetch from %0d to %0d", snoop.cycle,
                        first_req, grant.cycle));
    expect_count("answers of the AMU-like node to SnpUnique", count(EV_SRSP, line, m.id, SRSP_SNP_RESP), 1);
    expect_grant("ReadUnique after the back-invalidation", m, line, GNT_UNIQUE);
    wait_line(h, busy);
    gack_delay(h, 0);
  endtask

  // A request of a victim line meets the end of its back-invalidation while another miss needs a BI tracker
  task automatic test_model_bi_reuse_under_chain();
    hn_node first = core(1);
    hn_node reader = core(2);
    hn_node second = core(3);
    hn_node blocker = core(4);
    int unsigned checked = 0;
    fill_filter(0, env.sf_sets, 1'b1);
    for (int offset = -4; offset <= 10; offset++) begin
      int unsigned base = $urandom_range(env.sf_sets - 1);
      int unsigned sets[$] = '{base, (base + 5) % env.sf_sets, (base + 11) % env.sf_sets};
      line_addr_t first_line;
      line_addr_t second_line;
      line_addr_t block_line;
      hn_event_t block;
      hn_event_t snoop;
      hn_event_t answer;
      hn_node holder;
      block_line = fresh_set_line(sets[0]);
      first_line = fresh_set_line(sets[1]);
      second_line = fresh_set_line(sets[2]);

      // one BI tracker stays busy on a slow holder
      snoop_delays(400);
      log_start();
      blocker.request(2'(REQ_READ_UNIQUE), block_line);
      wait_snoop(sets[0], block_line, block);
      snoop_delays(12);

      first.request(2'(REQ_READ_UNIQUE), first_line);
      wait_snoop(sets[1], first_line, snoop);
      holder = env.nodes[snoop.node];
      while (int'(env.cycle) < int'(snoop.cycle) + 12 + offset) @(env.tick);
      if (offset % 2) second.request(2'(REQ_READ_UNIQUE), second_line);
      reader.request(offset % 3 ? 2'(REQ_READ_SHARED) : 2'(REQ_READ_UNIQUE), snoop.line);
      if (!(offset % 2)) second.request(2'(REQ_READ_UNIQUE), second_line);
      wait_quiet();

      answer.cycle = 0;
      foreach (env.log[i])
        if (env.log[i].kind == EV_SRSP && env.log[i].line == snoop.line && env.log[i].node == holder.id &&
            env.log[i].code != SRSP_GRANT_ACK && answer.cycle == 0)
          answer = env.log[i];
      if (last(EV_GNT, snoop.line, reader.id).cycle <= answer.cycle)
        tb_fail($sformatf("offset %0d: Grant of the victim line before its holder answered the back-invalidation",
                          offset));
      if (last(EV_GNT, snoop.line, reader.id).error || last(EV_GNT, second_line, second.id).error)
        tb_fail($sformatf("offset %0d: Grant with error", offset));
      if (holder != reader && holder.cache.exists(snoop.line)) tb_fail($sformatf("offset %0d: holder kept the victim line", offset));
      checked++;
    end
    snoop_delays(2);
    $display("INFO rounds %0d", checked);
  endtask

  // A miss starts to wait for a way around the end of its set's only short transaction
  task automatic test_model_wake_in_end_cycle();
    hn_node owner = core(1);
    hn_node keeper = core(2);
    hn_node late = core(3);
    string missed = "";
    gack_delay(owner, 40);
    gack_delay(keeper, 1200);
    for (int offset = -10; offset <= 4; offset++) begin
      int unsigned set = (offset + 10) % env.sf_sets;
      line_addr_t kept = fresh_set_line(set);
      line_addr_t ending = fresh_set_line(set);
      line_addr_t line = fresh_set_line(set);
      int unsigned grants = owner.grants;
      int unsigned ack_cycle;
      bit woken;
      log_start();
      keeper.request(2'(REQ_READ_UNIQUE), kept);
      while (!keeper.cache.exists(kept)) @(env.tick);
      owner.request(2'(REQ_READ_UNIQUE), ending);
      wait_grant(owner, grants);
      ack_cycle = owner.last_grant_cycle + 40;
      while (int'(env.cycle) < int'(ack_cycle) + offset) @(env.tick);
      late.request(2'(REQ_READ_UNIQUE), line);
      wait_line(late, line, 3000);
      woken = keeper.gack_due.exists(kept);
      expect_grant($sformatf("offset %0d", offset), late, line, GNT_UNIQUE);
      wait_line(keeper, kept);
      wait_line(owner, ending);

      // the short transaction's end must wake the miss, the long one's GrantAck comes too late
      if (woken) begin
        expect_snooped($sformatf("offset %0d", offset), ending, node_bit(owner.id), SNP_UNIQUE);
      end else begin
        missed = {missed, $sformatf(" [offset %0d: REQ %0d, short GrantAck %0d, long GrantAck %0d, Grant %0d]",
                                    offset, last(EV_REQ, line, late.id).cycle,
                                    last(EV_SRSP, ending, owner.id, SRSP_GRANT_ACK).cycle,
                                    last(EV_SRSP, kept, keeper.id, SRSP_GRANT_ACK).cycle,
                                    last(EV_GNT, line, late.id).cycle)};
      end
    end
    if (missed != "") tb_fail({"miss not woken by the end of its set's transaction:", missed});
  endtask

  // Every REQ tracker is busy, one line of the set has no transaction, and a request to it is Retried
  task automatic test_model_victim_in_h1_retried();
    hn_node keeper = core(2);
    hn_node holder = core(3);
    hn_node x = core(4);
    hn_node crowd[$];
    int unsigned hits = 0;
    string missed = "";
    for (int i = 0; i < env.req_trackers - 1; i++) crowd.push_back(core(10 + i));
    gack_delay(keeper, 1500);
    x.backoff_min = 4;
    x.backoff_max = 8;
    for (int offset = -3; offset <= 6; offset++) begin
      int unsigned set = offset + 3;
      line_addr_t kept = fresh_set_line(set);
      line_addr_t victim = fresh_set_line(set);
      line_addr_t line = fresh_set_line(set);
      int unsigned retries;
      bit woken;
      log_start();
      keeper.request(2'(REQ_READ_UNIQUE), kept);
      while (!keeper.cache.exists(kept)) @(env.tick);
      make_unique(holder, victim, offset % 2 != 0);
      foreach (crowd[i]) crowd[i].request(2'(REQ_READ_UNIQUE), line);
      cycles(offset + 3);
      retries = x.retries;
      x.request(2'(REQ_READ_UNIQUE), victim);
      foreach (crowd[i]) wait_line(crowd[i], line, 3000);
      wait_line(x, victim, 3000);
      woken = keeper.gack_due.exists(kept);
      if (!snooped(victim, SNP_UNIQUE)[holder.id])
        tb_fail($sformatf("offset %0d: the holder of the victim line was never snooped", offset));
      expect_grant($sformatf("offset %0d, Retried request", offset), x, victim, GNT_UNIQUE);
      if (x.retries > retries) hits++;
      wait_line(keeper, kept);
      if (!woken)
        missed = {missed, $sformatf(" [offset %0d: first REQ of the line %0d, first REQ of the victim %0d%s, long GrantAck %0d, first Grant of the line %0d]",
                                    offset, first_cycle(EV_REQ, line, crowd[0].id), first_cycle(EV_REQ, victim, x.id),
                                    x.retries > retries ? " Retried" : "",
                                    last(EV_SRSP, kept, keeper.id, SRSP_GRANT_ACK).cycle,
                                    last(EV_GNT, line, crowd[0].id).cycle)};
    end
    if (missed != "") tb_fail({"the line's requests waited for the end of the set's long transaction:", missed});
    if (hits == 0) tb_fail("the request to the victim line was never Retried");
    $display("INFO rounds with the victim's request Retried %0d", hits);
  endtask

  // WB FLITS WAIT FOR A TRACKER
  task automatic test_wb_waits_for_tracker();
    hn_node writers[$];
    hn_node filler = core(9);
    line_addr_t lines[$];
    int unsigned owner_of[$];
    int unsigned acks = 0;
    for (int w = 0; w < 4; w++) writers.push_back(core(1 + w));
    for (int i = 0; i < 2 * env.wb_trackers + 8; i++) begin
      hn_node n = writers[i%4];
      lines.push_back(fresh_line());
      owner_of.push_back(i % 4);
      while (n.outstanding() >= 8) @(env.tick);
      n.request(2'(REQ_READ_UNIQUE), lines[i]);
    end
    foreach (lines[i]) wait_line(writers[owner_of[i]], lines[i]);
    foreach (lines[i]) writers[owner_of[i]].write(lines[i]);

    // no memory write can go, so every WB tracker keeps its line
    env.mwr_credits.stop = 1'b1;
    while (env.mwr_credits.dut_held > 0) begin
      line_addr_t line = fresh_line();
      make_unique(filler, line, 1'b1);
      filler.write_back(line);
      cycles(20);
    end
    log_start();
    foreach (lines[i]) writers[owner_of[i]].write_back(lines[i]);
    cycles(400);
    foreach (env.log[i]) if (env.log[i].kind == EV_RSP && env.log[i].code == RSP_WB_ACK) acks++;
    if (acks > env.wb_trackers)
      tb_fail($sformatf("%0d WbAcks with %0d WB trackers and no memory write", acks, env.wb_trackers));
    if (env.wb_credits.held != 0) tb_fail("WB credits returned with every WB tracker busy");
    env.mwr_credits.stop = 1'b0;
    wait_quiet();

    foreach (lines[i]) begin
      hn_node n = writers[owner_of[i]];
      expect_count($sformatf("WbAcks of line %0h", lines[i]), count(EV_RSP, lines[i], n.id, RSP_WB_ACK), 1);
      expect_count($sformatf("memory writes of line %0h", lines[i]), count(EV_MWR, lines[i]), 1);
      if (env.mem.read(lines[i]) != env.ref_model.get(lines[i]).value)
        tb_fail($sformatf("line %0h not written with its WriteBack data", lines[i]));
    end
    $display("INFO WbAcks while memory writes stopped %0d", acks);
  endtask

  // MEMORY READ ERROR AFTER SNOOPS AND A VICTIM
  task automatic test_err_mem_read_restore();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    hn_node d = core(4);
    hn_node holder = core(5);
    b.clean_data_pct = 0;

    // ReadUnique on Shared holders
    for (int round = 0; round < 3; round++) begin
      line_addr_t line = fresh_line();
      string what = $sformatf("read error on a ReadUnique that snooped holders, round %0d", round);
      hn_event_t grant;
      case (round)
        0: make_shared('{b, c}, line);
        1: make_unique(b, line, 1'b0);
        default: make_shared('{b, c, a}, line);
      endcase
      env.mem.read_errors[line] = 1;
      log_start();
      req(a, 2'(REQ_READ_UNIQUE), line);
      grant = last(EV_GNT, line, a.id);
      if (!grant.error) tb_fail({what, ": Grant without error"});
      expect_snooped(what, line, round == 1 ? node_bit(b.id) : node_bit(b.id) | node_bit(c.id), SNP_UNIQUE);
      expect_errors(1 << ERR_BIT_MEM_READ, what);
      expect_capture(ERR_BIT_MEM_READ, OP_READ_UNIQUE, a.id, grant.id, line, 1'b1, what);
      clear_errors();
      req(d, 2'(REQ_READ_SHARED), line);
      expect_holders(what, line, node_bit(d.id));
      d.drop(line);
    end

    // ReadUnique and ReadShared that took a victim's way
    for (int round = 0; round < 4; round++) begin
      int unsigned set = $urandom_range(env.sf_sets - 1);
      line_addr_t lines[$];
      line_addr_t line;
      hn_event_t grant;
      hn_event_t snoop;
      string what = $sformatf("read error on a %s that took a victim's way", round % 2 ? "ReadShared" : "ReadUnique");
      for (int k = 0; k < env.sf_ways; k++) begin
        lines.push_back(fresh_set_line(set));
        holder.request(2'(REQ_READ_UNIQUE), lines[k]);
      end
      foreach (lines[k]) wait_line(holder, lines[k]);
      foreach (lines[k]) holder.write(lines[k]);
      line = fresh_set_line(set);
      env.mem.read_errors[line] = 1;
      log_start();
      req(a, round % 2 ? 2'(REQ_READ_SHARED) : 2'(REQ_READ_UNIQUE), line);
      grant = last(EV_GNT, line, a.id);
      if (!grant.error) tb_fail({what, ": Grant without error"});
      if (!find_snoop(set, line, snoop)) tb_fail({what, ": no back-invalidation"});
      if (holder.cache.exists(snoop.line)) tb_fail({what, ": the victim's holder kept the line"});
      expect_errors(1 << ERR_BIT_MEM_READ, what);
      expect_capture(ERR_BIT_MEM_READ, round % 2 ? OP_READ_SHARED : OP_READ_UNIQUE, a.id, grant.id, line, 1'b1, what);
      clear_errors();

      // the victim stays back-invalidated and the failed line has no holder
      req(d, 2'(REQ_READ_SHARED), snoop.line);
      expect_holders({what, ", victim"}, snoop.line, node_bit(d.id));
      req(c, round < 2 ? 2'(REQ_READ_SHARED) : 2'(REQ_READ_UNIQUE), line);
      expect_holders({what, ", failed line"}, line, node_bit(c.id), 251);
      foreach (env.used[i]) begin
        hn_node n = env.nodes[env.used[i]];
        foreach (n.cache[l]) if (!n.line_busy(l)) n.give_up(l);
      end
      wait_quiet();
    end
  endtask

  // SNPRESPDATA FROM A SHARED HOLDER
  task automatic test_err_shared_data();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    hn_node d = core(4);
    hn_node e = core(5);
    for (int round = 0; round < 6; round++) begin
      line_addr_t line = fresh_line();
      hn_node requester = round % 3 == 1 ? a : e;
      bit kept = round % 2 == 0;
      string what = $sformatf("SnpRespData %s from a sharer, round %0d",
                              kept ? "keeping Shared" : "with state Invalid", round);
      case (round % 3)
        0: make_shared('{b, c}, line);
        1: make_shared('{b, a}, line);
        default: make_shared('{c, b, d}, line);
      endcase
      b.shared_gives_data = 1'b1;
      b.shared_data_state = kept ? SNP_LEFT_SHARED : SNP_LEFT_INVALID;
      log_start();
      req(requester, 2'(REQ_READ_UNIQUE), line);
      b.shared_gives_data = 1'b0;
      b.shared_data_state = SNP_LEFT_INVALID;
      expect_count({what, ", SnpRespData"}, count(EV_SRSP, line, b.id, SRSP_SNP_RESP_DATA), 1);
      expect_grant(what, requester, line, GNT_UNIQUE);
      expect_count({what, ", memory writes"}, count(EV_MWR, line), 0);
      if (env.mem.read(line) != env.ref_model.get(line).value) tb_fail({what, ": memory took the sharer's data"});
      // state Invalid is what a node sends while its WriteBack is outstanding
      if (kept) begin
        expect_errors(1 << ERR_BIT_PROTOCOL, what);
        expect_capture(ERR_BIT_PROTOCOL, OP_SRSP, b.id, 0, line, 1'b0, what);
        clear_errors();
      end else begin
        expect_errors(0, what);
      end

      // the line is free for the next request
      if (round % 2) requester.write(line);
      log_start();
      req(d, 2'(REQ_READ_SHARED), line);
      expect_snooped({what, ", next request"}, line, node_bit(requester.id), SNP_SHARED);
      foreach (env.used[i]) begin
        hn_node n = env.nodes[env.used[i]];
        if (n.cache.exists(line) && !n.line_busy(line)) n.give_up(line);
      end
      wait_quiet();
    end
  endtask
