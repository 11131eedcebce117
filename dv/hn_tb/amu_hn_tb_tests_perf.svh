  // TARGETS
  // A rate counts the 2,000 answers that follow the first 256
  function void check_rate(int unsigned answers[$], string name, real target);
    int unsigned span;
    real rate;
    if (answers.size() < 2256) tb_fail($sformatf("%s: only %0d answers to measure", name, answers.size()));
    span = answers[2255] - answers[256] + 1;
    rate = 2000.0 / real'(span);
    tb_measure(name, $sformatf("%0.3f", rate));
    if (rate < target) tb_fail($sformatf("%s %0.3f per cycle, below the target of %0.2f", name, rate, target));
  endfunction

  function void check_latency(string name, int unsigned worst, int unsigned limit);
    tb_measure(name, $sformatf("%0d", worst));
    if (worst > limit) tb_fail($sformatf("%s %0d cycles, above the target of %0d", name, worst, limit));
  endfunction

  task automatic test_perf_latency();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    hn_node d = amu(4);
    int unsigned req_to_mrd = 0;
    int unsigned mrsp_to_gnt = 0;
    int unsigned data_to_gnt = 0;
    int unsigned ack_to_next = 0;

    // filter miss and memory data
    for (int i = 0; i < 8; i++) begin
      line_addr_t line = fresh_line();
      log_start();
      req(a, i % 2 ? 2'(REQ_READ_SHARED) : 2'(REQ_READ_UNIQUE), line);
      req_to_mrd = max_of(req_to_mrd, last(EV_MRD, line).cycle - last(EV_REQ, line, a.id).cycle);
      mrsp_to_gnt = max_of(mrsp_to_gnt, last(EV_GNT, line, a.id).cycle - last(EV_MRSP, line).cycle);
      cycles(10);
    end

    // line handed between owners
    b.snoop_delay_min = 1;
    b.snoop_delay_max = 1;
    for (int i = 0; i < 4; i++) begin
      line_addr_t line = fresh_line();
      make_unique(b, line, 1'b1);
      cycles(10);
      log_start();
      req(c, 2'(REQ_READ_UNIQUE), line);
      data_to_gnt = max_of(data_to_gnt, last(EV_GNT, line, c.id).cycle - last(EV_SRSP, line, b.id).cycle);
      c.give_up(line);
      wait_line(c, line);
    end

    // chained request after the GrantAck
    a.gack_delay_min = 20;
    a.gack_delay_max = 20;
    for (int i = 0; i < 4; i++) begin
      line_addr_t line = fresh_line();
      int unsigned ack;
      int unsigned next = 0;
      log_start();
      a.request(2'(REQ_READ_UNIQUE), line);
      cycles(3);
      d.request(2'(REQ_READ_UNIQUE), line);
      wait_line(a, line);
      wait_line(d, line);
      ack = last(EV_SRSP, line, a.id, SRSP_GRANT_ACK).cycle;
      foreach (env.log[e])
        if (next == 0 && (env.log[e].kind == EV_SNP || env.log[e].kind == EV_MRD) && env.log[e].line == line &&
            env.log[e].cycle > ack)
          next = env.log[e].cycle;
      if (next == 0) tb_fail("no SNP or MRD of the chained request after the GrantAck");
      ack_to_next = max_of(ack_to_next, next - ack);
      d.give_up(line);
      wait_line(d, line);
    end

    check_latency("req_to_mrd_miss", req_to_mrd, 8);
    check_latency("mrsp_to_gnt", mrsp_to_gnt, 4);
    check_latency("snprespdata_to_gnt", data_to_gnt, 4);
    check_latency("grantack_to_next_request", ack_to_next, 8);
  endtask

  function int unsigned max_of(int unsigned x, int unsigned y);
    return x > y ? x : y;
  endfunction

  // Keeps every node of the list fed with ReadUniques to new lines
  task automatic stream_reads(hn_node list[$], line_addr_t base, int unsigned total, int unsigned per_node);
    int unsigned issued = 0;
    while (issued < total) begin
      foreach (list[i]) begin
        if (issued < total && list[i].req_q.size() == 0 && list[i].reqs.size() < per_node) begin
          list[i].request(2'(REQ_READ_UNIQUE), base + line_addr_t'(issued));
          issued++;
        end
      end
      @(env.tick);
    end
  endtask

  function void perf_nodes(ref hn_node list[$], input int unsigned first, input int unsigned count);
    for (int i = 0; i < count; i++) begin
      hn_node n = core(first + i);
      n.gack_delay_min = 8;
      n.gack_delay_max = 8;
      n.snoop_delay_min = 1;
      n.snoop_delay_max = 2;
      list.push_back(n);
    end
  endfunction

  task automatic test_perf_read_unique();
    hn_node list[$];
    perf_nodes(list, 1, 16);
    env.recording = 1'b1;
    stream_reads(list, line_addr_t'(1) << 32, 2400, 16);
    wait_quiet(100_000);
    check_rate(env.grant_cycles, "read_unique_per_cycle", 0.75);
  endtask

  task automatic test_perf_read_write();
    hn_node readers[$];
    hn_node writers[$];
    line_addr_t owned[$];
    perf_nodes(readers, 1, 16);
    perf_nodes(writers, 17, 8);
    stream_reads(writers, line_addr_t'(2) << 32, 2400, 8);
    wait_quiet(100_000);
    foreach (writers[i]) foreach (writers[i].cache[line]) writers[i].write(line);
    env.recording = 1'b1;
    fork
      stream_reads(readers, line_addr_t'(3) << 32, 2400, 16);
      begin
        bit more = 1'b1;
        while (more) begin
          more = 1'b0;
          foreach (writers[i]) begin
            if (writers[i].wb_q.size() == 0 && writers[i].wbs.size() < 8) begin
              foreach (writers[i].cache[line]) begin
                if (writers[i].line_busy(line)) continue;
                writers[i].write_back(line);
                break;
              end
            end
            if (writers[i].cache.size() > 0) more = 1'b1;
          end
          @(env.tick);
        end
      end
    join
    wait_quiet(100_000);
    check_rate(env.grant_cycles, "read_write_read_unique_per_cycle", 0.4);
    check_rate(env.wb_ack_cycles, "read_write_write_back_per_cycle", 0.4);
  endtask

  task automatic test_perf_full_filter();
    hn_node list[$];
    int unsigned sent[line_addr_t];
    int unsigned worst = 0;
    longint unsigned sum = 0;
    int unsigned misses = 0;
    fill_filter(0, env.sf_sets, 1'b0);
    perf_nodes(list, 1, 16);
    env.recording = 1'b1;
    log_start();
    stream_reads(list, line_addr_t'(4) << 32, 2400, 16);
    wait_quiet(200_000);
    check_rate(env.grant_cycles, "full_filter_read_unique_per_cycle", 0.4);

    // REQ to MRD of the accepted flit, reported only, because every miss waits for a victim
    foreach (env.log[i]) begin
      if (env.log[i].kind == EV_REQ) sent[env.log[i].line] = env.log[i].cycle;
      if (env.log[i].kind == EV_MRD && sent.exists(env.log[i].line)) begin
        int unsigned latency = env.log[i].cycle - sent[env.log[i].line];
        worst = max_of(worst, latency);
        sum += latency;
        misses++;
      end
    end
    tb_measure("full_filter_req_to_mrd_mean", $sformatf("%0.1f", real'(sum) / real'(misses)));
    tb_measure("full_filter_req_to_mrd_max", $sformatf("%0d", worst));
  endtask

  // Fan-out of one transaction: four precise holders, then coarse fields of five and twelve groups
  task automatic test_perf_snoop();
    int unsigned groups[3] = '{1, 5, 12};
    int unsigned snoops = 0;
    int unsigned span = 0;
    for (int round = 0; round < 3; round++) begin
      hn_node sharers[$];
      line_addr_t line = fresh_line();
      int unsigned first = 0;
      int unsigned last_cycle = 0;
      int unsigned total = 0;
      int unsigned expected = groups[round] == 1 ? 3 : 8 * groups[round] - 1;
      if (groups[round] == 1) for (int k = 0; k < 4; k++) sharers.push_back(core(k + 1));
      else for (int g = 0; g < groups[round]; g++) sharers.push_back(core(g * 8 + 1));
      make_shared(sharers, line);
      log_start();
      req(sharers[0], 2'(REQ_READ_UNIQUE), line);
      foreach (env.log[i])
        if (env.log[i].kind == EV_SNP && env.log[i].line == line) begin
          if (total == 0) first = env.log[i].cycle;
          last_cycle = env.log[i].cycle;
          total++;
        end
      expect_count($sformatf("snoops of a field of %0d groups", groups[round]), total, expected);
      if (last_cycle - first + 1 != total)
        tb_fail($sformatf("%0d snoops took %0d cycles", total, last_cycle - first + 1));
      snoops += total;
      span += last_cycle - first + 1;
      if (round == 1) tb_measure("snp_per_cycle", $sformatf("%0.3f", real'(snoops) / real'(span)));
      sharers[0].give_up(line);
      wait_line(sharers[0], line);
    end
  endtask
