  // REQUEST FLIT IN A CREDIT RETURN CYCLE
  // A credit returned in cycle t can be used from t+1, so a flit that goes
  // out in t while the fabric holds none must be dropped like any flit sent
  // without a credit. The first case is the first initial credit after
  // link-up, the second a credit freed by a response while the ingress FIFO
  // is full. +CREDIT_CYCLE=0 moves every flit to a cycle without a credit
  // return, which the unit already handles, as a check of the bench.
  task automatic test_credit_return_cycle_request();
    bit on_credit = knob("CREDIT_CYCLE", 1) != 0;
    int b = bar_id(5);
    int unsigned kinds[$] = '{0, 2, 4};
    line_addr_t line;
    start();
    env.sink.resize(16);
    line = fresh_line();
    send(mk(OP_OR, SIZE_8B, addr_of(line, 0), 64'd0));
    wait_quiet();
    if (cfg.sync_en) kinds.push_back(1);
    env.stray_on_credit = on_credit;

    // first initial credit
    foreach (kinds[k]) begin
      int unsigned strays_before = env.stray_sent_cycles.size();
      int unsigned credit_cycle;
      env.reset_request = 1'b1;
      wait_cycles(4);
      env.release_request = 1'b1;
      wait_cycles(1);
      credit_cycle = env.release_cycle + (on_credit ? 4 : 3);
      env.stray_queue.push_back(stray_flit(kinds[k], line, b));
      env.stray_from  = credit_cycle;
      env.stray_until = credit_cycle;
      wait_link_up();
      wait_cycles(3);
      if (env.stray_queue.size() != 0 || env.stray_sent_cycles.size() == strays_before ||
          env.stray_sent_cycles[$] != credit_cycle ||
          env.drv.first_credit_cycle != env.release_cycle + 4)
        tb_fail($sformatf(
                "link-up round %0d: flit without a credit not sent in cycle %0d (first request credit in cycle %0d)",
                k,
                credit_cycle,
                env.drv.first_credit_cycle
                ));
      if (cfg.sync_en) bar_setup(b, 1'b1, 3);
      stray_settle($sformatf("%s in cycle %0d after rst_ni rose", stray_kinds(kinds[k], 1),
                             credit_cycle - env.release_cycle), strays_before);
      stray_after(b, 40);
      $display("INFO %s without a credit in cycle %0d, rst_ni rose in cycle %0d, dropped",
               stray_kinds(kinds[k], 1), credit_cycle, env.release_cycle);
    end

    // a credit freed by a response, with the FIFO full
    for (int round = 0; round < 2; round++) begin
      int unsigned strays_before = env.stray_sent_cycles.size();
      line_addr_t hot = fresh_line();
      send(mk(OP_OR, SIZE_8B, addr_of(hot, 0), 64'd0));
      wait_quiet();
      env.sink.set_backpressure(0, 0, 0, 0);
      for (int i = 0; i < cfg.entries + 2 * REQ_CREDITS + 24; i++)
      send((cfg.sync_en && i % 3 == 1) ? arrive(b) : random_op(hot, 60));
      need_ingress_full($sformatf("credit round %0d", round));
      for (int k = 0; k < 6; k++) begin
        int unsigned sent = env.stray_sent_cycles.size();
        int unsigned released = env.cycle;
        env.stray_queue.push_back(stray_flit(kinds[(round + k) % kinds.size()], hot, b));
        env.stray_from  = env.cycle;
        env.stray_until = env.cycle + 400;
        env.sink.used--;
        env.sink.owed++;
        while (env.stray_sent_cycles.size() == sent) begin
          @(env.tick);
          if (env.cycle > released + 400)
            tb_fail($sformatf(
                    "credit round %0d: no request credit came back while the fabric held none", round));
        end
        wait_cycles(12);
      end
      env.sink.set_backpressure(100, 0, 0, 0);
      stray_settle($sformatf("credit round %0d", round), strays_before);
      stray_after(b, 40);
    end
    env.stray_on_credit = 1'b0;
    if (on_credit) $display("INFO %0d flits sent without a credit, each in a cycle the unit returned one, none answered",
                            env.stray_sent_cycles.size());
    else $display("INFO %0d flits sent without a credit, none in a credit return cycle, none answered",
                  env.stray_sent_cycles.size());
    finish();
  endtask

  // HOME BEATS IN A CREDIT RETURN CYCLE
  // The home holds no credit on a channel from link-up until our first
  // credit on it, and again once every credit is spent. A beat sent in the
  // cycle a credit comes back is sent without one, so it must be dropped
  // with PROTOCOL set and no credit for it.
  // With +CREDIT_CYCLE=0 the beat goes out in the link-up cycle instead, one
  // cycle before the first credit.
  task automatic home_stray_at_link_up(string channel);
    int unsigned credit_cycle;
    int unsigned sent;
    line_addr_t line = fresh_line();
    env.home.stray_on_credit = knob("CREDIT_CYCLE", 1) != 0;
    env.reset_request = 1'b1;
    wait_cycles(4);
    env.release_request = 1'b1;
    wait_cycles(1);
    credit_cycle = env.release_cycle + (env.home.stray_on_credit ? 4 : 3);
    env.home.stray_from = credit_cycle;
    env.home.stray_until = credit_cycle;
    sent = env.home.stray_snp_cycles.size() + env.home.stray_gnt_cycles.size() +
        env.home.stray_rsp_cycles.size();
    case (channel)
      "SNP": env.home.stray_snp_q.push_back(line);
      "GNT": env.home.stray_gnt_q.push_back(cfg.fetch_slots - 1);
      default: env.home.stray_rsp_q.push_back(cfg.wb_ids - 1);
    endcase
    wait_link_up();
    wait_cycles(3);
    if (env.home.stray_snp_q.size() + env.home.stray_gnt_q.size() + env.home.stray_rsp_q.size() != 0 ||
        sent == env.home.stray_snp_cycles.size() + env.home.stray_gnt_cycles.size() +
        env.home.stray_rsp_cycles.size())
      tb_fail($sformatf("%s beat without a credit not sent in cycle %0d, rst_ni rose in cycle %0d",
                        channel, credit_cycle, env.release_cycle));
    env.home.stray_from = 0;
    env.home.stray_until = 0;
    wait_cycles(40);
    check_home_credits({channel, " beat without a credit at link-up"});
    expect_protocol_bit(1'b1, {channel, " beat without a credit at link-up"});
    if (channel == "SNP") begin
      amu_srsp_kind_e kind;
      snoop_and_wait(line, env.cycle + 1, SNP_ANY, kind);
    end
    $display("INFO %s beat without a credit in cycle %0d, rst_ni rose in cycle %0d, dropped", channel,
             credit_cycle, env.release_cycle);
  endtask

  task automatic check_home_credits(string what);
    if (env.home.snp_credits != int'(SNP_CREDITS) || env.home.gnt_credits != int'(cfg.gnt_credits) ||
        env.home.rsp_credits != int'(HRSP_CREDITS))
      tb_fail($sformatf(
              "%s: home holds %0d SNP, %0d GNT and %0d RSP credits, expected %0d, %0d and %0d",
              what,
              env.home.snp_credits,
              env.home.gnt_credits,
              env.home.rsp_credits,
              SNP_CREDITS,
              cfg.gnt_credits,
              HRSP_CREDITS
              ));
  endtask

  // Four Snoops spend every SNP credit. A fifth goes out when the first
  // credit comes back. In odd rounds it names a dirty held line, which must
  // stay held, so later ops to it hit without a ReadUnique.
  // The home holds no credit only in the cycle the first one comes back, so
  // +CREDIT_CYCLE=0 runs the link-up case alone.
  task automatic test_credit_return_cycle_snoop();
    int unsigned rounds = (knob("CREDIT_CYCLE", 1) != 0) ? knob("ROUNDS", 6) : 0;
    protocol_errors_sent = 1'b1;
    start();
    need_snoop_credits();
    reg_write(REG_ERR_STATUS, 32'h7F);
    for (int unsigned round = 0; round < rounds; round++) begin
      line_addr_t lines = fresh_block(SNP_CREDITS);
      line_addr_t stray_line = fresh_line();
      int unsigned t;
      int unsigned sent = env.home.stray_snp_cycles.size();
      int unsigned ru_before;
      amu_srsp_kind_e kind;
      string state_text = "free";
      if (round % 2 == 1) begin
        amu_op op = mk(OP_ADD, SIZE_8B, addr_of(stray_line, 8 * (round % 8)), 64'd5);
        state_text = "dirty, held";
        send(op);
        wait_response(op);
        wait_held(stray_line);
      end
      need_snoop_credits();
      t = env.cycle + 2;
      for (int i = 0; i < SNP_CREDITS; i++) env.home.snoop_at(lines + i, t + i, SNP_ANY);
      env.home.stray_snp_q.push_back(stray_line);
      env.home.stray_from = t + SNP_CREDITS;
      env.home.stray_until = t + 200;
      for (int i = 0; i < SNP_CREDITS; i++) wait_answer(lines + i, t);
      while (env.home.stray_snp_cycles.size() == sent) begin
        @(env.tick);
        if (env.cycle > t + 200)
          tb_fail($sformatf("round %0d: the Snoop without a credit was not sent", round));
      end
      $display("INFO round %0d: Snoops in cycles %0d to %0d, first answer in cycle %0d, Snoop of line 0x%011h (%s) without a credit in cycle %0d",
               round, t, t + SNP_CREDITS - 1, env.home.snp_answer_cycle[lines], stray_line,
               state_text, env.home.stray_snp_cycles[$]);
      wait_cycles(40);
      check_home_credits($sformatf("round %0d", round));
      expect_protocol_bit(1'b1, $sformatf("round %0d, a Snoop in a credit return cycle", round));

      // the dropped Snoop left the line as it was
      ru_before = env.home.ru_count;
      if (round % 2 == 1) begin
        amu_op op = mk(OP_OR, SIZE_8B, addr_of(stray_line, 8 * (round % 8)), 64'd0);
        send(op);
        wait_response(op);
        if (env.home.ru_count != ru_before)
          tb_fail($sformatf("round %0d: line 0x%011h fetched again after a Snoop without a credit",
                            round, stray_line));
        snoop_and_wait(stray_line, env.cycle + 1, SNP_HELD, kind);
        if (kind != SRSP_SNP_RESP_DATA)
          tb_fail($sformatf("round %0d: dirty line 0x%011h answered %s", round, stray_line,
                            srsp_name(kind)));
      end else snoop_and_wait(stray_line, env.cycle + 1, SNP_ANY, kind);
      expect_protocol_bit(1'b0, $sformatf("round %0d, the Snoop sent again on a credit", round));
    end

    home_stray_at_link_up("SNP");
    snoop_summary();
    finish();
  endtask

  // GNT credits come back only after the GrantAck, so the home keeps every
  // SRSP credit it hands out for a long time and the GrantAcks wait. Eight
  // Grants then spend every GNT credit, and a Grant with an id that has no
  // ReadUnique outstanding goes out when the first credit comes back. Sent
  // on a credit it would be dropped and its credit returned, so only the
  // credit count tells the two apart.
  task automatic test_credit_return_cycle_grant();
    int unsigned rounds = knob("ROUNDS", 3);
    protocol_errors_sent = 1'b1;
    start();
    env.sink.resize(32);
    cfg.grant_latency_min = 30;
    cfg.grant_latency_max = 30;
    reg_write(REG_ERR_STATUS, 32'h7F);
    for (int unsigned round = 0; round < rounds; round++) begin
      line_addr_t warm = fresh_block(cfg.home_srsp_entries);
      line_addr_t lines = fresh_block(cfg.gnt_credits);
      int unsigned grants;
      int unsigned sent = env.home.stray_gnt_cycles.size();
      int unsigned limit;

      // every SRSP credit held by a GrantAck for 300 cycles
      env.home.rx_srsp.hold_min = 300;
      env.home.rx_srsp.hold_max = 300;
      for (int i = 0; i < cfg.home_srsp_entries; i++)
      send(mk(OP_ADD, SIZE_8B, addr_of(warm + i, 0), 64'd1));
      wait_quiet();
      wait_cycles(4);
      env.home.rx_srsp.hold_min = 0;
      if (env.home.rx_srsp.dut_credits != 0)
        tb_fail($sformatf("round %0d: the unit still holds %0d SRSP credits", round,
                          env.home.rx_srsp.dut_credits));

      grants = env.home.grant_count;
      for (int i = 0; i < cfg.gnt_credits; i++)
      send(mk(OP_ADD, SIZE_8B, addr_of(lines + i, 8), 64'd2));
      limit = env.cycle + 200;
      while (env.home.grant_count != grants + cfg.gnt_credits) begin
        @(env.tick);
        if (env.cycle > limit) tb_fail($sformatf("round %0d: Grants not sent", round));
      end
      if (env.home.gnt_credits != 0)
        tb_fail($sformatf("round %0d: home holds %0d GNT credits after %0d Grants without GrantAck",
                          round, env.home.gnt_credits, cfg.gnt_credits));
      env.home.stray_gnt_q.push_back(cfg.fetch_slots - 1 - round);
      env.home.stray_on_credit = knob("CREDIT_CYCLE", 1) != 0;
      env.home.stray_from = env.cycle;
      env.home.stray_until = env.cycle + 1000;
      while (env.home.stray_gnt_cycles.size() == sent) begin
        @(env.tick);
        if (env.cycle > env.home.stray_until)
          tb_fail($sformatf("round %0d: the Grant without a credit was not sent", round));
      end
      $display("INFO round %0d: %0d Grants without GrantAck up to cycle %0d, Grant id %0d without a credit in cycle %0d",
               round, cfg.gnt_credits, env.home.grant_cycle[lines+cfg.gnt_credits-1],
               cfg.fetch_slots - 1 - round, env.home.stray_gnt_cycles[$]);
      wait_quiet();
      wait_home_idle();
      wait_cycles(40);
      check_home_credits($sformatf("round %0d", round));
      expect_protocol_bit(1'b1, $sformatf("round %0d, a Grant in a credit return cycle", round));
    end

    home_stray_at_link_up("GNT");
    finish();
  endtask

  // RSP credits come back at once, so the home cannot run out of them by
  // sending. It holds none only from link-up to our first RSP credit.
  task automatic test_credit_return_cycle_rsp();
    protocol_errors_sent = 1'b1;
    start();
    reg_write(REG_ERR_STATUS, 32'h7F);
    for (int round = 0; round < 3; round++) begin
      amu_traffic t = new();
      home_stray_at_link_up("RSP");
      t.ops = 300;
      t.base = fresh_block(t.pool);
      t.error_percent = 0;
      traffic(t);
      wait_quiet();
      wait_home_idle();
      expect_protocol_bit(1'b0, $sformatf("round %0d, traffic after the dropped WbAck", round));
    end
    $display("INFO %0d WriteBack and %0d Evict answered by WbAck after the dropped ones",
             env.home.writeback_count, env.home.evict_count);
    finish();
  endtask

  // HIT LATENCY BESIDE FILLS AND SNOOPS
  // A hit is held to the 6-cycle target when its line is held, no older
  // request to its line is unanswered at its arrival, and the unit holds a
  // response credit from its arrival to its answer. A late hit is let off
  // only when every cycle from its cycle 6 to its answer carried the
  // response of an older request, since only then was a response waiting
  // ahead of it. An idle cycle there, or one taken by a younger request,
  // shows that it was late on its own.
  localparam int unsigned HIT_TARGET = 6;
  bit port_watch_on;
  int unsigned port_owner[int unsigned];  // arrival of the request answered in a cycle
  amu_op case_ops[$];  // every request of the running case

  task automatic watch_rsp_port();
    while (port_watch_on) begin
      @(env.tick);
      if (env.o_fab_rsp_valid) begin
        bit [15:0] key = {env.o_fab_rsp_flit.src, env.o_fab_rsp_flit.txn};
        port_owner[env.cycle-1] = '1;
        foreach (case_ops[i])
        if (case_ops[i].have_rsp && case_ops[i].rsp_cycle == env.cycle - 1 &&
            {case_ops[i].flit.src, case_ops[i].flit.txn} == key)
          port_owner[env.cycle-1] = case_ops[i].arrival;
      end
    end
  endtask

  function string plus(int value);
    return (value < 0) ? $sformatf("%0d", value) : $sformatf("+%0d", value);
  endfunction

  task automatic start_watch();
    no_rsp_credit.delete();
    port_owner.delete();
    case_ops.delete();
    credit_watch_on = 1'b1;
    port_watch_on = 1'b1;
    fork
      watch_rsp_credits();
      watch_rsp_port();
    join_none
  endtask

  task automatic stop_watch();
    credit_watch_on = 1'b0;
    port_watch_on = 1'b0;
    wait_cycles(2);
  endtask

  function void send_watched(amu_op op, int unsigned at);
    case_ops.push_back(op);
    send(op, at);
  endfunction

  // Returns 1 when the hit is held to the target. Otherwise the note gives
  // the reason.
  function bit judge_hit(amu_op h, output int unsigned latency, output string note);
    bit ahead_only = 1'b1;
    latency = h.rsp_cycle - h.arrival;
    note = "";
    if (!h.have_rsp) begin
      note = "no response";
      return 1'b0;
    end
    foreach (case_ops[j]) begin
      if (case_ops[j] == h || line_of(case_ops[j].flit.addr) != line_of(h.flit.addr)) continue;
      if (case_ops[j].arrival < h.arrival &&
          (!case_ops[j].have_rsp || case_ops[j].rsp_cycle >= h.arrival)) begin
        note = "older request to its line unanswered";
        return 1'b0;
      end
    end
    for (int unsigned c = h.arrival; c <= h.rsp_cycle; c++)
    if (no_rsp_credit.exists(c)) begin
      note = "no response credit";
      return 1'b0;
    end
    if (latency <= HIT_TARGET) return 1'b1;
    for (int unsigned c = h.arrival + HIT_TARGET; c < h.rsp_cycle; c++)
    if (!port_owner.exists(c) || port_owner[c] >= h.arrival) ahead_only = 1'b0;
    if (ahead_only) note = "behind older responses";
    return !ahead_only;
  endfunction

  function string port_text(amu_op h);
    string s = "";
    for (int unsigned c = h.arrival; c <= h.rsp_cycle; c++)
    s = {s, (c == h.rsp_cycle) ? "H" : !port_owner.exists(c) ? "." :
         (port_owner[c] < h.arrival) ? "o" : "y"};
    return s;
  endfunction

  typedef struct {
    int unsigned held;
    int unsigned worst;
    int unsigned late;
    int unsigned let_off;
    int unsigned excluded;
  } amu_hit_tally_t;

  function void tally_hit(ref amu_hit_tally_t tally, input amu_op h, input string where);
    int unsigned latency;
    string note;
    if (!judge_hit(h, latency, note)) begin
      if (note == "behind older responses") tally.let_off++;
      else tally.excluded++;
      $display("INFO %s: %s answered after %0d cycles, not held to the target (%s), port %s",
               where, h.describe(), latency, note, port_text(h));
      return;
    end
    tally.held++;
    if (latency > tally.worst) tally.worst = latency;
    if (latency > HIT_TARGET) begin
      tally.late++;
      $display("INFO %s: %s answered after %0d cycles, target %0d, port from its arrival %s",
               where, h.describe(), latency, HIT_TARGET, port_text(h));
    end
  endfunction

  task automatic hold_lines(line_addr_t base, int unsigned n);
    for (int i = 0; i < n; i++) send(mk(OP_OR, SIZE_8B, addr_of(base + i, 0), 64'd0));
    wait_quiet();
    for (int i = 0; i < n; i++) wait_held(base + i);
  endtask

  // The hit lines stay held through the case, so no give-back of them.
  task automatic check_still_held(line_addr_t base, int unsigned n, int unsigned since, string where);
    for (int i = 0; i < n; i++) begin
      int unsigned first;
      if (env.home.state_of(base + i) != HL_HELD ||
          giveback_count(base + i, since, env.cycle + 1, WB_WRITEBACK, first) != 0 ||
          giveback_count(base + i, since, env.cycle + 1, WB_EVICT, first) != 0)
        tb_fail($sformatf("%s: hit line 0x%011h given back during the case", where, base + i));
    end
  endtask

  function void case_summary(string test, ref amu_hit_tally_t tally);
    $display("INFO %s: %0d hits held to the target, worst %0d cycles, %0d late, %0d let off behind older responses, %0d not under the target's conditions",
             test, tally.held, tally.worst, tally.late, tally.let_off, tally.excluded);
    tb_measure({test, "_worst_hit_cycles"}, $sformatf("%0d", tally.worst));
  endfunction

  // Eight held lines. One to four ADDs to a new line wait for its Grant,
  // which comes 20 cycles after the ReadUnique, and one hit is sent at an
  // offset from the Grant.
  task automatic test_hit_beside_fill();
    int shift = int'(knob("SHIFT", 0));
    int unsigned repeats = knob("REPEATS", 2);
    line_addr_t held;
    amu_hit_tally_t total = '{default: 0};
    int unsigned since;
    start();
    need_snoop_credits();
    env.sink.resize(64);
    held = fresh_block(8);
    hold_lines(held, 8);
    since = env.cycle;
    for (int unsigned count = 1; count <= 4; count++) begin
      for (int offset = -4; offset <= 8; offset++) begin
        amu_hit_tally_t tally = '{default: 0};
        string where = $sformatf("%0d ADDs to the filled line, hit at Grant%s", count, plus(offset + shift));
        for (int unsigned r = 0; r < repeats; r++) begin
          line_addr_t fill_line = fresh_line();
          int unsigned t0 = env.cycle + 2;
          int unsigned ru;
          int unsigned grant;
          amu_op hit;
          env.home.line_latency[fill_line] = 20;
          start_watch();
          for (int unsigned i = 0; i < count; i++)
          send_watched(mk(OP_ADD, SIZE_8B, addr_of(fill_line, 8 * i), 64'(i + 1)), t0 + i);
          wait_ru(fill_line, ru);
          grant = ru + 20;
          hit = hit_op(held + (count * 13 + offset + 4 + r) % 8, count * 100 + offset + 4 + r);
          send_watched(hit, grant + offset + shift);
          wait_quiet();
          stop_watch();
          if (env.home.grant_cycle[fill_line] != grant || hit.arrival != grant + offset + shift)
            tb_fail($sformatf("%s: Grant in cycle %0d, planned %0d, hit sent in cycle %0d, planned %0d",
                              where, env.home.grant_cycle[fill_line], grant, hit.arrival,
                              grant + offset + shift));
          tally_hit(tally, hit, where);
          give_back(fill_line);
        end
        $display("INFO %s: worst %0d cycles over %0d hits held to the target", where, tally.worst,
                 tally.held);
        total.held += tally.held;
        total.late += tally.late;
        total.let_off += tally.let_off;
        total.excluded += tally.excluded;
        if (tally.worst > total.worst) total.worst = tally.worst;
      end
    end
    check_still_held(held, 8, since, "hit_beside_fill");
    case_summary("hit_beside_fill", total);
    finish();
    if (total.held == 0) tb_fail("no hit met the target's conditions");
    if (total.late != 0)
      tb_fail($sformatf("%0d hits beside a fill answered after more than %0d cycles, worst %0d",
                        total.late, HIT_TARGET, total.worst));
  endtask

  // Forty held lines. Six ADDs to a new line wait for its Grant, 30 cycles
  // after the ReadUnique, and a run of twelve hits to twelve held lines
  // starts at an offset from the Grant.
  task automatic test_hit_run_beside_fill();
    int shift = int'(knob("SHIFT", 0));
    int unsigned run = 12;
    int unsigned lines = 40;
    line_addr_t held;
    amu_hit_tally_t total = '{default: 0};
    int unsigned since;
    int unsigned turn = 0;
    start();
    need_snoop_credits();
    env.sink.resize(64);
    if (cfg.lines - cfg.evict_low_water < lines + 1)
      tb_fail($sformatf("hit_run_beside_fill needs %0d lines held without eviction", lines + 1));
    held = fresh_block(lines);
    hold_lines(held, lines);
    since = env.cycle;
    for (int first = -14; first <= 3; first++) begin
      amu_hit_tally_t tally = '{default: 0};
      string where = $sformatf("run of %0d hits from Grant%s", run, plus(first + shift));
      line_addr_t fill_line = fresh_line();
      int unsigned t0 = env.cycle + 2;
      int unsigned ru;
      int unsigned grant;
      amu_op hits[$];
      string text = "";
      env.home.line_latency[fill_line] = 30;
      start_watch();
      for (int unsigned i = 0; i < 6; i++)
      send_watched(mk(OP_ADD, SIZE_8B, addr_of(fill_line, 8 * i), 64'(i + 1)), t0 + i);
      wait_ru(fill_line, ru);
      grant = ru + 30;
      for (int unsigned k = 0; k < run; k++) begin
        hits.push_back(hit_op(held + turn % lines, turn));
        turn++;
        send_watched(hits[k], grant + first + shift + k);
      end
      wait_quiet();
      stop_watch();
      if (env.home.grant_cycle[fill_line] != grant)
        tb_fail($sformatf("%s: Grant in cycle %0d, planned %0d", where,
                          env.home.grant_cycle[fill_line], grant));
      foreach (hits[k]) begin
        if (hits[k].arrival != grant + first + shift + k)
          tb_fail($sformatf("%s: hit %0d sent in cycle %0d, planned %0d", where, k,
                            hits[k].arrival, grant + first + shift + k));
        tally_hit(tally, hits[k], $sformatf("%s, hit %0d", where, k));
      end
      $display("INFO %s: latencies%s, worst %0d over %0d hits held to the target", where,
               latency_list(hits), tally.worst, tally.held);
      total.held += tally.held;
      total.late += tally.late;
      total.let_off += tally.let_off;
      total.excluded += tally.excluded;
      if (tally.worst > total.worst) total.worst = tally.worst;
      give_back(fill_line);
    end
    check_still_held(held, lines, since, "hit_run_beside_fill");
    case_summary("hit_run_beside_fill", total);
    finish();
    if (total.held == 0) tb_fail("no hit met the target's conditions");
    if (total.late != 0)
      tb_fail($sformatf("%0d hits of a run beside a fill answered after more than %0d cycles, worst %0d",
                        total.late, HIT_TARGET, total.worst));
  endtask

  // Eight held lines and a ninth, written once, that the home snoops. A hit
  // to one of the eight is sent at an offset from the Snoop.
  task automatic test_hit_beside_snoop();
    int shift = int'(knob("SHIFT", 0));
    int unsigned repeats = knob("REPEATS", 3);
    line_addr_t held;
    amu_hit_tally_t total = '{default: 0};
    int unsigned since;
    start();
    need_snoop_credits();
    env.sink.resize(64);
    held = fresh_block(8);
    hold_lines(held, 8);
    since = env.cycle;
    for (int offset = -3; offset <= 8; offset++) begin
      amu_hit_tally_t tally = '{default: 0};
      string where = $sformatf("hit at Snoop%s", plus(offset + shift));
      for (int unsigned r = 0; r < repeats; r++) begin
        line_addr_t victim = fresh_line();
        amu_op warm = mk(OP_ADD, SIZE_8B, addr_of(victim, 8 * (r % 8)), 64'd7);
        amu_op hit;
        int unsigned s;
        send(warm);
        wait_response(warm);
        wait_held(victim);
        s = env.cycle + 8;
        start_watch();
        env.home.snoop_at(victim, s, SNP_HELD);
        hit = hit_op(held + (offset + 3 + r) % 8, offset * 10 + r);
        send_watched(hit, s + offset + shift);
        wait_quiet();
        wait_answer(victim, s);
        stop_watch();
        if (env.home.snp_sent_cycle[victim] != s || hit.arrival != s + offset + shift)
          tb_fail($sformatf("%s: Snoop in cycle %0d, planned %0d, hit sent in cycle %0d, planned %0d",
                            where, env.home.snp_sent_cycle[victim], s, hit.arrival,
                            s + offset + shift));
        tally_hit(tally, hit, where);
      end
      $display("INFO %s: worst %0d cycles over %0d hits held to the target", where, tally.worst,
               tally.held);
      total.held += tally.held;
      total.late += tally.late;
      total.let_off += tally.let_off;
      total.excluded += tally.excluded;
      if (tally.worst > total.worst) total.worst = tally.worst;
    end
    check_still_held(held, 8, since, "hit_beside_snoop");
    snoop_summary();
    case_summary("hit_beside_snoop", total);
    finish();
    if (total.held == 0) tb_fail("no hit met the target's conditions");
    if (total.late != 0)
      tb_fail($sformatf("%0d hits beside a snoop answered after more than %0d cycles, worst %0d",
                        total.late, HIT_TARGET, total.worst));
  endtask

  // HIT LATENCY BESIDE A SNOOP AND TABLE OPS
  // Eight hit lines and the line the home snoops are held, each by an
  // answered ADD. Twelve ops to one line issue from the request table while
  // the Snoop is placed, and a hit, or two on consecutive cycles to two hit
  // lines, is sent at an offset from the Snoop. Every Grant comes 20 cycles
  // after its ReadUnique, and the unit holds 127 response credits.
  //
  // With FP built the table ops are FP32 FADDs to one lane, sent one per
  // cycle from t0 and issued one per 3 cycles, and the Snoop goes out in
  // one of the cycles t0+15 to t0+26. Without FP they are ADDs chained on a
  // line being fetched, which issue after its Grant. Their Snoop is placed in
  // every cycle from the first one the home may send it in to the last issue
  // of the chain, as timed on a chain alone.
  localparam int unsigned TABLE_OPS = 12;
  localparam int unsigned SNOOP_SLOTS = 12;
  localparam int unsigned TABLE_GRANT_LATENCY = 20;
  localparam int unsigned FADD_SNOOP_FIRST = 15;  // first Snoop cycle, from the first FADD
  localparam int unsigned FADD_LANE_BYTE = 4;
  localparam int unsigned RSP_CREDITS_HELD = 127;
  localparam int FIRST_HIT_OFFSET = -3;
  localparam int LAST_HIT_OFFSET = 8;

  typedef struct {
    int unsigned head;  // fill head issue
    int unsigned last;  // last op issue
    int unsigned ack;   // GrantAck
  } amu_chain_timing_t;  // cycles from the Grant

  task automatic hold_by_add(line_addr_t base, int unsigned n);
    for (int i = 0; i < n; i++) send(mk(OP_ADD, SIZE_8B, addr_of(base + i, 0), 64'(i + 1)));
    wait_quiet();
    for (int i = 0; i < n; i++) wait_held(base + i);
  endtask

  task automatic wait_rsp_credits_held(string where, int unsigned timeout = 200);
    int unsigned limit = env.cycle + timeout;
    while (env.sink.dut_credits != int'(RSP_CREDITS_HELD)) begin
      @(env.tick);
      if (env.cycle > limit)
        tb_fail($sformatf("%s: the unit holds %0d response credits, expected %0d", where,
                          env.sink.dut_credits, RSP_CREDITS_HELD));
    end
  endtask

  task automatic wait_grant_ack(line_addr_t line, int unsigned since, output int unsigned grant,
                                output int unsigned ack);
    int unsigned limit = env.cycle + 2000;
    while (!env.home.ack_cycle.exists(line) || env.home.ack_cycle[line] < since ||
           env.home.grant_cycle[line] < since) begin
      @(env.tick);
      if (env.cycle > limit)
        tb_fail($sformatf("no Grant and GrantAck for line 0x%011h after cycle %0d", line, since));
    end
    grant = env.home.grant_cycle[line];
    ack = env.home.ack_cycle[line];
  endtask

  function amu_op table_op(line_addr_t line, bit fp, int unsigned i);
    if (fp) return fadd_at(addr_of(line, FADD_LANE_BYTE), 1'b0);
    return mk(OP_ADD, SIZE_8B, addr_of(line, 8 * (i % WORDS_PER_LINE)), 64'(i + 1));
  endfunction

  function string issue_list(amu_op ops[$], int unsigned from);
    string s = "";
    foreach (ops[i]) s = {s, " ", plus(int'(issue_cycle(ops[i])) - int'(from))};
    return s;
  endfunction

  // A chain of ADDs on a line being fetched, alone, to place the Snoops.
  task automatic calibrate_chain(output amu_chain_timing_t timing);
    line_addr_t line = fresh_line();
    amu_op ops[$];
    int unsigned t0 = env.cycle + 2;
    int unsigned grant;
    int unsigned ack;
    for (int unsigned i = 0; i < TABLE_OPS; i++) begin
      ops.push_back(table_op(line, 1'b0, i));
      send(ops[i], t0 + i);
    end
    wait_grant_ack(line, t0, grant, ack);
    wait_quiet();
    timing.head = issue_cycle(ops[0]) - grant;
    timing.last = issue_cycle(ops[TABLE_OPS-1]) - grant;
    timing.ack = ack - grant;
    $display("INFO chain of %0d ADDs on a fetched line: GrantAck at Grant+%0d, issues from the Grant:%s",
             TABLE_OPS, timing.ack, issue_list(ops, grant));
    give_back(line);
  endtask

  // SNOOP AND TABLE OP SITUATIONS
  // A sweep runs one or more situations. Each places the Snoop in every cycle
  // of its range and a run of hits at every offset from it. Side-path ops go
  // on the cycles just ahead of the first hit. With the sync engine built
  // they are WAIT_BARRIERs that park, and without it decode errors, which
  // take the same path.
  localparam int CHAIN_LEAD = -1;  // lead taken from the chain alone
  localparam int SIDE_BARRIER_ID = 3;
  localparam bit [15:0] SIDE_GENERATION = 16'h1234;

  typedef struct {
    string name;
    bit own_line;  // the Snoop names the chain line
    bit int_chain;  // ADDs chained on a fetched line, also with FP built
    bit wide_hits;  // 8-byte integer hits only
    int unsigned side_ops;
    int unsigned run_min;
    int unsigned run_max;
    int first_lead;  // Snoop cycle from the Grant or the first FADD
    int last_lead;
    int unsigned stride;  // one placement in this many is run
  } amu_snoop_plan_t;

  function amu_op side_op(line_addr_t line, int unsigned k);
    if (!cfg.sync_en && !cfg.fp_en) return fadd_at(addr_of(line, 4 * (k % 16)), 1'b0);
    return wait_bar(bar_id(SIDE_BARRIER_ID), SIDE_GENERATION);
  endfunction

  function string side_text();
    return cfg.sync_en ? "parked waits" : cfg.fp_en ? "WAIT_BARRIER errors" : "FADD errors";
  endfunction

  function string sweep_where(amu_snoop_plan_t plan, string origin, int unsigned lead,
                              int unsigned run, int offset);
    string text = (plan.name == "") ? "" : {plan.name, ", "};
    string hits = (run == 1) ? "hit" : (plan.run_min != plan.run_max) ?
        $sformatf("run of %0d hits", run) : "hits";
    text = {text, $sformatf("Snoop at %s+%0d, %s at Snoop%s", origin, lead, hits, plus(offset))};
    if (plan.side_ops != 0)
      text = {text, $sformatf(" behind %0d %s", plan.side_ops, side_text())};
    return text;
  endfunction

  // Hits of one run length are tallied by hit and offset, and those of a
  // range of lengths by length and first offset.
  function string sweep_label(amu_snoop_plan_t plan, int unsigned run, int unsigned k, int offset);
    string prefix = (plan.name == "") ? "" : {plan.name, ", "};
    if (plan.run_min == plan.run_max)
      return $sformatf("%shit %0d at Snoop%s", prefix, k, plus(offset + int'(k)));
    if (run == 1) return $sformatf("%shit at Snoop%s", prefix, plus(offset));
    return $sformatf("%srun of %0d from Snoop%s", prefix, run, plus(offset));
  endfunction

  task automatic hit_snoop_sweep(string test, amu_snoop_plan_t plans[$]);
    int shift = int'(knob("SHIFT", 0));
    bit [31:0] feature;
    bit err;
    bit fp;
    bit need_chain = 1'b0;
    bit need_fadd_line = 1'b0;
    bit need_side = 1'b0;
    line_addr_t hit_lines;
    line_addr_t fadd_line;
    line_addr_t side_line;
    amu_chain_timing_t chain = '{default: 0};
    amu_hit_tally_t total = '{default: 0};
    int unsigned worst_at[string];
    int unsigned late_at[string];
    int unsigned count_at[string];
    string late_list[$];
    string first_late = "";
    int unsigned first_late_cycles = 0;
    int unsigned since;
    int unsigned turn = 0;
    start();
    need_snoop_credits();
    env.sink.resize(RSP_CREDITS_HELD);
    cfg.grant_latency_min = TABLE_GRANT_LATENCY;
    cfg.grant_latency_max = TABLE_GRANT_LATENCY;
    apb_read(REG_FEATURE, feature, err);
    if (err || feature[0] != cfg.fp_en)
      tb_fail($sformatf("FEATURE reads 0x%08h (PSLVERR %0d) on a build with FP_EN %0d", feature, err,
                        cfg.fp_en));
    fp = feature[0];
    foreach (plans[p]) begin
      if (!fp || plans[p].int_chain) need_chain = 1'b1;
      else if (!plans[p].own_line) need_fadd_line = 1'b1;
      if (plans[p].side_ops != 0) need_side = 1'b1;
    end

    // lines, chain timing and the side barrier
    hit_lines = fresh_block(8);
    hold_by_add(hit_lines, 8);
    if (need_fadd_line) begin
      fadd_line = fresh_line();
      hold_by_add(fadd_line, 1);
    end
    if (need_chain) calibrate_chain(chain);
    if (need_side) begin
      side_line = fresh_line();
      if (cfg.sync_en) begin
        bar_setup(bar_id(SIDE_BARRIER_ID), 1'b1, 256);
        bar_set_gen(bar_id(SIDE_BARRIER_ID), SIDE_GENERATION);
      end
    end
    since = env.cycle;

    foreach (plans[p]) begin
      amu_snoop_plan_t plan = plans[p];
      bit fadd = fp && !plan.int_chain;
      string origin = fadd ? "first FADD" : "Grant";
      int first_lead;
      int last_lead;
      if (fadd) begin
        first_lead = FADD_SNOOP_FIRST;
        last_lead = FADD_SNOOP_FIRST + SNOOP_SLOTS - 1;
      end else begin
        first_lead = plan.own_line ? chain.ack + 1 : chain.head;
        last_lead = chain.last;
      end
      if (plan.first_lead != CHAIN_LEAD) first_lead = plan.first_lead;
      if (plan.last_lead != CHAIN_LEAD) last_lead = plan.last_lead;
      if (last_lead < first_lead)
        tb_fail($sformatf("%s: the last Snoop cycle %s+%0d comes before the first, %s+%0d", test,
                          origin, last_lead, origin, first_lead));
      if (plan.own_line && !fadd && first_lead <= int'(chain.ack))
        tb_fail($sformatf("%s: a Snoop of the chain line at Grant+%0d would come before its GrantAck at Grant+%0d",
                          test, first_lead, chain.ack));

      if (plan.stride == 0) tb_fail($sformatf("%s: placement stride of 0", test));

      for (int lead = first_lead; lead <= last_lead; lead++) begin
        bit shown = 1'b0;
        for (int unsigned run = plan.run_min; run <= plan.run_max; run++)
        for (int offset = FIRST_HIT_OFFSET; offset <= LAST_HIT_OFFSET; offset++) begin
          string where = sweep_where(plan, origin, lead, run, offset + shift);
          line_addr_t victim = fresh_line();
          line_addr_t table_line;
          amu_op ops[$];
          amu_op side[$];
          amu_op hits[$];
          int unsigned t0;
          int unsigned s;
          int unsigned first;
          int unsigned ru = 0;
          int unsigned grant = 0;
          int unsigned ack = 0;

          // The stride steps along both the Snoop cycle and the offset, so
          // every run length meets every offset and every Snoop cycle.
          if ((lead - first_lead + offset - FIRST_HIT_OFFSET + int'(run)) % int'(plan.stride) != 0)
            continue;

          // line states
          if (fadd || !plan.own_line) hold_by_add(victim, 1);
          table_line = plan.own_line ? victim : fadd ? fadd_line : fresh_line();
          need_snoop_credits();
          wait_rsp_credits_held(where);

          // table ops, Snoop, side ops and hits
          t0 = env.cycle + 2;
          start_watch();
          for (int unsigned i = 0; i < TABLE_OPS; i++) begin
            ops.push_back(table_op(table_line, fadd, i));
            send_watched(ops[i], t0 + i);
          end
          if (fadd) s = t0 + lead;
          else begin
            wait_ru(table_line, ru);
            s = ru + TABLE_GRANT_LATENCY + lead;
          end
          env.home.snoop_at(victim, s, SNP_HELD);
          first = s + offset + shift;
          for (int unsigned j = 0; j < plan.side_ops; j++) begin
            side.push_back(side_op(side_line, turn + j));
            send_watched(side[j], first - plan.side_ops + j);
          end
          for (int unsigned k = 0; k < run; k++) begin
            // hit_op makes a 4-byte op when its index is 2 mod 3
            int unsigned index = plan.wide_hits ? 3 * (turn + k) : turn + k;
            hits.push_back(hit_op(hit_lines + (turn + k) % 8, index));
            send_watched(hits[k], first + k);
          end
          turn += run;
          if (!fadd) wait_grant_ack(table_line, t0, grant, ack);

          // Parked waits are woken by a BAR_GEN write of the same generation
          // once everything else is answered, so the park quota never fills.
          if (cfg.sync_en && plan.side_ops != 0) begin
            foreach (ops[i]) wait_response(ops[i]);
            foreach (hits[k]) wait_response(hits[k]);
            foreach (side[j])
            if (side[j].have_rsp)
              tb_fail($sformatf("%s: %s answered in cycle %0d, planned to stay parked", where,
                                side[j].describe(), side[j].rsp_cycle));
            bar_set_gen(bar_id(SIDE_BARRIER_ID), SIDE_GENERATION);
          end
          wait_quiet();
          wait_answer(victim, s);
          stop_watch();

          // planned cycles
          foreach (ops[i])
          if (ops[i].arrival != t0 + i)
            tb_fail($sformatf("%s: table op %0d sent in cycle %0d, planned %0d", where, i,
                              ops[i].arrival, t0 + i));
          if (env.home.snp_sent_cycle[victim] != s)
            tb_fail($sformatf("%s: Snoop in cycle %0d, planned %0d", where,
                              env.home.snp_sent_cycle[victim], s));
          foreach (side[j])
          if (side[j].arrival != first - plan.side_ops + j)
            tb_fail($sformatf("%s: side op %0d sent in cycle %0d, planned %0d", where, j,
                              side[j].arrival, first - plan.side_ops + j));
          foreach (hits[k])
          if (hits[k].arrival != first + k)
            tb_fail($sformatf("%s: hit %0d sent in cycle %0d, planned %0d", where, k, hits[k].arrival,
                              first + k));
          if (!fadd && (grant != ru + TABLE_GRANT_LATENCY || ack != grant + chain.ack))
            tb_fail($sformatf("%s: Grant in cycle %0d and GrantAck in cycle %0d, planned %0d and %0d",
                              where, grant, ack, ru + TABLE_GRANT_LATENCY,
                              ru + TABLE_GRANT_LATENCY + chain.ack));
          if (!shown)
            $display("INFO %s: table ops issued at cycles from the Snoop:%s", where,
                     issue_list(ops, s));
          shown = 1'b1;

          // latency
          foreach (hits[k]) begin
            int unsigned late_before = total.late;
            string hit_where = (run > 1) ? $sformatf("%s, hit %0d", where, k) : where;
            string label = sweep_label(plan, run, k, offset + shift);
            int unsigned latency = hits[k].rsp_cycle - hits[k].arrival;
            tally_hit(total, hits[k], hit_where);
            if (!count_at.exists(label)) begin
              worst_at[label] = 0;
              late_at[label] = 0;
              count_at[label] = 0;
            end
            count_at[label]++;
            if (latency > worst_at[label]) worst_at[label] = latency;
            if (total.late != late_before) begin
              late_at[label]++;
              late_list.push_back($sformatf("%s: %0d cycles", hit_where, latency));
              if (first_late == "") begin
                first_late = hit_where;
                first_late_cycles = latency;
              end
            end
          end

          // The chain line, and a victim fetched again by its waiting ops,
          // go back so every run starts alike.
          if (!plan.own_line && !fadd) give_back(table_line);
          if (env.home.state_of(victim) == HL_HELD) give_back(victim);
        end
      end
    end

    check_still_held(hit_lines, 8, since, test);
    if (need_fadd_line) check_still_held(fadd_line, 1, since, test);
    foreach (plans[p])
    for (int unsigned run = plans[p].run_min; run <= plans[p].run_max; run++)
    for (int unsigned k = 0; k < ((plans[p].run_min == plans[p].run_max) ? run : 1); k++)
    for (int offset = FIRST_HIT_OFFSET; offset <= LAST_HIT_OFFSET; offset++) begin
      string label = sweep_label(plans[p], run, k, offset + shift);
      if (count_at.exists(label))
        $display("INFO %s: %s, worst %0d cycles, %0d of %0d late", test, label, worst_at[label],
                 late_at[label], count_at[label]);
    end
    foreach (late_list[i]) $display("INFO late hit: %s", late_list[i]);
    snoop_summary();
    if (need_side && cfg.sync_en) sync_summary();
    case_summary(test, total);
    finish();
    if (total.held == 0) tb_fail("no hit met the target's conditions");
    if (total.late != 0)
      tb_fail($sformatf("%0d of %0d hits held to the target answered late, worst %0d cycles; first: %s, expected <= %0d cycles, seen %0d",
                        total.late, total.held, total.worst, first_late, HIT_TARGET,
                        first_late_cycles));
  endtask

  task automatic hit_snoop_table(string test, bit own_line, int unsigned hits_per_run);
    amu_snoop_plan_t plan = '{
        name: "",
        own_line: own_line,
        int_chain: 1'b0,
        wide_hits: 1'b0,
        side_ops: 0,
        run_min: hits_per_run,
        run_max: hits_per_run,
        first_lead: CHAIN_LEAD,
        last_lead: CHAIN_LEAD,
        stride: 1
    };
    hit_snoop_sweep(test, '{plan});
  endtask

  // Case of a Snoop of one held line while another line's ops issue.
  task automatic test_hit_beside_snoop_table();
    hit_snoop_table("hit_beside_snoop_table", 1'b0, 1);
  endtask

  // The Snoop names the line whose ops issue, so it carries its oldest
  // waiting op and releases the line.
  task automatic test_hit_beside_snooped_table();
    hit_snoop_table("hit_beside_snooped_table", 1'b1, 1);
  endtask

  task automatic test_hit_pair_beside_snoop();
    hit_snoop_table("hit_pair_beside_snoop", 1'b1, 2);
  endtask

  // HITS BESIDE A SNOOP WHILE AN INTEGER CHAIN ISSUES
  // Every build chains twelve ADDs on a line being fetched, so its ops take
  // the read port one per cycle after the Grant. The hits are 8-byte integer
  // ops. The Snoop of a held line is placed in every cycle from the Grant to
  // Grant+25, and a Snoop of the chain line from the cycle after its
  // GrantAck.
  //
  // Runs of 2 to 7 hits place the Snoop only while the chain issues, from
  // its fill head (or the cycle after the GrantAck) to its last op, and run
  // one placement in three to keep the test under a minute.
  // +PLACEMENT_STRIDE=1 runs them all.
  localparam int LAST_CHAIN_LEAD = 25;
  localparam int unsigned RUN_STRIDE = 3;

  function amu_snoop_plan_t chain_plan(string name, bit own_line, int unsigned side_ops,
                                       int unsigned run_min, int unsigned run_max,
                                       bit chain_window = 1'b0, int unsigned stride = 1);
    int first_lead = (own_line || chain_window) ? CHAIN_LEAD : 0;
    int last_lead = chain_window ? CHAIN_LEAD : LAST_CHAIN_LEAD;
    return '{
        name: name,
        own_line: own_line,
        int_chain: 1'b1,
        wide_hits: 1'b1,
        side_ops: side_ops,
        run_min: run_min,
        run_max: run_max,
        first_lead: int'(knob("FIRST_LEAD", first_lead)),
        last_lead: int'(knob("LAST_LEAD", last_lead)),
        stride: knob("PLACEMENT_STRIDE", stride)
    };
  endfunction

  // A dirty held line is snooped, and single hits and pairs go to other
  // held lines.
  task automatic test_hit_beside_snoop_hold();
    hit_snoop_sweep("hit_beside_snoop_hold", '{chain_plan("", 1'b0, 0, 1, 2)});
  endtask

  // The chain line itself is snooped once its GrantAck is sent.
  task automatic test_hit_pair_beside_snooped();
    hit_snoop_sweep("hit_pair_beside_snooped", '{chain_plan("", 1'b1, 0, 2, 2)});
  endtask

  // Two side-path ops reach the port in the two cycles before the hit.
  task automatic test_hit_behind_side_ops();
    hit_snoop_sweep("hit_behind_side_ops", '{chain_plan("", 1'b0, 2, 1, 1)});
  endtask

  task automatic test_hit_run_beside_snoop();
    hit_snoop_sweep("hit_run_beside_snoop", '{
                    chain_plan("held line snooped", 1'b0, 0, 2, 7, 1'b1, RUN_STRIDE),
                    chain_plan("chain line snooped", 1'b1, 0, 2, 7, 1'b1, RUN_STRIDE),
                    chain_plan("behind side ops", 1'b0, 2, 2, 7, 1'b1, RUN_STRIDE)
                    });
  endtask

  // SNOOP TRACKERS BESIDE HIT RUNS
  // Each run on the request port holds a set number of fast-path requests on
  // consecutive cycles, mostly hits to held lines. A victim's request, a
  // barrier arrival or a write of a held line takes the place of a hit.
  // Right after them come the requests that go to the table, an ADD to each
  // chain line with fewer than four ADDs in flight and up to four refetches
  // of snooped lines. The free cycles follow, so the response port has spare
  // cycles in every period.
  //
  // Refetches stop while twelve are in flight or the fabric holds fewer than
  // half its request credits. The fills of the refetches compete with the
  // snoops for the cycles the runs leave, and more of them fill the request
  // table in runs of 7, which stalls the port and breaks the runs.
  //
  // The home spends each SNP credit as soon as it holds it, on a Snoop of a
  // held dirty line from a pool, either an idle line or one with a request
  // sent 2 or more cycles ahead, which the answer must carry if it is still
  // unanswered. A snooped line is fetched again by an ADD and then returns
  // to the pool.
  localparam int unsigned TRACKER_HIT_LINES = 8;
  localparam int unsigned TRACKER_VICTIMS = 128;
  localparam int unsigned REFETCHES_PER_RUN = 4;
  localparam int unsigned REFETCHES_OPEN = 12;
  localparam int unsigned TRACKER_CHAINS = 2;
  localparam int unsigned CHAIN_DEPTH = 4;
  localparam int unsigned TABLE_OP_LIMIT = 400;
  localparam int unsigned PLACE_AHEAD = 2;  // port cycles placed ahead of the driver
  localparam int unsigned ARRIVAL_SPACING = 24;
  localparam int TRACKER_BARRIER = 7;
  localparam int unsigned TRACKER_MIN_SNOOPS = 100;

  typedef enum int {
    VICTIM_READY,
    VICTIM_ARMED,
    VICTIM_SNOOPED,
    VICTIM_ANSWERED,
    VICTIM_REFETCH
  } amu_victim_e;

  typedef enum int {
    SLOT_FAST,
    SLOT_CHAIN,
    SLOT_REFETCH,
    SLOT_FREE
  } amu_slot_e;

  typedef struct {
    string name;
    int unsigned run_min;
    int unsigned run_max;
    int unsigned gap_min;
    int unsigned gap_max;
    int unsigned cycles;
  } amu_tracker_phase_t;

  typedef struct {
    int unsigned cycles;
    int unsigned snoops;
    int unsigned waiting_snoops;  // sent behind requests to their line
    int unsigned carried;  // answers that had to carry a request
    int unsigned carried_worst;
    int unsigned snoop_worst;
    int unsigned table_ops;
    int unsigned table_worst;
    int unsigned table_late;
    longint unsigned open_sum;  // Snoops open, summed over the cycles
    longint unsigned unspent_sum;  // SNP credits the home holds and has not planned
    int unsigned slips;  // requests valid on the port after their placed cycle
    int unsigned runs;
    int unsigned fast_sent;
    int unsigned hits_sent;
  } amu_tracker_figures_t;

  line_addr_t victim_line[$];
  amu_victim_e victim_state[$];
  int unsigned victim_snoop[$];  // planned Snoop cycle
  amu_op victim_ops[int][$];  // requests sent ahead of the Snoop
  amu_op victim_refetch[int];
  int unsigned victim_turn;
  int armed;  // victim with requests sent ahead of its Snoop
  int unsigned armed_slot;  // port cycle of its last request
  int unsigned armed_again;
  amu_slot_e slot_kind[int unsigned];
  int slot_chain[int unsigned];
  int unsigned slot_end;
  amu_op slot_op[int unsigned];  // victims' requests placed ahead of time
  bit snoop_taken[int unsigned];
  amu_op chain_open[TRACKER_CHAINS][$];
  int unsigned chain_planned[TRACKER_CHAINS];
  bit chain_restart[TRACKER_CHAINS];  // drained, so the next ADD takes a fast-path slot
  int unsigned refetch_planned;
  string table_first_late;

  function int unsigned chain_unanswered(int chain);
    for (int k = int'(chain_open[chain].size()) - 1; k >= 0; k--)
    if (chain_open[chain][k].have_rsp) chain_open[chain].delete(k);
    return chain_open[chain].size();
  endfunction

  function int unsigned refetch_waiting();
    int unsigned n = 0;
    foreach (victim_line[i])
    if (victim_state[i] == VICTIM_ANSWERED && env.home.state_of(victim_line[i]) == HL_FREE) n++;
    return n;
  endfunction

  function int unsigned refetch_open();
    int unsigned n = 0;
    foreach (victim_line[i])
    if (victim_state[i] == VICTIM_REFETCH && !victim_refetch[i].have_rsp) n++;
    return n;
  endfunction

  // The table slots of a run are set when the run is laid out, at most a run
  // or two ahead.
  function void extend_slots(amu_tracker_phase_t phase, int unsigned upto,
                             ref amu_tracker_figures_t figures);
    while (slot_end < upto) begin
      int unsigned run = urange(phase.run_min, phase.run_max);
      int unsigned gap = urange(phase.gap_min, phase.gap_max);
      for (int unsigned k = 0; k < run; k++) slot_kind[slot_end+k] = SLOT_FAST;
      slot_end += run;
      for (int j = 0; j < int'(TRACKER_CHAINS); j++) begin
        if (chain_restart[j] || chain_unanswered(j) + chain_planned[j] >= CHAIN_DEPTH) continue;
        slot_kind[slot_end] = SLOT_CHAIN;
        slot_chain[slot_end] = j;
        chain_planned[j]++;
        slot_end++;
      end
      for (int unsigned k = 0; k < REFETCHES_PER_RUN && refetch_waiting() > refetch_planned &&
           refetch_open() + refetch_planned < REFETCHES_OPEN &&
           env.drv.credits >= int'(REQ_CREDITS / 2); k++) begin
        slot_kind[slot_end] = SLOT_REFETCH;
        refetch_planned++;
        slot_end++;
      end
      for (int unsigned k = 0; k < gap; k++) slot_kind[slot_end+k] = SLOT_FREE;
      slot_end += gap;
      figures.runs++;
    end
  endfunction

  function int unsigned open_fast_slot(amu_tracker_phase_t phase, int unsigned from,
                                       ref amu_tracker_figures_t figures);
    int unsigned c = from;
    extend_slots(phase, c + 1, figures);
    while (slot_kind[c] != SLOT_FAST || slot_op.exists(c)) begin
      c++;
      extend_slots(phase, c + 1, figures);
    end
    return c;
  endfunction

  function bit victim_ops_answered(int i);
    if (!victim_ops.exists(i)) return 1'b1;
    for (int k = 0; k < victim_ops[i].size(); k++) if (!victim_ops[i][k].have_rsp) return 1'b0;
    return 1'b1;
  endfunction

  function bit victim_idle(int i);
    line_addr_t line = victim_line[i];
    if (env.home.state_of(line) != HL_HELD || !env.home.acked(line) ||
        env.home.snp_out.exists(line))
      return 1'b0;
    if (env.model.lines.exists(line) && env.model.lines[line].pending.size() != 0) return 1'b0;
    return victim_ops_answered(i);
  endfunction

  function int ready_victim();
    for (int unsigned k = 0; k < victim_line.size(); k++) begin
      int i = int'((victim_turn + k) % victim_line.size());
      if (victim_state[i] == VICTIM_READY && victim_idle(i)) begin
        victim_turn = i + 1;
        return i;
      end
    end
    return -1;
  endfunction

  function void arm_request(amu_tracker_phase_t phase, int unsigned c,
                            ref amu_tracker_figures_t figures);
    amu_op op = hit_op(victim_line[armed], $urandom_range(23));
    armed_slot = open_fast_slot(phase, c, figures);
    slot_op[armed_slot] = op;
    victim_ops[armed].push_back(op);
  endfunction

  // One line at a time is armed with a request in the next fast-path slot,
  // or two in a quarter of the cases. The first credit free 2 or more cycles
  // after the last of them snoops it. Every other credit snoops an idle line
  // at once. An armed line whose requests were all answered before a credit
  // came is armed again, twice at most.
  function void feed_snoops(amu_tracker_phase_t phase, int unsigned c,
                            ref amu_tracker_figures_t figures);
    int free;
    if (armed < 0) begin
      armed = ready_victim();
      if (armed >= 0) begin
        if (victim_ops.exists(armed)) victim_ops.delete(armed);
        victim_state[armed] = VICTIM_ARMED;
        armed_again = 0;
        arm_request(phase, c, figures);
        if (chance(25)) arm_request(phase, armed_slot + 1, figures);
      end
    end else if (armed_again < 2 && armed_slot < c && victim_ops_answered(armed)) begin
      armed_again++;
      arm_request(phase, c, figures);
    end

    free = env.home.snp_credits - int'(env.home.snp_plan.size());
    while (free > 0) begin
      int unsigned s = env.cycle;
      int i;
      while (snoop_taken.exists(s)) s++;
      if (armed >= 0 && armed_slot + 2 <= s) begin
        i = armed;
        armed = -1;
        figures.waiting_snoops++;
      end else begin
        i = ready_victim();
        if (i < 0) return;
        if (victim_ops.exists(i)) victim_ops.delete(i);
      end
      snoop_taken[s] = 1'b1;
      env.home.snoop_at(victim_line[i], s, SNP_HELD);
      victim_snoop[i] = s;
      victim_state[i] = VICTIM_SNOOPED;
      figures.snoops++;
      free--;
    end
  endfunction

  // A request that arrived 2 or more cycles before the Snoop and was not
  // answered by then had to be performed before the answer. Only the oldest
  // one counts.
  function void record_snoop(int i, ref amu_tracker_figures_t figures);
    line_addr_t line = victim_line[i];
    int unsigned sent = env.home.snp_sent_cycle[line];
    int unsigned answer = env.home.snp_answer_cycle[line];
    int unsigned latency = answer - sent - env.home.snp_answer_waited[line];
    if (env.home.snp_answer[line] != SRSP_SNP_RESP_DATA)
      tb_fail($sformatf("Snoop of dirty held line 0x%011h in cycle %0d answered SnpResp in %0d",
                        line, sent, answer));
    if (latency > figures.snoop_worst) figures.snoop_worst = latency;
    if (!victim_ops.exists(i)) return;
    foreach (victim_ops[i][k]) begin
      amu_op op = victim_ops[i][k];
      if (op.arrival + 2 <= sent && op.rsp_cycle > sent) begin
        figures.carried++;
        if (op.rsp_cycle - op.arrival > figures.carried_worst)
          figures.carried_worst = op.rsp_cycle - op.arrival;
        break;
      end
    end
  endfunction

  function void update_victims(ref amu_tracker_figures_t figures);
    foreach (victim_line[i]) begin
      line_addr_t line = victim_line[i];
      if (victim_state[i] == VICTIM_SNOOPED && env.home.snp_answer_cycle.exists(line) &&
          env.home.snp_answer_cycle[line] >= victim_snoop[i] && victim_ops_answered(i)) begin
        record_snoop(i, figures);
        victim_state[i] = VICTIM_ANSWERED;
      end else if (victim_state[i] == VICTIM_REFETCH && victim_refetch[i].have_rsp &&
                   victim_idle(i))
        victim_state[i] = VICTIM_READY;
    end
  endfunction

  function amu_op refetch_add(int i);
    amu_op op = mk(OP_ADD, SIZE_8B, addr_of(victim_line[i], 8 * $urandom_range(7)), rand64());
    victim_refetch[i] = op;
    victim_state[i] = VICTIM_REFETCH;
    return op;
  endfunction

  // A line not held and with nothing in flight can only miss. One fetched
  // again by a late request is written on the fast path instead.
  function int answered_victim(bit held);
    foreach (victim_line[i]) begin
      if (victim_state[i] != VICTIM_ANSWERED) continue;
      if (held ? victim_idle(i) : env.home.state_of(victim_line[i]) == HL_FREE) return i;
    end
    return -1;
  endfunction

  task automatic tracker_phase(amu_tracker_phase_t phase, line_addr_t hit_lines,
                               line_addr_t chain_line[$], ref amu_tracker_figures_t figures,
                               ref amu_hit_tally_t tally, ref string first_late,
                               ref int unsigned first_late_cycles);
    amu_op hits[$];
    amu_op chain_ops[$];
    int unsigned first;
    int unsigned last;
    int unsigned next_arrival;
    int unsigned hit_turn = 0;

    wait_rsp_credits_held(phase.name);
    slot_kind.delete();
    slot_chain.delete();
    slot_op.delete();
    snoop_taken.delete();
    foreach (chain_open[j]) begin
      chain_open[j].delete();
      chain_planned[j] = 0;
      chain_restart[j] = 1'b0;
    end
    refetch_planned = 0;
    armed = -1;
    first = env.cycle + PLACE_AHEAD;
    last = first + phase.cycles;
    slot_end = first;
    next_arrival = first;
    start_watch();

    // placed stimulus, one port cycle per clock
    while (env.cycle + PLACE_AHEAD < last) begin
      int unsigned c = env.cycle + PLACE_AHEAD;
      amu_op op = null;
      int i;
      extend_slots(phase, c + 1, figures);
      update_victims(figures);
      feed_snoops(phase, c, figures);

      case (slot_kind[c])
        SLOT_FAST: begin
          int restart = -1;
          foreach (chain_restart[j]) if (chain_restart[j] && restart < 0) restart = j;
          i = answered_victim(1'b1);
          if (slot_op.exists(c)) begin
            op = slot_op[c];
            slot_op.delete(c);
          end else if (restart >= 0) begin
            op = mk(OP_ADD, SIZE_8B, addr_of(chain_line[restart], 8 * $urandom_range(7)),
                    rand64());
            chain_open[restart].push_back(op);
            chain_ops.push_back(op);
            chain_restart[restart] = 1'b0;
          end else if (i >= 0) op = refetch_add(i);
          else if (cfg.sync_en && c >= next_arrival) begin
            op = arrive(bar_id(TRACKER_BARRIER));
            next_arrival = c + ARRIVAL_SPACING;
          end else begin
            op = hit_op(hit_lines + hit_turn % TRACKER_HIT_LINES, hit_turn);
            hit_turn++;
            hits.push_back(op);
            figures.hits_sent++;
          end
          figures.fast_sent++;
        end
        // An ADD to a drained chain would take the fast path after a full
        // run, so it waits for a fast-path slot of the next run.
        SLOT_CHAIN: begin
          int j = slot_chain[c];
          int unsigned open = chain_unanswered(j);
          chain_planned[j]--;
          if (open == 0) chain_restart[j] = 1'b1;
          else if (open < CHAIN_DEPTH) begin
            op = mk(OP_ADD, SIZE_8B, addr_of(chain_line[j], 8 * $urandom_range(7)), rand64());
            chain_open[j].push_back(op);
            chain_ops.push_back(op);
          end
        end
        SLOT_REFETCH: begin
          refetch_planned--;
          i = answered_victim(1'b0);
          if (i >= 0) op = refetch_add(i);
        end
        default: ;
      endcase
      if (op != null) send_watched(op, c);

      // a table op still waiting past the limit
      foreach (chain_open[j, k])
      if (chain_open[j][k].sent && env.cycle > chain_open[j][k].arrival + TABLE_OP_LIMIT &&
            table_first_late == "")
        table_first_late = $sformatf("%s: %s unanswered after %0d cycles in cycle %0d", phase.name,
                                     chain_open[j][k].describe(), TABLE_OP_LIMIT, env.cycle);
      figures.open_sum += env.home.snp_out.size();
      if (env.home.snp_credits > int'(env.home.snp_plan.size()))
        figures.unspent_sum += env.home.snp_credits - int'(env.home.snp_plan.size());
      figures.cycles++;
      @(env.tick);
    end

    // requests already placed ahead of their Snoops, then the drain
    while (slot_op.size() != 0) begin
      int unsigned c = env.cycle + PLACE_AHEAD;
      if (slot_op.exists(c)) begin
        send_watched(slot_op[c], c);
        slot_op.delete(c);
      end
      @(env.tick);
    end
    wait_quiet();
    wait_home_idle();
    update_victims(figures);
    stop_watch();
    foreach (victim_state[i])
    if (victim_state[i] == VICTIM_SNOOPED)
      tb_fail($sformatf("%s: Snoop of line 0x%011h planned for cycle %0d not answered", phase.name,
                        victim_line[i], victim_snoop[i]));

    // figures
    foreach (case_ops[k]) if (case_ops[k].arrival != case_ops[k].not_before) figures.slips++;
    foreach (hits[k]) begin
      int unsigned late_before = tally.late;
      string where = $sformatf("%s, hit in cycle %0d", phase.name, hits[k].arrival);
      tally_hit(tally, hits[k], where);
      if (tally.late != late_before && first_late == "") begin
        first_late = where;
        first_late_cycles = hits[k].rsp_cycle - hits[k].arrival;
      end
    end
    foreach (chain_ops[k]) begin
      int unsigned latency = chain_ops[k].rsp_cycle - chain_ops[k].arrival;
      figures.table_ops++;
      if (latency > figures.table_worst) figures.table_worst = latency;
      if (latency > TABLE_OP_LIMIT) begin
        figures.table_late++;
        if (table_first_late == "")
          table_first_late = $sformatf("%s: %s answered after %0d cycles", phase.name,
                                       chain_ops[k].describe(), latency);
      end
    end

    // the pool held and dirty again
    foreach (victim_state[i]) begin
      if (victim_state[i] == VICTIM_ARMED) victim_state[i] = VICTIM_READY;
      if (victim_state[i] == VICTIM_ANSWERED) send(refetch_add(i));
    end
    wait_quiet();
    foreach (victim_state[i]) begin
      if (victim_state[i] != VICTIM_REFETCH) continue;
      wait_held(victim_line[i]);
      victim_state[i] = VICTIM_READY;
    end
  endtask

  function void add_figures(ref amu_tracker_figures_t total, input amu_tracker_figures_t phase);
    total.cycles += phase.cycles;
    total.snoops += phase.snoops;
    total.waiting_snoops += phase.waiting_snoops;
    total.carried += phase.carried;
    total.table_ops += phase.table_ops;
    total.table_late += phase.table_late;
    total.open_sum += phase.open_sum;
    total.unspent_sum += phase.unspent_sum;
    total.slips += phase.slips;
    total.runs += phase.runs;
    total.fast_sent += phase.fast_sent;
    total.hits_sent += phase.hits_sent;
    if (phase.carried_worst > total.carried_worst) total.carried_worst = phase.carried_worst;
    if (phase.snoop_worst > total.snoop_worst) total.snoop_worst = phase.snoop_worst;
    if (phase.table_worst > total.table_worst) total.table_worst = phase.table_worst;
  endfunction

  function string tracker_text(amu_tracker_figures_t figures);
    real cycles = (figures.cycles == 0) ? 1.0 : real'(figures.cycles);
    return $sformatf(
        {"%0d cycles, %0d runs, %0d fast-path requests of which %0d hits; %0d Snoops ",
         "(%0d behind requests), %0.2f open and %0.2f credits unspent at the home on average, ",
         "worst %0d cycles; %0d answers carried a request, worst request %0d cycles; ",
         "%0d table ops, worst %0d cycles, %0d over %0d; ",
         "%0d requests valid after their placed cycle"},
        figures.cycles, figures.runs, figures.fast_sent, figures.hits_sent, figures.snoops,
        figures.waiting_snoops, real'(figures.open_sum) / cycles,
        real'(figures.unspent_sum) / cycles, figures.snoop_worst, figures.carried,
        figures.carried_worst, figures.table_ops, figures.table_worst, figures.table_late,
        TABLE_OP_LIMIT, figures.slips);
  endfunction

  task automatic test_snoop_trackers_beside_hits();
    string test = "snoop_trackers_beside_hits";
    int unsigned cycles = knob("CYCLES", 12000);
    amu_tracker_phase_t phases[$];
    line_addr_t hit_lines;
    line_addr_t victims;
    line_addr_t chain_line[$];
    amu_tracker_figures_t total = '{default: 0};
    amu_hit_tally_t hits = '{default: 0};
    string first_late = "";
    int unsigned first_late_cycles = 0;
    int unsigned progress_before;
    int unsigned since;
    phases.push_back('{"runs of 7, gap 1", 7, 7, 1, 1, cycles * 2 / 5});
    phases.push_back('{"runs of 7, gap 2", 7, 7, 2, 2, cycles * 3 / 10});
    phases.push_back('{"runs of 3 to 6, gap 1", 3, 6, 1, 1, cycles * 3 / 10});

    start();
    need_snoop_credits();
    env.sink.resize(RSP_CREDITS_HELD);
    cfg.grant_latency_min = TABLE_GRANT_LATENCY;
    cfg.grant_latency_max = TABLE_GRANT_LATENCY;
    if (cfg.sync_en) bar_setup(bar_id(TRACKER_BARRIER), 1'b1, 3);

    // held lines
    hit_lines = fresh_block(TRACKER_HIT_LINES);
    hold_by_add(hit_lines, TRACKER_HIT_LINES);
    for (int unsigned j = 0; j < TRACKER_CHAINS; j++) chain_line.push_back(fresh_line());
    foreach (chain_line[j]) hold_by_add(chain_line[j], 1);
    victims = fresh_block(TRACKER_VICTIMS);
    hold_by_add(victims, TRACKER_VICTIMS);
    victim_line.delete();
    victim_state.delete();
    victim_snoop.delete();
    victim_ops.delete();
    victim_refetch.delete();
    for (int unsigned i = 0; i < TRACKER_VICTIMS; i++) begin
      victim_line.push_back(victims + i);
      victim_state.push_back(VICTIM_READY);
      victim_snoop.push_back(0);
    end
    table_first_late = "";
    progress_before = env.model.progress_checks;
    since = env.cycle;

    foreach (phases[p]) begin
      amu_tracker_figures_t figures = '{default: 0};
      amu_hit_tally_t tally = '{default: 0};
      tracker_phase(phases[p], hit_lines, chain_line, figures, tally, first_late,
                    first_late_cycles);
      $display("INFO %s: %s", phases[p].name, tracker_text(figures));
      $display("INFO %s: %0d hits held to the target, worst %0d cycles, %0d late, %0d let off behind older responses, %0d not under the target's conditions",
               phases[p].name, tally.held, tally.worst, tally.late, tally.let_off, tally.excluded);
      add_figures(total, figures);
      hits.held += tally.held;
      hits.late += tally.late;
      hits.let_off += tally.let_off;
      hits.excluded += tally.excluded;
      if (tally.worst > hits.worst) hits.worst = tally.worst;
    end

    check_still_held(hit_lines, TRACKER_HIT_LINES, since, test);
    foreach (chain_line[j]) check_still_held(chain_line[j], 1, since, test);
    $display("INFO %s: %s", test, tracker_text(total));
    $display("INFO %s: %0d snoop answers checked by the model for a waiting op", test,
             env.model.progress_checks - progress_before);
    snoop_summary();
    case_summary(test, hits);
    tb_measure({test, "_worst_snoop_cycles"}, $sformatf("%0d", total.snoop_worst));
    tb_measure({test, "_worst_table_op_cycles"}, $sformatf("%0d", total.table_worst));
    tb_measure({test, "_worst_carried_request_cycles"}, $sformatf("%0d", total.carried_worst));
    tb_measure({test, "_late_hits"}, $sformatf("%0d", hits.late));
    finish();

    if (total.snoop_worst > cfg.snoop_bound)
      tb_fail($sformatf("a Snoop was answered after %0d cycles, bound %0d", total.snoop_worst,
                        cfg.snoop_bound));
    if (table_first_late != "")
      tb_fail($sformatf("%0d table ops answered after more than %0d cycles, worst %0d; first: %s",
                        total.table_late, TABLE_OP_LIMIT, total.table_worst, table_first_late));
    if (hits.late != 0)
      tb_fail($sformatf("%0d of %0d hits held to the target answered late, worst %0d cycles; first: %s, expected <= %0d cycles, seen %0d",
                        hits.late, hits.held, hits.worst, first_late, HIT_TARGET,
                        first_late_cycles));
    if (hits.held == 0) tb_fail("no hit met the target's conditions");
    if (total.snoops < TRACKER_MIN_SNOOPS)
      tb_fail($sformatf("only %0d Snoops sent, expected %0d or more", total.snoops,
                        TRACKER_MIN_SNOOPS));
    if (total.carried == 0) tb_fail("no snoop answer had to carry a request");
    if (total.table_ops == 0) tb_fail("no table op was sent");
  endtask
