  // ISSUE HOLD WITH A DECODE ERROR WAITING
  // A line that was filled under a chain issues from the table every cycle,
  // so E1 reads every cycle and a release read of a snooped dirty line waits
  // until issue holds for it. Decode errors arrive meanwhile and wait in the
  // side chain, which must stay offered to the pick across the hold. The
  // snoop time and the error spacing move from trial to trial.
  task automatic test_issue_hold_error_waiting();
    int unsigned trials = knob("TRIALS", 36);
    int unsigned chain_ops = 24;
    int unsigned grant_latency = 40;
    int unsigned wrong = 0;
    start();
    need_snoop_credits();
    cfg.grant_latency_min = grant_latency;
    cfg.grant_latency_max = grant_latency;
    for (int unsigned trial = 0; trial < trials; trial++) begin
      line_addr_t dirty_line = fresh_line();
      line_addr_t busy_line = fresh_line();
      int unsigned ru;
      int unsigned fill;
      int unsigned spacing = 2 + trial % 3;
      int unsigned snoop_cycle;

      // a dirty line with nothing waiting
      send(mk(OP_ADD, SIZE_8B, addr_of(dirty_line, 8 * (trial % WORDS_PER_LINE)), 64'd1));
      wait_quiet();
      wait_held(dirty_line);

      // a chain that issues back to back once its fill arrives
      for (int unsigned i = 0; i < chain_ops; i++) send(random_op(busy_line, 60));
      wait_ru(busy_line, ru);
      fill = ru + grant_latency;
      for (int unsigned i = 0; i < 8; i++) begin
        send(mk(4'hE, SIZE_8B, addr_of(busy_line, 8 * (i % WORDS_PER_LINE)), rand64()),
             fill + 6 + spacing * i);
      end
      snoop_cycle = fill + 8 + trial % 12;
      env.home.snoop_at(dirty_line, snoop_cycle, SNP_HELD);
      wait_answer(dirty_line, snoop_cycle);
      if (env.home.snp_sent_state[dirty_line] == HL_HELD &&
          env.home.snp_answer[dirty_line] != SRSP_SNP_RESP_DATA) begin
        wrong++;
        $display("INFO trial %0d: dirty line 0x%011h answered %s", trial, dirty_line,
                 srsp_name(env.home.snp_answer[dirty_line]));
      end
      wait_quiet();
    end
    wait_home_idle();
    snoop_summary();
    if (wrong != 0) tb_fail($sformatf("%0d dirty lines answered without data", wrong));
    if (env.home.snoop_worst > cfg.snoop_bound)
      tb_fail($sformatf(
              "snoop answered after %0d cycles, bound %0d", env.home.snoop_worst, cfg.snoop_bound));
    finish();
  endtask

  // FP ADDS TO ONE LANE BESIDE AN INTEGER STREAM
  // Each FP add holds the next op of its lane for two cycles. The other line
  // must fill those cycles, so the two streams together keep one op per cycle.
  // The first bursts run before both chains hold ops, so the rate is taken
  // over the responses after them.
  task automatic test_fp_hold_other_line();
    int unsigned burst = knob("BURST", 12);
    int unsigned n = burst * knob("BURSTS", 25);
    line_addr_t fp_line;
    line_addr_t int_line;
    amu_op first[2];
    amu_op ops[$];
    int unsigned t_first;
    int unsigned rsp_cycles[$];
    int unsigned skip;
    real span_rate;
    if (!cfg.fp_en) tb_fail("fp_hold_other_line needs a build with FP_EN=1");
    start();
    env.sink.resize(64);
    fp_line = fresh_line();
    int_line = fresh_line();
    first[0] = mk(OP_OR, SIZE_8B, addr_of(fp_line, 0), 64'd0);
    first[1] = mk(OP_OR, SIZE_8B, addr_of(int_line, 0), 64'd0);
    foreach (first[i]) send(first[i]);
    foreach (first[i]) wait_response(first[i]);
    wait_cycles(20);
    t_first = env.cycle + 1;
    // Bursts let both chains hold ops at once. Integer bursts open and close
    // the stream, so the FP adds never run alone.
    for (int unsigned i = 0; i <= n; i += burst) begin
      for (int unsigned k = 0; k < 3 * burst; k++) begin
        ops.push_back(mk(OP_ADD, SIZE_8B, addr_of(int_line, 8 * (k % WORDS_PER_LINE)), 64'd3));
      end
      if (i == n) break;
      for (int unsigned k = 0; k < burst; k++) begin
        ops.push_back(mk(OP_FADD, SIZE_4B, addr_of(fp_line, 8), 64'h3F80_0000));
      end
    end
    foreach (ops[i]) send(ops[i], t_first);
    wait_quiet();
    foreach (ops[i]) rsp_cycles.push_back(ops[i].rsp_cycle);
    rsp_cycles.sort();
    skip = 4 * burst;
    span_rate = real'(rsp_cycles.size() - skip) / real'(rsp_cycles[$] - rsp_cycles[skip] + 1);
    $display(
        "INFO %0d FP adds to one lane and %0d integer ops to another line in bursts of %0d, answered in cycles %0d to %0d, rate taken from cycle %0d",
        n, ops.size() - n, burst, rsp_cycles[0], rsp_cycles[$], rsp_cycles[skip]);
    tb_measure("fp_one_lane_beside_int_line_ops_per_cycle", $sformatf("%0.3f", span_rate));
    finish();
    if (span_rate < 0.99)
      tb_fail($sformatf("%0.3f ops per cycle over the responses, target 1", span_rate));
  endtask
