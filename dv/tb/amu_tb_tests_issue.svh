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
