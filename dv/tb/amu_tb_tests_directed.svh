  // TABLE STREAM AGAINST THE FAST PATH
  // A line fetched under a chain issues the rest of its chain from the table,
  // one op per cycle, once its fill is written. The issue cycle of every op is
  // taken from its response, because an op issued in I2 or P2 in cycle t is
  // valid on the response port in cycle t + 4 while response credits are held.
  localparam int unsigned ISSUE_TO_RESPONSE = 4;
  localparam int unsigned PORT_TO_I2 = 2;
  localparam int unsigned FAST_LATENCY = 6;
  localparam int unsigned HIT_YIELDS = 7;
  localparam int unsigned STREAM_GRANT_LATENCY = 30;
  localparam int unsigned STREAM_OFFSETS = 3;
  localparam int SIDE_BARRIER = 5;

  function int unsigned issue_cycle(amu_op op);
    return op.rsp_cycle - ISSUE_TO_RESPONSE;
  endfunction

  function bit took_fast_path(amu_op op);
    return op.have_rsp && op.rsp_cycle == op.arrival + FAST_LATENCY;
  endfunction

  task automatic start_stream(int unsigned n, output line_addr_t line, output amu_op ops[$],
                              output int unsigned grant);
    int unsigned since = env.cycle;
    line = fresh_line();
    env.home.line_latency[line] = STREAM_GRANT_LATENCY + $urandom_range(15);
    ops.delete();
    for (int unsigned i = 0; i < n; i++) begin
      amu_op op = mk(OP_ADD, SIZE_8B, addr_of(line, 8 * (i % WORDS_PER_LINE)), 64'(i + 1));
      ops.push_back(op);
      send(op);
    end
    while (!env.home.grant_cycle.exists(line)) begin
      @(env.tick);
      if (env.cycle > since + 2000)
        tb_fail($sformatf("no Grant for the stream line 0x%011h after 2000 cycles", line));
    end
    grant = env.home.grant_cycle[line];
    foreach (ops[i])
    if (!ops[i].sent || ops[i].arrival >= grant)
      tb_fail($sformatf("stream op %0d to line 0x%011h not sent before its Grant in cycle %0d", i,
                        line, grant));
  endtask

  // The line goes back to the home between rounds, so the small build never
  // runs short of Invalid lines.
  task automatic give_back(line_addr_t line);
    int unsigned at;
    wait_quiet();
    wait_held(line);
    at = env.cycle + 1;
    env.home.snoop_at(line, at, SNP_HELD, 1'b0);
    wait_answer(line, at);
  endtask

  task automatic keep_held(line_addr_t line);
    amu_op op;
    if (env.home.state_of(line) == HL_HELD) return;
    op = mk(OP_OR, SIZE_8B, addr_of(line, 0), 64'd0);
    send(op);
    wait_response(op);
    wait_held(line);
  endtask

  // Issue cycle of the stream's second op, counted from its Grant.
  task automatic calibrate_stream(int unsigned n, output int unsigned lead);
    line_addr_t line;
    amu_op ops[$];
    int unsigned grant;
    start_stream(n, line, ops, grant);
    wait_quiet();
    lead = issue_cycle(ops[1]) - grant;
    for (int unsigned i = 2; i < n; i++)
    if (issue_cycle(ops[i]) != issue_cycle(ops[i-1]) + 1)
      tb_fail($sformatf("stream op %0d issued in cycle %0d, the op before it in cycle %0d", i,
                        issue_cycle(ops[i]), issue_cycle(ops[i-1])));
    $display("INFO stream of %0d ops: Grant in cycle %0d, fill head issued in cycle %0d, then one op per cycle from cycle %0d",
             n, grant, issue_cycle(ops[0]), issue_cycle(ops[1]));
    give_back(line);
  endtask

  // A stream op waits in P2 in cycle t when the stream issued in an earlier
  // cycle u, issues again in a cycle v at or after t, and every cycle after u
  // and before t gave E1 to a fast-path op. After an issue the pick takes the
  // stream's next op through the bypass, so P2 holds it from u + 1 on. The
  // fill head is left out, because the next op waits for its line store write.
  function bit stream_in_p2(amu_op stream[$], amu_op others[$], int unsigned t,
                            output int unsigned u, output int unsigned v);
    bit have_u = 1'b0;
    bit have_v = 1'b0;
    u = 0;
    v = 0;
    for (int i = 1; i < stream.size(); i++) begin
      int unsigned c;
      if (!stream[i].have_rsp) return 1'b0;
      c = issue_cycle(stream[i]);
      if (c < t && (!have_u || c > u)) begin
        u = c;
        have_u = 1'b1;
      end
      if (c >= t && (!have_v || c < v)) begin
        v = c;
        have_v = 1'b1;
      end
    end
    if (!have_u || !have_v) return 1'b0;
    for (int unsigned c = u + 1; c < t; c++) begin
      bit busy = 1'b0;
      foreach (others[k]) if (took_fast_path(others[k]) && issue_cycle(others[k]) == c) busy = 1'b1;
      if (!busy) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Between two issues of the stream, a run of cycles that each gave E1 to a
  // fast-path op is a run of yields of the op in P2, and it may not pass
  // HIT_YIELDS.
  function void check_yield_bound(amu_op stream[$], amu_op others[$], string where);
    for (int i = 2; i < stream.size(); i++) begin
      int unsigned a = issue_cycle(stream[i-1]);
      int unsigned b = issue_cycle(stream[i]);
      bit all_fast = b > a + 1;
      for (int unsigned c = a + 1; c < b && all_fast; c++) begin
        bit fast = 1'b0;
        foreach (others[k]) if (took_fast_path(others[k]) && issue_cycle(others[k]) == c) fast = 1'b1;
        all_fast &= fast;
      end
      if (all_fast && b - a - 1 > HIT_YIELDS)
        tb_fail($sformatf(
                "%s: stream op %0d (%s) gave way to %0d fast-path ops in a row, from cycle %0d to %0d, and issued in cycle %0d",
                where, i, stream[i].describe(), b - a - 1, a + 1, b - 1, b));
    end
  endfunction

  function void check_answered(amu_op ops[$], string where);
    foreach (ops[i]) if (!ops[i].have_rsp) tb_fail($sformatf("%s: no response to %s", where, ops[i].describe()));
  endfunction

  function amu_op hit_op(line_addr_t line, int unsigned k);
    amu_size_e size = (k % 3 == 2) ? SIZE_4B : SIZE_8B;
    addr_t addr = addr_of(line, (size == SIZE_8B) ? 8 * (k % WORDS_PER_LINE) : 4 * ((3 * k) % 16));
    logic [3:0] opcode = 4'($urandom_range(9));
    amu_op op = mk(opcode, size, addr, rand64(), rand64());
    if (opcode == OP_CAS && chance(50)) op.flit.compare = guess(addr, size);
    return op;
  endfunction

  function amu_op side_error(line_addr_t line, int unsigned k);
    addr_t addr = addr_of(line, 8 * (k % WORDS_PER_LINE));
    case (k % 3)
      0: return mk(OP_ADD, SIZE_8B, addr + 4, rand64());
      1: return mk(4'hE, SIZE_8B, addr, rand64());
      default: return mk(OP_SWAP, SIZE_2B, addr, rand64());
    endcase
  endfunction

  function string latency_list(amu_op ops[$]);
    string s = "";
    foreach (ops[i]) s = {s, $sformatf(" %0d", ops[i].rsp_cycle - ops[i].arrival)};
    return s;
  endfunction

  // SIDE CHAIN MEETS P2
  // Barrier ops (A) and decode errors (E) reach I2 while P2 holds an op of the
  // stream line, alone, back to back in both orders, and behind hits (H) to a
  // held line. Six ops of a run give way to the fast path, so the seventh and
  // eighth side-chain op of the last patterns meet an op that is firm and
  // join the side chain, and the ones behind them must queue there too. The
  // barrier has two participants, so every arrival's completion flag shows
  // its place in the count.
  task automatic test_side_chain_meets_p2();
    string patterns[] = '{"A", "E", "AEA", "EAEA", "HHHHHHAAEA", "HHHHHHHEAA", "HHHHHHHAEA",
                          "HHHAHHHEAA"};
    int unsigned stream_ops = (cfg.entries < 32) ? 8 : 10;
    int unsigned rounds = knob("ROUNDS", patterns.size() * STREAM_OFFSETS);
    int unsigned lead;
    line_addr_t hit_line;
    int unsigned met_fast[2] = '{0, 0};  // side-chain ops that took E1 from the op in P2
    int unsigned met_firm[2] = '{0, 0};  // side-chain ops that queued behind a firm op
    int unsigned pairs_barrier_first = 0;
    int unsigned pairs_error_first = 0;
    int unsigned answered_before;
    need_sync();
    start();
    need_snoop_credits();
    env.sink.resize(64);
    bar_setup(SIDE_BARRIER, 1'b1, 2);
    hit_line = fresh_line();
    keep_held(hit_line);
    calibrate_stream(stream_ops, lead);

    for (int unsigned r = 0; r < rounds; r++) begin
      string pattern = patterns[r % patterns.size()];
      int unsigned offset = (r / patterns.size()) % STREAM_OFFSETS;
      line_addr_t line;
      amu_op stream[$];
      amu_op burst[$];
      amu_op side[$];
      bit side_held[$];
      int unsigned grant;
      int unsigned first;
      string text = "";

      keep_held(hit_line);
      answered_before = env.model.answered;
      start_stream(stream_ops + $urandom_range(1), line, stream, grant);

      // first burst op in I2 one cycle after the stream's second op issues, plus the offset
      first = grant + lead + 1 + offset - PORT_TO_I2;
      for (int k = 0; k < pattern.len(); k++) begin
        amu_op op;
        case (pattern[k])
          "A": op = arrive(SIDE_BARRIER);
          "E": op = side_error((k % 2 == 0) ? hit_line : line, r + k);
          default: op = hit_op(hit_line, r + k);
        endcase
        burst.push_back(op);
        if (pattern[k] != "H") side.push_back(op);
        send(op, first + k);
      end
      wait_quiet();
      check_answered(stream, pattern);
      check_answered(burst, pattern);
      if (env.model.answered - answered_before != stream.size() + burst.size())
        tb_fail($sformatf("round %0d: %0d responses to %0d requests", r,
                          env.model.answered - answered_before, stream.size() + burst.size()));
      foreach (burst[k])
      if (burst[k].arrival != first + k)
        tb_fail($sformatf("round %0d: burst op %0d sent in cycle %0d, planned %0d", r, k,
                          burst[k].arrival, first + k));

      // side-chain ops leave E3 in arrival order
      for (int i = 1; i < side.size(); i++)
      if (side[i].rsp_cycle <= side[i-1].rsp_cycle)
        tb_fail($sformatf("round %0d (%s): %s answered in cycle %0d, before %s answered in cycle %0d",
                          r, pattern, side[i].describe(), side[i].rsp_cycle, side[i-1].describe(),
                          side[i-1].rsp_cycle));
      check_yield_bound(stream, burst, $sformatf("round %0d (%s)", r, pattern));

      // which side-chain ops met an op of the stream in P2
      foreach (side[i]) begin
        int unsigned u;
        int unsigned v;
        int unsigned t = side[i].arrival + PORT_TO_I2;
        bit is_error = side[i].flit.opcode != OP_BARRIER_ARRIVE;
        bit held = stream_in_p2(stream, burst, t, u, v);
        side_held.push_back(held);
        if (held && took_fast_path(side[i])) met_fast[is_error]++;
        else if (held) met_firm[is_error]++;
        text = {text, $sformatf(" %s:%0d%s", is_error ? "E" : "A",
                                side[i].rsp_cycle - side[i].arrival, held ? "*" : "")};
      end
      for (int i = 1; i < side.size(); i++) begin
        if (!side_held[i-1] || !side_held[i] || side[i].arrival != side[i-1].arrival + 1) continue;
        if (side[i-1].flit.opcode == OP_BARRIER_ARRIVE && side[i].flit.opcode != OP_BARRIER_ARRIVE)
          pairs_barrier_first++;
        if (side[i-1].flit.opcode != OP_BARRIER_ARRIVE && side[i].flit.opcode == OP_BARRIER_ARRIVE)
          pairs_error_first++;
      end
      $display("INFO round %0d pattern %s offset %0d: burst latencies%s, side-chain ops%s (* met a stream op in P2)",
               r, pattern, offset, latency_list(burst), text);
      give_back(line);
    end

    $display("INFO side-chain ops that met a stream op in P2: barrier %0d by the fast path and %0d queued behind a firm op, decode error %0d and %0d",
             met_fast[0], met_firm[0], met_fast[1], met_firm[1]);
    $display("INFO back-to-back side-chain pairs in P2 cycles: barrier then error %0d, error then barrier %0d",
             pairs_barrier_first, pairs_error_first);
    sync_summary();
    if (met_fast[0] == 0 || met_fast[1] == 0)
      tb_fail("no barrier op or no decode error took E1 from a stream op in P2");
    if (met_firm[0] == 0 || met_firm[1] == 0)
      tb_fail("no barrier op or no decode error met a firm stream op in P2");
    if (pairs_barrier_first == 0 || pairs_error_first == 0)
      tb_fail("a barrier op and a decode error did not meet a stream op in P2 back to back in both orders");
    finish();
  endtask

  // HIT RUN BEHIND A TABLE OP
  // A run of hits to a held line with an empty chain reaches I2 on
  // consecutive cycles while an op of the stream line waits in P2. The op
  // gives way to at most HIT_YIELDS hits and then issues. The hits that met
  // it before that answer in 6 cycles. The hit that meets it firm joins its
  // own chain, and its latency and those of the hits behind it are reported,
  // not held to the target.
  task automatic test_hit_run_behind_table_op();
    int unsigned run = knob("RUN", 12);
    int unsigned rounds = knob("ROUNDS", 3 * STREAM_OFFSETS);
    int unsigned stream_ops = (cfg.entries < 32) ? 8 : 10;
    int unsigned lead;
    line_addr_t hit_line;
    int unsigned case_rounds = 0;
    int unsigned case_cycles = 0;
    int unsigned worst_before = 0;
    int unsigned worst_after = 0;
    int unsigned eighth_late = 0;
    start();
    need_snoop_credits();
    env.sink.resize(64);
    if (run <= HIT_YIELDS) tb_fail($sformatf("a run of %0d hits cannot pass %0d yields", run, HIT_YIELDS));
    hit_line = fresh_line();
    keep_held(hit_line);
    calibrate_stream(stream_ops, lead);

    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned offset = r % STREAM_OFFSETS;
      line_addr_t line;
      amu_op stream[$];
      amu_op hits[$];
      int unsigned grant;
      int unsigned first;
      int unsigned u;
      int unsigned v;
      int unsigned answered_before;
      bit held;

      keep_held(hit_line);
      answered_before = env.model.answered;
      start_stream(stream_ops + $urandom_range(1), line, stream, grant);
      first = grant + lead + 1 + offset - PORT_TO_I2;
      for (int unsigned k = 0; k < run; k++) begin
        hits.push_back(hit_op(hit_line, r * run + k));
        send(hits[k], first + k);
      end
      wait_quiet();
      check_answered(stream, "hit run");
      check_answered(hits, "hit run");
      if (env.model.answered - answered_before != stream.size() + hits.size())
        tb_fail($sformatf("round %0d: %0d responses to %0d requests", r,
                          env.model.answered - answered_before, stream.size() + hits.size()));
      foreach (hits[k])
      if (hits[k].arrival != first + k)
        tb_fail($sformatf("round %0d: hit %0d sent in cycle %0d, planned %0d", r, k + 1,
                          hits[k].arrival, first + k));
      check_yield_bound(stream, hits, $sformatf("round %0d", r));

      held = stream_in_p2(stream, hits, first + PORT_TO_I2, u, v);
      if (held) begin
        int unsigned yields = v - u - 1;
        amu_op waiting;
        case_rounds++;
        foreach (hits[k]) begin
          int unsigned hu;
          int unsigned hv;
          if (stream_in_p2(stream, hits, hits[k].arrival + PORT_TO_I2, hu, hv)) case_cycles++;
        end
        foreach (stream[i]) if (issue_cycle(stream[i]) == v) waiting = stream[i];
        $display("INFO round %0d offset %0d: stream op in P2 from cycle %0d, issued in cycle %0d after %0d yields, answered in cycle %0d; hit latencies%s",
                 r, offset, u + 1, v, yields, waiting.rsp_cycle, latency_list(hits));
        if (yields > HIT_YIELDS)
          tb_fail($sformatf("round %0d: %s waited in P2 through %0d hits, at most %0d are allowed",
                            r, waiting.describe(), yields, HIT_YIELDS));
        if (waiting.rsp_cycle > u + 1 + HIT_YIELDS + ISSUE_TO_RESPONSE)
          tb_fail($sformatf("round %0d: %s answered in cycle %0d, in P2 from cycle %0d", r,
                            waiting.describe(), waiting.rsp_cycle, u + 1));
        for (int unsigned k = 0; k < HIT_YIELDS; k++) begin
          int unsigned latency = hits[k].rsp_cycle - hits[k].arrival;
          if (latency > worst_before) worst_before = latency;
          if (latency > FAST_LATENCY)
            tb_fail($sformatf("round %0d: hit %0d of the run (%s) answered after %0d cycles", r,
                              k + 1, hits[k].describe(), latency));
        end
        for (int unsigned k = HIT_YIELDS; k < run; k++) begin
          int unsigned latency = hits[k].rsp_cycle - hits[k].arrival;
          if (latency > worst_after) worst_after = latency;
        end
        if (hits[HIT_YIELDS].rsp_cycle - hits[HIT_YIELDS].arrival > FAST_LATENCY) eighth_late++;
      end else begin
        $display("INFO round %0d offset %0d: no stream op in P2 when the first hit reached I2; hit latencies%s",
                 r, offset, latency_list(hits));
      end
      give_back(line);
    end

    $display("INFO %0d of %0d rounds met a stream op in P2, %0d hits reached I2 while a stream op was in P2; worst latency %0d cycles for hits 1 to %0d, %0d for the hits after",
             case_rounds, rounds, case_cycles, worst_before, HIT_YIELDS, worst_after);
    $display("INFO the hit after %0d yields took more than %0d cycles in %0d rounds, the hit-latency miss the design notes give",
             HIT_YIELDS, FAST_LATENCY, eighth_late);
    tb_measure("hit_run_worst_latency_first_7_hits", $sformatf("%0d", worst_before));
    tb_measure("hit_run_worst_latency_from_8th_hit", $sformatf("%0d", worst_after));
    if (case_rounds == 0) tb_fail("no round brought a hit run to I2 while a stream op waited in P2");
    finish();
  endtask

  // SNOOP AHEAD OF A STALE WRITEBACK
  // The home hands out no WB credit, so every line the evictor picks waits
  // with its WriteBack unsent. Enough dirty lines are fetched to leave a few
  // such lines, then every line the home sees held is snooped and read
  // again. Only then do WB credits arrive. A line whose WriteBack follows its
  // snoop answer must have given its data in SnpRespData, and the home keeps
  // that data, drops the WriteBack as stale and grants the line again after
  // the WbAck.
  //
  // Between the snoop answer and the refetch the competing requester takes
  // each line once and writes a new word 7, so the reads return its word
  // only if the line was really fetched again. The lines are taken in random
  // order and held 20 to 400 cycles. The reads of a line are sent while the
  // competitor holds it and before it writes, because the model forbids ops
  // to that word once a foreign write is in the line.
  localparam int unsigned WB_HOLD_CYCLES = 200;
  localparam int unsigned COMP_WORD = WORDS_PER_LINE - 1;

  task automatic test_snoop_before_stale_writeback();
    int unsigned waiting = $urandom_range((cfg.wb_ids > 6) ? 6 : cfg.wb_ids - 1, 1);
    int unsigned n;
    int unsigned release_cycle;
    int unsigned stale_before;
    int unsigned takes_before;
    int unsigned case_lines = 0;
    int unsigned case_cycles = 0;
    int unsigned released_at_once = 0;
    int unsigned comp_before_wb = 0;
    int unsigned limit;
    line_addr_t base;
    line_addr_t snooped[$];
    amu_op reads[$];
    amu_op comp_reads[$];
    bit [63:0] written_word[line_addr_t];
    bit [LINE_W-1:0] written_line[line_addr_t];

    if (waiting >= cfg.evict_low_water) waiting = cfg.evict_low_water - 1;
    n = cfg.lines - cfg.evict_low_water + waiting;
    env.home.rx_wb.entries = 0;
    start();
    need_snoop_credits();
    cfg.comp_hold_min = 20;
    cfg.comp_hold_max = 400;

    // dirty lines, the last few of them pushing the evictor
    base = fresh_block(n);
    for (int unsigned i = 0; i < n; i++) begin
      wait_queue_below(8);
      send(mk(OP_ADD, SIZE_8B, addr_of(base + line_addr_t'(i), 8 * (i % WORDS_PER_LINE)), 64'(1 + $urandom_range(999))));
    end
    wait_quiet();
    wait_cycles(50);
    if (env.home.writeback_count + env.home.evict_count != 0)
      tb_fail("a line was given back while the home held every WB credit");

    // snoop every line the home sees held
    stale_before = env.home.stale_count;
    foreach (env.home.line_state[l]) begin
      if (env.home.line_state[l] != HL_HELD) continue;
      env.home.snoop_at(l, env.cycle + 1, SNP_HELD, 1'b0);
      snooped.push_back(l);
    end
    limit = env.cycle + 100 * snooped.size() + 1000;
    while (env.home.snp_plan.size() != 0 || env.home.snp_out.size() != 0) begin
      @(env.tick);
      if (env.cycle > limit) tb_fail($sformatf("snoops of %0d held lines not answered", snooped.size()));
    end

    // competitor takes each line, then its reads go out
    // Expected data of the dirty word comes from the generator's copy, which
    // the reference model built from every op sent.
    takes_before = env.home.comp_takes;
    snooped.shuffle();
    foreach (snooped[i]) begin
      line_addr_t l = snooped[i];
      int unsigned w = int'(l - base) % WORDS_PER_LINE;
      bit [LINE_W-1:0] value = shadow_line(l);
      amu_op op = mk(OP_OR, SIZE_8B, addr_of(l, 8 * w), 64'd0);
      amu_op top = op;

      // room in the request table, so the reads are not held up behind the competitor
      limit = env.cycle + 5000;
      while (env.drv.queue.size() != 0 || env.model.outstanding.size() + 2 > cfg.entries) begin
        @(env.tick);
        if (env.cycle > limit) tb_fail($sformatf("request table still full after 5000 cycles, %0d requests outstanding",
                                                 env.model.outstanding.size()));
      end
      env.home.compete(l);
      env.home.stop_competing(l);
      limit = env.cycle + 4;
      while (!env.home.comp_holds(l)) begin
        @(env.tick);
        if (env.cycle > limit)
          tb_fail($sformatf("competing requester did not take line 0x%011h after its snoop answer in cycle %0d",
                            l, env.home.snp_answer_cycle[l]));
      end

      written_line[l] = value;
      written_word[l] = value[64*w+:64];
      reads.push_back(op);
      send(op);
      if (w != COMP_WORD) begin
        top = mk(OP_OR, SIZE_8B, addr_of(l, 8 * COMP_WORD), 64'd0);
        send(top);
      end
      comp_reads.push_back(top);
      limit = env.cycle + 1000;
      while (!op.sent || !top.sent) begin
        @(env.tick);
        if (env.cycle > limit) tb_fail($sformatf("reads of line 0x%011h not sent after 1000 cycles", l));
      end
      if (env.home.comp_writes.exists(l))
        tb_fail($sformatf("competing requester wrote line 0x%011h in cycle %0d, before its reads were sent", l,
                          env.home.comp_writes[l][0].cycle));
    end
    wait_cycles(WB_HOLD_CYCLES);
    if (env.home.writeback_count + env.home.evict_count != 0)
      tb_fail("a line was given back while the home held every WB credit");

    // WB credits
    release_cycle = env.cycle;
    env.home.rx_wb.entries = cfg.home_wb_entries;
    env.home.rx_wb.owed += cfg.home_wb_entries;
    wait_quiet();
    wait_home_idle();

    foreach (snooped[i]) begin
      line_addr_t l = snooped[i];
      int unsigned answer = env.home.snp_answer_cycle[l];
      int unsigned wb_cycle = 0;
      int unsigned refetch = env.home.ru_cycle.exists(l) ? env.home.ru_cycle[l] : env.cycle;
      int unsigned grant = env.home.grant_cycle.exists(l) ? env.home.grant_cycle[l] : 0;
      int unsigned comp_cycle;
      bit [LINE_W-1:0] comp_line;
      bit [63:0] comp_word;
      bit [LINE_W-1:0] outside;
      bit given_back = 1'b0;

      // exactly one competing write, after the snoop answer and no later than the refetch Grant
      // The home writes its memory before it picks a Grant, so a Grant in the
      // cycle of the write already carries the new word.
      if (!env.home.comp_writes.exists(l) || env.home.comp_writes[l].size() != 1)
        tb_fail($sformatf("competing requester wrote line 0x%011h %0d times after its snoop, expected once", l,
                          env.home.comp_writes.exists(l) ? env.home.comp_writes[l].size() : 0));
      comp_cycle = env.home.comp_writes[l][0].cycle;
      comp_line = env.home.comp_writes[l][0].data;
      comp_word = comp_line[64*COMP_WORD+:64];
      if (comp_cycle <= answer || grant < comp_cycle)
        tb_fail($sformatf("line 0x%011h: competing write in cycle %0d, snoop answer in cycle %0d, last Grant in cycle %0d",
                          l, comp_cycle, answer, grant));
      if (comp_word == written_line[l][64*COMP_WORD+:64])
        tb_fail($sformatf("competing requester left word %0d of line 0x%011h at 0x%016h, so a stale copy reads the same",
                          COMP_WORD, l, comp_word));
      outside = ~env.home.comp_mask;
      if (((comp_line ^ written_line[l]) & outside) != 0)
        tb_fail($sformatf("home copy of line 0x%011h under the competing write differs from the reference model (word %0d)",
                          l, env.model.first_diff(comp_line & outside, written_line[l] & outside)));
      if (env.mem.get(l) != comp_line)
        tb_fail($sformatf("home copy of line 0x%011h at the end differs from the competing write (word %0d)",
                          l, env.model.first_diff(env.mem.get(l), comp_line)));

      // reads after the refetch, the dirty word from the snooped data and word 7 from the competitor
      if (!reads[i].have_rsp || reads[i].rsp_cycle <= grant || !comp_reads[i].have_rsp ||
          comp_reads[i].rsp_cycle <= grant)
        tb_fail($sformatf("reads of line 0x%011h answered in cycles %0d and %0d, the line was granted again in cycle %0d",
                          l, reads[i].rsp_cycle, comp_reads[i].rsp_cycle, grant));
      if (comp_reads[i] != reads[i] &&
          (reads[i].rsp.status != ST_OK || reads[i].rsp.data != written_word[l]))
        tb_fail($sformatf("%s answered %s data 0x%016h, the reference model gives 0x%016h",
                          reads[i].describe(), status_name(reads[i].rsp.status), reads[i].rsp.data,
                          written_word[l]));
      if (!comp_reads[i].resolved || comp_reads[i].exp_data != comp_word)
        tb_fail($sformatf("reference model expects 0x%016h for %s, the competitor wrote 0x%016h",
                          comp_reads[i].exp_data, comp_reads[i].describe(), comp_word));
      if (comp_reads[i].rsp.status != ST_OK || comp_reads[i].rsp.data != comp_word)
        tb_fail($sformatf("%s answered %s data 0x%016h, the competitor wrote 0x%016h and the snooped line had 0x%016h",
                          comp_reads[i].describe(), status_name(comp_reads[i].rsp.status),
                          comp_reads[i].rsp.data, comp_word, written_line[l][64*COMP_WORD+:64]));

      // give-backs of the ownership the snoop ended, up to its refetch
      if (env.home.wb_log.exists(l)) begin
        foreach (env.home.wb_log[l][k]) begin
          if (given_back || env.home.wb_log[l][k].cycle < release_cycle ||
              env.home.wb_log[l][k].cycle >= refetch)
            continue;
          if (env.home.wb_log[l][k].kind != WB_WRITEBACK)
            tb_fail($sformatf("dirty line 0x%011h given back with Evict after its snoop", l));
          given_back = 1'b1;
          wb_cycle = env.home.wb_log[l][k].cycle;
        end
      end
      if (!given_back) begin
        released_at_once++;
        if (!env.home.ru_cycle.exists(l) || env.home.ru_cycle[l] <= answer)
          tb_fail($sformatf("line 0x%011h released to its snoop in cycle %0d and read again, not fetched again",
                            l, answer));
        continue;
      end

      // snoop data first, then the stale WriteBack, the WbAck and the refetch
      case_lines++;
      case_cycles += wb_cycle - answer;
      if (comp_cycle < wb_cycle) comp_before_wb++;
      if (env.home.snp_answer[l] != SRSP_SNP_RESP_DATA)
        tb_fail($sformatf("dirty line 0x%011h with its WriteBack waiting answered its snoop with SnpResp", l));
      if (env.home.snp_answer_data[l] != written_line[l])
        tb_fail($sformatf("SnpRespData of line 0x%011h in cycle %0d differs from the reference model (word %0d)",
                          l, answer, env.model.first_diff(env.home.snp_answer_data[l], written_line[l])));
      if (answer >= wb_cycle)
        tb_fail($sformatf("line 0x%011h: snoop answered in cycle %0d, WriteBack in cycle %0d", l,
                          answer, wb_cycle));
      if (!env.home.ru_cycle.exists(l) || env.home.ru_cycle[l] <= wb_cycle || grant <= env.home.ru_cycle[l])
        tb_fail($sformatf("line 0x%011h not fetched again after its stale WriteBack in cycle %0d", l,
                          wb_cycle));
      $display("INFO line 0x%011h: SnpRespData in cycle %0d, competing write in cycle %0d, stale WriteBack in cycle %0d, ReadUnique in cycle %0d, Grant in cycle %0d, reads answered in cycles %0d and %0d",
               l, answer, comp_cycle, wb_cycle, env.home.ru_cycle[l], grant, reads[i].rsp_cycle,
               comp_reads[i].rsp_cycle);
    end
    foreach (snooped[i]) env.model.end_foreign(snooped[i]);

    snoop_summary();
    $display("INFO %0d lines snooped, %0d with a WriteBack waiting behind the snoop answer for %0d cycles in all, %0d released at once",
             snooped.size(), case_lines, case_cycles, released_at_once);
    $display("INFO competing requester took the lines %0d times, %0d of our ReadUniques Retried meanwhile, %0d of its writes came before the stale WriteBack",
             env.home.comp_takes - takes_before, env.home.comp_retries, comp_before_wb);
    if (case_lines == 0) tb_fail("no snoop reached a line whose WriteBack was waiting");
    if (env.home.stale_count - stale_before != case_lines)
      tb_fail($sformatf("%0d WriteBacks followed their snoop answer, %0d were dropped as stale", case_lines,
                        env.home.stale_count - stale_before));
    if (env.home.comp_takes - takes_before != snooped.size())
      tb_fail($sformatf("competing requester took the lines %0d times, %0d lines were snooped",
                        env.home.comp_takes - takes_before, snooped.size()));
    finish();
  endtask
