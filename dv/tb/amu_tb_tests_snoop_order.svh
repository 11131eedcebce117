  // SNOOP ANSWER ORDER
  // A snoop of a clean held line arrives just behind snoops of dirty lines,
  // and more snoops of dirty lines follow it as fast as the home may send
  // them, so line reads for SnpRespData are granted around the clean answer
  // for as long as the stream lasts. The clean answer gives up its line, so it
  // cannot go out in a cycle with a read grant.

  int unsigned order_lone_clean[int unsigned];  // alone on an idle unit, by the lead of its op
  int unsigned order_lone_dirty;

  function amu_op clean_op(line_addr_t line);
    addr_t addr = addr_of(line, 8 * $urandom_range(7));
    return mk(OP_CAS, SIZE_8B, addr, rand64(), ~guess(addr, SIZE_8B));
  endfunction

  task automatic take_order_lines(line_addr_t lines[$], bit dirty[$]);
    foreach (lines[i]) begin
      wait_queue_below(8);
      if (dirty[i]) send(mk(OP_XOR, SIZE_8B, addr_of(lines[i], 8 * $urandom_range(7)), rand64()));
      else send(clean_op(lines[i]));
    end
    wait_quiet();
    foreach (lines[i]) wait_held(lines[i]);
  endtask

  // Kind, data and time of one answer. The data is the generator's copy of
  // the line, built with the reference model from every op sent to it.
  function int unsigned check_order_answer(line_addr_t line, bit dirty);
    int unsigned waited = env.home.snp_answer_waited[line];
    int unsigned latency = env.home.snp_answer_cycle[line] - env.home.snp_sent_cycle[line] - waited;
    if (env.home.snp_sent_state[line] != HL_HELD)
      tb_fail($sformatf("line 0x%011h was not held when its snoop was sent", line));
    if ((env.home.snp_answer[line] == SRSP_SNP_RESP_DATA) != dirty)
      tb_fail($sformatf(
              "line 0x%011h answered %s, expected %s",
              line,
              srsp_name(env.home.snp_answer[line]),
              dirty ? "SnpRespData" : "SnpResp"
              ));
    if (dirty && env.home.snp_answer_data[line] != shadow_line(line))
      tb_fail($sformatf(
              "SnpRespData of line 0x%011h differs from the reference model in word %0d",
              line,
              env.model.first_diff(
                  env.home.snp_answer_data[line], shadow_line(line)
              )
              ));
    if (latency > cfg.snoop_bound)
      tb_fail($sformatf(
              "snoop of line 0x%011h sent in cycle %0d answered after %0d cycles and %0d more without an SRSP credit, bound %0d",
              line,
              env.home.snp_sent_cycle[line],
              latency,
              waited,
              cfg.snoop_bound
              ));
    return latency;
  endfunction

  task automatic lone_order_answer(bit dirty, int unsigned lead, output int unsigned latency);
    line_addr_t line[$];
    bit kind[$];
    int unsigned at;
    amu_srsp_kind_e answer;
    line.push_back(fresh_line());
    kind.push_back(dirty);
    take_order_lines(line, kind);
    wait_cycles(8);
    at = env.cycle + 8;
    if (lead != 0) send(clean_op(line[0]), at - lead);
    snoop_and_wait(line[0], at, SNP_HELD, answer);
    latency = check_order_answer(line[0], dirty);
  endtask

  // The clean snoop has `ahead` dirty snoops in the cycles before it, and an
  // op that leaves the line clean arrives `lead` cycles before it (none at 0),
  // so that its answer waits for that op. The `behind` dirty snoops follow it
  // from the next cycle, planned `gap` cycles apart, at times one more (0 is
  // as soon as a credit is held), and go out in order, later when no credit
  // is held.
  //
  // The case is reached when the clean answer is later than alone by more
  // than its SRSP credit waits, a SnpRespData went out while it waited, and a
  // younger dirty snoop had arrived by the cycle the clean answer would have
  // gone alone and was still unanswered then.
  //
  // With no op ahead every line of the round is idle, so each answer is
  // ready in its classify cycle and the answers are ready in snoop order.
  // A SnpRespData is not picked while an older SnpResp is ready (design
  // notes, Snoop answer order), so no younger SnpRespData may reach SRSP
  // ahead of the clean answer then. The round is contested when a younger
  // dirty snoop was sent before the clean answer.
  task automatic order_round(int unsigned ahead, int unsigned behind, int unsigned gap,
                             int unsigned lead, output int unsigned clean_latency,
                             output int unsigned round_worst, output bit reached,
                             output int unsigned overtaken, output bit contested);
    line_addr_t order[$];
    bit dirty[$];
    line_addr_t block = fresh_block(ahead + behind + 1);
    int unsigned t0;
    int unsigned at;
    int unsigned clean_sent;
    int unsigned clean_answer;
    int unsigned alone;
    bit younger_waiting = 1'b0;
    bit data_between = 1'b0;

    for (int unsigned i = 0; i < ahead + behind + 1; i++) begin
      order.push_back(block + i);
      dirty.push_back(i != ahead);
    end
    take_order_lines(order, dirty);
    wait_cycles(8);

    // snoops in line order
    t0 = env.cycle + 8;
    if (lead != 0) send(clean_op(order[ahead]), t0 + ahead - lead);
    at = t0;
    foreach (order[i]) begin
      env.home.snoop_at(order[i], at, SNP_HELD, 1'b0);
      if (i <= ahead) at++;
      else at += gap + ((gap != 0 && chance(25)) ? 1 : 0);
    end
    foreach (order[i]) wait_answer(order[i], t0);

    // every answer, then the clean one against the others
    round_worst = 0;
    foreach (order[i]) begin
      int unsigned latency = check_order_answer(order[i], dirty[i]);
      if (latency > round_worst) round_worst = latency;
    end
    clean_sent = env.home.snp_sent_cycle[order[ahead]];
    clean_answer = env.home.snp_answer_cycle[order[ahead]];
    clean_latency = clean_answer - clean_sent - env.home.snp_answer_waited[order[ahead]];
    alone = clean_sent + order_lone_clean[lead];
    overtaken = 0;
    contested = 1'b0;
    foreach (order[i]) begin
      int unsigned sent;
      int unsigned answer;
      if (i == ahead) continue;
      sent = env.home.snp_sent_cycle[order[i]];
      answer = env.home.snp_answer_cycle[order[i]];
      if (sent <= clean_sent) begin
        if (i > ahead) tb_fail($sformatf("snoop %0d of the round was sent before the clean one", i));
      end else begin
        if (sent <= alone && answer > alone) younger_waiting = 1'b1;
        if (answer < clean_answer) overtaken++;
        if (lead == 0 && sent < clean_answer) contested = 1'b1;
        if (lead == 0 && answer < clean_answer)
          tb_fail($sformatf(
                  "SnpRespData of line 0x%011h (snoop in cycle %0d) in cycle %0d passed the SnpResp of idle line 0x%011h (snoop in cycle %0d) in cycle %0d",
                  order[i], sent, answer, order[ahead], clean_sent, clean_answer));
      end
      if (answer >= alone && answer < clean_answer) data_between = 1'b1;
    end
    reached = clean_answer - env.home.snp_answer_waited[order[ahead]] > alone && younger_waiting &&
        data_between;
    $display(
        "INFO round %0d ahead, %0d behind %0d apart, op %0d ahead of the clean snoop: clean answer %0d cycles, worst %0d, %0d younger SnpRespData before it%s",
        ahead, behind, gap, lead, clean_latency, round_worst, overtaken,
        reached ? ", case reached" : "");
  endtask

  int unsigned order_rounds;
  int unsigned order_reached;
  int unsigned order_overtaken;
  int unsigned order_overtaken_rounds;
  int unsigned order_contested;  // rounds with no op ahead and a younger dirty snoop before the clean answer
  int unsigned order_worst;
  int unsigned order_clean_worst;
  string order_clean_worst_round = "none";

  task automatic order_sweep(string phase);
    int unsigned capacity = cfg.lines - cfg.evict_low_water - 1;
    int unsigned gaps[] = '{0, 2, 3, 4, 6};
    int unsigned leads[] = '{0, 1, 2, 3, 4, 6};
    int unsigned repeats = knob("REPEATS", 1);
    foreach (leads[l]) lone_order_answer(1'b0, leads[l], order_lone_clean[leads[l]]);
    lone_order_answer(1'b1, 0, order_lone_dirty);
    foreach (leads[l])
    $display("INFO %s: alone, a clean snoop with an op %0d cycles ahead is answered after %0d cycles",
             phase, leads[l], order_lone_clean[leads[l]]);
    $display("INFO %s: alone, a dirty snoop is answered after %0d cycles", phase, order_lone_dirty);

    for (int unsigned ahead = 1; ahead < SNP_CREDITS; ahead++) begin
      foreach (gaps[g]) begin
        foreach (leads[l]) begin
          for (int unsigned r = 0; r < repeats; r++) begin
            int unsigned behind = capacity - ahead - 1;
            int unsigned clean_latency;
            int unsigned round_worst;
            int unsigned overtaken;
            bit reached;
            bit contested;
            if (behind > 16) behind = 16;
            order_round(ahead, behind, gaps[g], leads[l], clean_latency, round_worst, reached,
                        overtaken, contested);
            order_rounds++;
            if (reached) order_reached++;
            if (contested) order_contested++;
            if (overtaken != 0) order_overtaken_rounds++;
            order_overtaken += overtaken;
            if (round_worst > order_worst) order_worst = round_worst;
            if (clean_latency > order_clean_worst) begin
              order_clean_worst = clean_latency;
              order_clean_worst_round = $sformatf(
                  "%s, %0d ahead, %0d behind %0d apart, op %0d ahead",
                  phase,
                  ahead,
                  behind,
                  gaps[g],
                  leads[l]
              );
            end
          end
        end
      end
    end
  endtask

  // The second sweep runs after a reset with two SRSP entries at the home,
  // each held 3 cycles, so answers queue for credits and leave in bursts.
  task automatic test_snoop_answer_order();
    start();
    need_snoop_credits();
    fadd_percent = 0;
    cfg.grant_latency_min = 16;
    cfg.grant_latency_max = 16;
    cfg.snoop_reuse = 0;
    order_sweep("all SRSP credits");

    wait_quiet();
    wait_home_idle();
    env.home.rx_srsp.entries = 2;
    env.home.rx_srsp.hold_min = 3;
    env.home.rx_srsp.hold_max = 3;
    unit_reset(4);
    need_snoop_credits();
    order_sweep("two SRSP entries");
    env.home.rx_srsp.hold_min = 0;

    snoop_summary();
    $display("INFO home tracker reuse %0d cycles set, %0d the least seen", cfg.snoop_reuse,
             env.home.snoop_reuse_least);
    $display(
        "INFO %0d rounds, case reached in %0d, younger SnpRespData before the clean answer in %0d (%0d answers), %0d rounds with no op ahead contested",
        order_rounds, order_reached, order_overtaken_rounds, order_overtaken, order_contested);
    $display("INFO worst snoop to answer %0d cycles, worst clean answer %0d cycles (%s)",
             order_worst, order_clean_worst, order_clean_worst_round);
    tb_measure("snoop_order_worst_cycles", $sformatf("%0d", order_worst));
    tb_measure("snoop_order_clean_cycles", $sformatf("%0d", order_clean_worst));
    if (env.home.snoop_worst > cfg.snoop_bound)
      tb_fail($sformatf(
              "snoop answered after %0d cycles, bound %0d", env.home.snoop_worst, cfg.snoop_bound));
    if (order_reached == 0)
      tb_fail("no clean answer waited out a SnpRespData with a younger dirty snoop in the unit");
    if (order_contested == 0)
      tb_fail("no younger dirty snoop was sent before the answer of an idle clean line");

    // A Snoop sent on a credit that an answer freed shows the home reusing trackers.
    if (env.home.snoop_reuse_least == '1)
      tb_fail("no Snoop was sent on a credit freed by an answer");
    finish();
  endtask
