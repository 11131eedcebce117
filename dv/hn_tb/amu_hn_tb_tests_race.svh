  // PIPELINE AND ORDERING CASES
  // ReadShared and ReadOnce on an owner that answers Invalid or keeps Shared
  task automatic test_owner_snoop_states();
    hn_node a = core(1);
    for (int owner_kind = 0; owner_kind < 2; owner_kind++) begin
      for (int read_once = 0; read_once < 2; read_once++) begin
        hn_node b = owner_kind == 0 ? amu(2) : core(4);
        line_addr_t line = fresh_line();
        string what = $sformatf("%s on an owner that %s", read_once ? "ReadOnce" : "ReadShared",
                                owner_kind == 0 ? "answers Invalid" : "keeps Shared");
        b.keep_shared_pct = 100;
        make_unique(b, line, 1'b1);
        log_start();
        req(a, read_once ? 2'(REQ_READ_ONCE) : 2'(REQ_READ_SHARED), line);
        expect_snooped(what, line, node_bit(b.id), SNP_SHARED);
        expect_grant(what, a, line, read_once ? GNT_INVALID : GNT_SHARED);
        if (owner_kind == 1 && !b.cache.exists(line)) tb_fail({what, ": the owner kept no copy"});
        expect_holders(what, line, read_once ? node_bit(b.id) : node_bit(a.id) | node_bit(b.id), 200);
      end
    end
  endtask

  // Two requests of one line in consecutive cycles
  task automatic test_same_line_back_to_back();
    hn_node list[$];
    for (int i = 0; i < 4; i++) list.push_back(i % 2 ? amu(10 + i) : core(10 + i));
    for (int round = 0; round < 40; round++) begin
      line_addr_t line = fresh_line();
      int unsigned gap = round % 4;
      int unsigned first = $urandom_range(3);
      int unsigned second = (first + 1 + $urandom_range(2)) % 4;
      hn_node x = list[first];
      hn_node y = list[second];
      if (round % 5 == 4) begin
        make_unique(x, line, 1'b1);
        x.write_back(line);
      end else begin
        x.request(x.amu_like ? 2'(REQ_READ_UNIQUE) : 2'($urandom_range(2)), line);
      end
      cycles(gap);
      y.request(y.amu_like ? 2'(REQ_READ_UNIQUE) : 2'($urandom_range(1)), line);
      wait_line(x, line);
      wait_line(y, line);
      if (x.cache.exists(line) && x.cache[line].state == GNT_UNIQUE) x.write(line);
      if (y.cache.exists(line) && y.cache[line].state == GNT_UNIQUE) y.write(line);
      foreach (list[i]) if (list[i].cache.exists(line)) list[i].give_up(line);
    end
  endtask

  // A request that arrives as the GrantAck ends its line's transaction
  task automatic test_chain_on_ending_tracker();
    hn_node a = core(1);
    hn_node b = amu(2);
    a.gack_delay_min = 10;
    a.gack_delay_max = 10;
    for (int offset = -4; offset <= 10; offset++) begin
      for (int kind = 0; kind < 2; kind++) begin
        line_addr_t line = fresh_line();
        int unsigned grants = a.grants;
        int unsigned ack_cycle;
        log_start();
        a.request(2'(REQ_READ_UNIQUE), line);
        while (a.grants == grants) @(env.tick);
        ack_cycle = a.last_grant_cycle + 10;
        while (int'(env.cycle) < int'(ack_cycle) + offset) @(env.tick);
        if (kind == 0) b.request(2'(REQ_READ_UNIQUE), line);
        else begin
          a.write(line);
          a.write_back(line);
        end
        wait_line(a, line);
        wait_line(b, line);
        if (kind == 0) begin
          expect_grant($sformatf("request %0d cycles after the GrantAck", offset), b, line, GNT_UNIQUE);
          expect_snooped($sformatf("request %0d cycles after the GrantAck", offset), line, node_bit(a.id));
          b.give_up(line);
        end else if (last(EV_RSP, line, a.id).cycle < last(EV_SRSP, line, a.id, SRSP_GRANT_ACK).cycle) begin
          tb_fail("WbAck before the GrantAck it overtook");
        end
        wait_line(b, line);
      end
    end
  endtask

  // A full set, a miss in it, and WriteBacks of the set's lines around the victim choice
  task automatic test_writeback_meets_victim();
    hn_node a = core(1);
    hn_node b = core(2);
    for (int offset = 0; offset < 12; offset++) begin
      int unsigned set = $urandom_range(env.sf_sets - 1);
      line_addr_t lines[$];
      line_addr_t line;
      for (int k = 0; k < env.sf_ways; k++) begin
        lines.push_back(fresh_set_line(set));
        b.request(2'(REQ_READ_UNIQUE), lines[k]);
      end
      foreach (lines[k]) wait_line(b, lines[k]);
      foreach (lines[k]) b.write(lines[k]);
      lines.shuffle();
      line = fresh_set_line(set);
      a.request(2'(REQ_READ_UNIQUE), line);
      cycles(offset);
      foreach (lines[k]) if (b.cache.exists(lines[k])) b.write_back(lines[k]);
      wait_line(a, line);
      foreach (lines[k]) wait_line(b, lines[k]);
      a.write(line);
      a.give_up(line);
      wait_quiet();
      foreach (lines[k]) req(a, 2'(REQ_READ_ONCE), lines[k]);
    end
  endtask

  // Two lookups of one set at spacings of 1 to 6 cycles, the bank idle between
  task automatic test_set_spacing();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    for (int spacing = 1; spacing <= 6; spacing++) begin
      for (int kind = 0; kind < 3; kind++) begin
        int unsigned set = $urandom_range(env.sf_sets - 1);
        line_addr_t first = fresh_set_line(set);
        line_addr_t second = fresh_set_line(set);
        string what = $sformatf("spacing %0d case %0d", spacing, kind);
        if (kind == 1) make_unique(b, first, 1'b1);
        if (kind == 2) make_shared('{b, a}, first);
        wait_quiet();
        case (kind)
          0: a.request(2'(REQ_READ_UNIQUE), first);
          1: b.write_back(first);
          default: a.evict(first);
        endcase
        cycles(spacing);
        c.request(2'(REQ_READ_SHARED), second);
        wait_quiet();
        case (kind)
          0: expect_holders({what, " first line"}, first, node_bit(a.id));
          1: expect_holders({what, " first line"}, first, '0);
          default: expect_holders({what, " first line"}, first, node_bit(b.id));
        endcase
        expect_holders({what, " second line"}, second, node_bit(c.id), 251);
        foreach (env.used[i]) if (env.nodes[env.used[i]].cache.exists(first)) env.nodes[env.used[i]].drop(first);
      end
    end
  endtask

  // Holders fill every way of every set, spread over nodes 20 to 27
  task automatic fill_filter(int unsigned base_set, int unsigned sets, bit dirty);
    hn_node holders[$];
    int unsigned total = 0;
    for (int h = 0; h < 8; h++) begin
      hn_node n = core(20 + h);
      n.snoop_delay_min = 1;
      n.snoop_delay_max = 2;
      holders.push_back(n);
    end
    for (int s = 0; s < sets; s++) begin
      for (int k = 0; k < env.sf_ways; k++) begin
        hn_node n = holders[total%8];
        line_addr_t line = env.set_line((base_set + s) % env.sf_sets, k);
        while (n.outstanding() >= 8) @(env.tick);
        n.request(2'(REQ_READ_UNIQUE), line);
        total++;
      end
    end
    foreach (holders[h]) while (!holders[h].idle()) @(env.tick);
    if (dirty) foreach (holders[h]) foreach (holders[h].cache[line]) holders[h].write(line);
  endtask

  task automatic test_full_filter();
    hn_node writer = core(20);
    line_addr_t lines[$];
    bit [31:0] count_before;
    bit [31:0] count_after;
    int unsigned misses = env.sf_sets > 64 ? 400 : 60;
    fill_filter(0, env.sf_sets, 1'b0);
    reg_read(HN_REG_CNT_BACK_INVALS, count_before);
    foreach (writer.cache[line]) if (lines.size() < misses / 2) lines.push_back(line);
    foreach (lines[i]) writer.write(lines[i]);
    for (int i = 0; i < misses; i++) begin
      hn_node n = core(1 + i % 4);
      while (n.outstanding() >= 16) @(env.tick);
      n.request(2'(REQ_READ_UNIQUE), fresh_line());
      if (i < lines.size() && writer.cache.exists(lines[i])) writer.write_back(lines[i]);
    end
    wait_quiet(200_000);
    reg_read(HN_REG_CNT_BACK_INVALS, count_after);
    if (count_after - count_before == 0) tb_fail("no back-invalidation with the filter full");
    $display("INFO back-invalidations %0d for %0d misses", count_after - count_before, misses);
  endtask

  // A write error whose ack comes back after its tracker served other lines
  task automatic test_write_error_reused_tracker();
    hn_node a = core(1);
    hn_node b = core(2);
    line_addr_t line = fresh_line();
    line_addr_t others[$];
    hn_event_t ack;
    int unsigned error_due;
    for (int i = 0; i < 2 * env.wb_trackers + 8; i++) begin
      others.push_back(fresh_line());
      a.request(2'(REQ_READ_UNIQUE), others[i]);
    end
    foreach (others[i]) wait_line(a, others[i]);
    make_unique(b, line, 1'b1);
    reg_write(HN_REG_ERR_IRQ_EN, 32'(1 << ERR_BIT_MEM_WRITE));
    env.mem.write_latency = 400;
    env.mem.write_errors[line] = 1;
    log_start();
    write_back(b, line);
    ack = last(EV_RSP, line, b.id);
    error_due = ack.cycle + 300;
    env.mem.write_latency = 30;

    // every WB tracker serves other lines before the ack comes back
    foreach (others[i]) begin
      a.write(others[i]);
      a.write_back(others[i]);
    end
    while (env.cycle < error_due) begin
      if (env.o_irq === 1'b1) tb_fail("irq_o before the write ack with error");
      @(env.tick);
    end
    if (!a.idle()) tb_fail("the other WriteBacks took longer than the slow write ack");
    wait_quiet();
    expect_errors(1 << ERR_BIT_MEM_WRITE, "write error after tracker reuse");
    expect_capture(ERR_BIT_MEM_WRITE, OP_WRITE_BACK, b.id, ack.id, line, 1'b1, "write error after tracker reuse");
    if (env.o_irq !== 1'b1) tb_fail("irq_o low after the write error");
    clear_errors();
    reg_write(HN_REG_ERR_IRQ_EN, 32'h0);
  endtask

  // RACES ON ONE LINE
  task automatic test_race_wb_snoop();
    hn_node a = core(1);
    for (int offset = 0; offset < 14; offset++) begin
      hn_node b = offset % 2 ? amu(2) : core(3);
      line_addr_t line = fresh_line();
      b.snoop_delay_min = offset % 3;
      b.snoop_delay_max = offset % 3;
      make_unique(b, line, 1'b1);
      a.request(offset % 4 == 1 ? 2'(REQ_READ_SHARED) : 2'(REQ_READ_UNIQUE), line);
      cycles(offset);
      if (b.cache.exists(line)) b.write_back(line);
      wait_line(a, line);
      wait_line(b, line);
      if (a.cache.exists(line)) a.give_up(line);
      wait_line(a, line);
    end
  endtask

  task automatic test_race_evict_snoop();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    for (int offset = 0; offset < 14; offset++) begin
      line_addr_t line = fresh_line();
      if (offset % 2) make_shared('{b, c}, line);
      else make_unique(b, line, 1'b0);
      a.request(2'(REQ_READ_UNIQUE), line);
      cycles(offset);
      if (b.cache.exists(line)) b.evict(line);
      wait_line(a, line);
      wait_line(b, line);
      a.give_up(line);
      wait_line(a, line);
    end
  endtask

  // WriteBack or Evict sent before the GrantAck of the Grant it follows
  task automatic test_race_wb_gack();
    hn_node a = core(1);
    a.gack_delay_min = 30;
    a.gack_delay_max = 30;
    for (int round = 0; round < 8; round++) begin
      line_addr_t line = fresh_line();
      log_start();
      a.request(2'(REQ_READ_UNIQUE), line);
      while (!a.cache.exists(line)) @(env.tick);
      if (round % 2 == 0) begin
        a.write(line);
        a.write_back(line);
      end else begin
        a.evict(line);
      end
      wait_line(a, line);
      if (last(EV_RSP, line, a.id).cycle < last(EV_SRSP, line, a.id, SRSP_GRANT_ACK).cycle)
        tb_fail("WbAck before the GrantAck it overtook");
      expect_holders("WB flit that overtook its GrantAck", line, '0);
    end
  endtask

  // Requests of a victim line while its back-invalidation runs
  task automatic test_race_chain_bi();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    hn_node d = amu(4);
    b.snoop_delay_min = 10;
    b.snoop_delay_max = 20;
    for (int round = 0; round < 8; round++) begin
      int unsigned set = $urandom_range(env.sf_sets - 1);
      line_addr_t lines[$];
      for (int k = 0; k < env.sf_ways; k++) begin
        lines.push_back(fresh_set_line(set));
        b.request(2'(REQ_READ_UNIQUE), lines[k]);
      end
      foreach (lines[k]) wait_line(b, lines[k]);
      if (round % 2) foreach (lines[k]) b.write(lines[k]);
      a.request(2'(REQ_READ_UNIQUE), fresh_set_line(set));
      cycles(4 + round % 4);
      foreach (lines[k]) begin
        if (k % 2) c.request(2'(REQ_READ_SHARED), lines[k]);
        else d.request(2'(REQ_READ_UNIQUE), lines[k]);
      end
      wait_quiet();
      foreach (env.used[i]) begin
        hn_node n = env.nodes[env.used[i]];
        foreach (n.cache[line]) if (!n.line_busy(line)) n.give_up(line);
      end
      wait_quiet();
    end
  endtask

  // LIMITS
  task automatic test_pools_full();
    hn_node flood[$];
    hn_node b = core(40);
    line_addr_t lines[$];
    bit [31:0] retries;

    // REQ trackers: slow memory and more requests than trackers
    env.mem.read_latency = 300;
    for (int i = 0; i < 6; i++) begin
      flood.push_back(i % 2 ? amu(1 + i) : core(1 + i));
      flood[i].backoff_min = 10;
      flood[i].backoff_max = 60;
    end
    for (int r = 0; r < (env.req_trackers + env.req_trackers / 2) / 6 + 1; r++)
      foreach (flood[i]) flood[i].request(2'(REQ_READ_UNIQUE), fresh_line());
    wait_quiet(100_000);
    if (env.retry_seen == 0) tb_fail("no Retry with every REQ tracker busy");
    reg_read(HN_REG_CNT_RETRIES, retries);
    expect_count("CNT_RETRIES", retries, env.retry_seen);
    env.mem.read_latency = 60;

    // WB trackers: no memory write can go for a while
    for (int i = 0; i < 2 * env.wb_trackers + 8; i++) begin
      lines.push_back(fresh_line());
      b.request(2'(REQ_READ_UNIQUE), lines[i]);
    end
    foreach (lines[i]) wait_line(b, lines[i]);
    env.mwr_credits.stop = 1'b1;
    foreach (lines[i]) b.write_back(lines[i]);
    cycles(400);
    env.mwr_credits.stop = 1'b0;
    wait_quiet();

    // BI trackers: misses in full sets whose holders answer slowly
    b.snoop_delay_min = 150;
    b.snoop_delay_max = 200;
    lines.delete();
    for (int s = 0; s < env.bi_trackers + 3; s++)
      for (int k = 0; k < env.sf_ways; k++) begin
        lines.push_back(env.set_line((s * 5) % env.sf_sets, k + 40));
        b.request(2'(REQ_READ_UNIQUE), lines[$]);
      end
    foreach (lines[i]) wait_line(b, lines[i]);
    for (int s = 0; s < env.bi_trackers + 3; s++)
      flood[s%6].request(2'(REQ_READ_UNIQUE), env.set_line((s * 5) % env.sf_sets, 90));
    wait_quiet(100_000);
  endtask

  // Saturating nodes keep every REQ tracker busy
  task automatic flood_step(hn_node flood[$], int unsigned per_node);
    foreach (flood[i]) if (flood[i].reqs.size() < per_node) flood[i].request(2'(REQ_READ_UNIQUE), fresh_line());
    foreach (flood[i]) foreach (flood[i].cache[line]) if (!flood[i].line_busy(line)) flood[i].drop(line);
  endtask

  // A node that enters the reservation queue behind at most k others takes a
  // tracker with its first REQ 16 cycles or more after the k+1-th GrantAck
  // that frees a REQ tracker after its entry.
  task automatic test_retry_reserve();
    hn_node flood[$];
    hn_node x = core(50);
    int unsigned entry = 0;
    int unsigned frees = 0;
    int unsigned bound = 0;
    int unsigned sends[$];
    line_addr_t line = fresh_line();
    bit [31:0] retries;
    for (int i = 0; i < 3; i++) begin
      flood.push_back(core(1 + i));
      flood[i].gack_delay_min = 8;
      flood[i].gack_delay_max = 8;
      flood[i].backoff_min = 1;
      flood[i].backoff_max = 4;
    end
    x.backoff_min = 20;
    x.backoff_max = 20;
    for (int c = 0; c < 300; c++) begin
      flood_step(flood, env.req_trackers / 3 + 1);
      @(env.tick);
    end
    for (int attempt = 0; attempt < 20 && x.retries == 0; attempt++) begin
      log_start();
      x.request(2'(REQ_READ_UNIQUE), line);
      while (x.line_busy(line)) begin
        flood_step(flood, env.req_trackers / 3 + 1);
        @(env.tick);
        if (env.cycle > 300_000) tb_fail("the Retried node never got a tracker");
      end
      if (x.retries == 0) begin
        x.drop(line);
        line = fresh_line();
      end
    end
    if (x.retries == 0) tb_fail("the node was never Retried with every tracker busy");
    foreach (env.log[i]) begin
      if (env.log[i].kind == EV_RSP && env.log[i].node == x.id && entry == 0) entry = env.log[i].cycle;
      if (env.log[i].kind == EV_REQ && env.log[i].node == x.id) sends.push_back(env.log[i].cycle);
      if (entry != 0 && bound == 0 && env.log[i].kind == EV_SRSP && env.log[i].code == SRSP_GRANT_ACK &&
          env.log[i].cycle > entry) begin
        frees++;
        if (frees == flood.size() + 1) bound = env.log[i].cycle + 16;
      end
    end
    foreach (sends[i])
      if (bound != 0 && sends[i] >= bound && i != sends.size() - 1)
        tb_fail($sformatf("REQ of cycle %0d Retried, later than the bound %0d after the entry in cycle %0d",
                          sends[i], bound, entry));
    $display("INFO node Retried %0d times, entry cycle %0d, bound %0d", x.retries, entry, bound);
    foreach (flood[i]) flood[i].max_outstanding = 0;
    wait_quiet();
    reg_read(HN_REG_CNT_RETRIES, retries);
    expect_count("CNT_RETRIES", retries, env.retry_seen);
  endtask

  // Every REQ tracker waits on slow memory, so the node is Retried and never takes its reservation
  task automatic test_reserve_timeout();
    hn_node flood[$];
    hn_node x = core(50);
    line_addr_t line = fresh_line();
    bit [31:0] timeouts;
    reg_write(HN_REG_RESERVE_TIMEOUT, 40);
    env.mem.read_latency = 300;
    // two flooding nodes leave room for the node in the reservation queue
    for (int i = 0; i < 2; i++) begin
      flood.push_back(core(1 + i));
      flood[i].backoff_min = 1;
      flood[i].backoff_max = 4;
      for (int k = 0; k < env.req_trackers / 2 + 2; k++) flood[i].request(2'(REQ_READ_UNIQUE), fresh_line());
    end
    while (env.retry_seen == 0 || flood[0].req_q.size() > 0 || flood[1].req_q.size() > 0) @(env.tick);
    x.resend_retry = 1'b0;
    x.request(2'(REQ_READ_UNIQUE), line);
    while (x.retries == 0) begin
      if (!x.line_busy(line)) tb_fail("the node took a tracker while every tracker waited on memory");
      @(env.tick);
    end
    wait_quiet_except(x);
    reg_read(HN_REG_CNT_RESERVE_TIMEOUTS, timeouts);
    if (timeouts == 0) tb_fail("no reservation timed out");
    $display("INFO reservation time-outs %0d", timeouts);
    env.mem.read_latency = 60;
    x.resend_retry = 1'b1;
    wait_line(x, line);
    reg_write(HN_REG_RESERVE_TIMEOUT, 1024);
  endtask

  task automatic wait_quiet_except(hn_node x);
    int unsigned start = env.cycle;
    forever begin
      bit others = 1'b1;
      foreach (env.used[i]) if (env.nodes[env.used[i]] != x && !env.nodes[env.used[i]].idle()) others = 1'b0;
      if (others && env.mem.pending() == 0) break;
      if (env.cycle - start > 50_000) tb_fail({"not quiet: ", env.summary()});
      @(env.tick);
    end
    cycles(100);
  endtask

  task automatic test_write_slots_full();
    hn_node b = core(2);
    line_addr_t lines[$];
    env.mem.write_latency = 500;
    for (int i = 0; i < 3 * env.write_slots; i++) begin
      lines.push_back(fresh_line());
      while (b.outstanding() >= 32) @(env.tick);
      b.request(2'(REQ_READ_UNIQUE), lines[i]);
    end
    foreach (lines[i]) wait_line(b, lines[i]);
    foreach (lines[i]) begin
      b.write(lines[i]);
      b.write_back(lines[i]);
    end
    wait_quiet(100_000);
    expect_count("write slots in use at the peak", env.mem.slots_peak, env.write_slots);
  endtask

  // Five sharers turn the field coarse
  task automatic test_coarse();
    hn_node sharers[$];
    hn_node r = core(41);
    line_addr_t line = fresh_line();
    node_vec_t expected;
    for (int g = 0; g < 5; g++) sharers.push_back(core(g * 8 + 1));
    make_shared(sharers, line);
    set_node_mask(2, 1'b0);
    set_node_mask(10, 1'b0);
    evict(sharers[1], line);
    log_start();
    req(r, 2'(REQ_READ_UNIQUE), line);
    expected = nodes_of_groups(5'h1F);
    expected[2] = 1'b0;
    expected[10] = 1'b0;
    expect_snooped("coarse field of five groups", line, expected, SNP_UNIQUE);
    r.drop(line);
    expect_holders("coarse field taken Unique", line, node_bit(r.id));

    // a sixth sharer adds its group
    line = fresh_line();
    sharers.push_back(core(49));
    make_shared(sharers, line);
    log_start();
    req(core(60), 2'(REQ_READ_UNIQUE), line);
    expected = nodes_of_groups(32'h5F);
    expected[2] = 1'b0;
    expected[10] = 1'b0;
    expect_snooped("coarse field of six groups", line, expected, SNP_UNIQUE);
    set_node_mask(2, 1'b1);
    set_node_mask(10, 1'b1);
  endtask

  // RESET
  task automatic test_reset_traffic();
    random_setup(4, 2, 3, env.sf_ways + 1);
    for (int round = 0; round < 3; round++) begin
      random_run(urange(800, 3000));
      env.start_reset(urange(1, 12));
      while (env.link_seen) @(env.tick);
      wait_link();
    end
    random_run(3000);
  endtask

  task automatic test_first_access();
    hn_node a = core(1);
    hn_node b = amu(2);
    line_addr_t line = fresh_line();
    hn_apb_xfer early;
    hn_apb_xfer late;
    make_unique(b, line, 1'b1);
    log_start();
    env.start_reset(3);
    while (env.rst_n) @(env.tick);
    while (!env.rst_n) @(env.tick);
    // first cycle after reset: a register read and every requester port loaded
    early = env.apb.push(1'b0, HN_REG_ID, 0);
    a.request(2'(REQ_READ_UNIQUE), line);
    b.evict(fresh_line());
    while (!env.link_seen) @(env.tick);
    late = env.apb.push(1'b0, HN_REG_STATUS, 0);
    while (!early.done || !late.done) @(env.tick);
    if (early.rdata != HN_ID_VALUE || early.slverr) tb_fail("APB read begun before the sweep ended went wrong");
    if (early.end_cycle != env.link_cycle) tb_fail("APB read begun in reset did not complete with link-up");
    if (late.rdata[1:0] != 2'b01 && late.rdata[1:0] != 2'b11) tb_fail("STATUS right after link-up");
    wait_line(a, line);
    wait_line(b, line);
    expect_grant("ReadUnique in the first cycle after the sweep", a, line, GNT_UNIQUE);
  endtask
