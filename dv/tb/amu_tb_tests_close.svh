  // SNOOP CLOSE HELPERS
  // Grant latency of the lines these tests fetch, short so that a sweep of
  // many cases on fresh lines stays quick.
  localparam int unsigned CLOSE_LATENCY = 16;

  int unsigned close_misplaced;
  int unsigned close_key = 32'h8000;

  // Requests that must never share a key with another, so that a second
  // response to one of them is never taken for the answer to a later one.
  // Sources from 128 up are left alone by mk().
  function amu_op keyed(amu_op op);
    if (close_key > 32'hFFFF) tb_fail("no unused source and transaction id left");
    op.auto_txn = 1'b0;
    {op.flit.src, op.flit.txn} = 16'(close_key);
    close_key++;
    return op;
  endfunction

  task automatic warm_line(line_addr_t line);
    amu_op op = mk(OP_OR, SIZE_8B, addr_of(line, 56), 64'd0);
    send(op);
    wait_response(op);
    wait_held(line);
    wait_cycles(8);
  endtask

  // Gives a held line back with a snoop, so that a sweep of many cases never
  // fills the store and the evictor never takes a line that a case snoops.
  task automatic release_line(line_addr_t line);
    amu_srsp_kind_e kind;
    wait_quiet();
    if (env.home.state_of(line) != HL_HELD) return;
    wait_held(line);
    snoop_and_wait(line, env.cycle + 1, SNP_HELD, kind);
  endtask

  task automatic wait_grant(line_addr_t line, output int unsigned cycle,
                            input int unsigned timeout = 5000);
    int unsigned start = env.cycle;
    while (!env.home.grant_cycle.exists(line)) begin
      @(env.tick);
      if (env.cycle > start + timeout)
        tb_fail($sformatf("no Grant for line 0x%011h after %0d cycles", line, timeout));
    end
    cycle = env.home.grant_cycle[line];
  endtask

  function int unsigned answered_before(amu_op ops[$], int unsigned cycle);
    int unsigned count = 0;
    foreach (ops[i]) if (ops[i].rsp_cycle < cycle) count++;
    return count;
  endfunction

  // Ends a close test with every line read back, then drains the unit so
  // that the home memory of every line is compared with the model.
  task automatic close_finish();
    wait_quiet();
    read_back();
    wait_home_idle();
    env.home.end_check(env.cycle);
    if (close_misplaced != 0)
      tb_fail($sformatf("%0d requests or snoops could not be placed in their cycle", close_misplaced
              ));
    if (!protocol_errors_sent && env.home.snoop_by_state[HL_FETCH] == 0)
      reg_expect(REG_ERR_STATUS, 32'h1 << ERR_BIT_PROTOCOL, 32'h0,
                 "ERR_STATUS.PROTOCOL at the end of a run that kept the protocol");
    if (env.model.answered != env.model.sent)
      tb_fail($sformatf(
              "%0d responses to %0d requests", env.model.answered, env.model.sent));
    drain_to_done(test_name);
    $display(
        "INFO %0d requests answered, %0d ReadUnique, %0d grants, %0d WriteBack, %0d Evict, %0d releases checked, home memory compared after the drain",
        env.model.answered, env.home.ru_count, env.home.grant_count, env.home.writeback_count,
        env.home.evict_count, env.model.wb_checks);
  endtask

  // STREAM OVER A FILL, SNOOP SWEPT FROM THE GRANT
  // The ops reach a line being fetched at one per cycle, so every op after
  // the fill head waits on the chain and issues through the pick. Once the
  // fill is written the chain issues one op per cycle, and an op is picked,
  // held in P2 and in E1 in three cycles running. The snoop lookup follows
  // the snoop's arrival by a fixed number of cycles, so moving the snoop one
  // cycle at a time from the first cycle after our GrantAck to past the end
  // of the chain lands its close on the pick, the P2 cycle and the E1 cycle
  // of the fill head and of every op behind it, with the chain at many
  // entries, at one and empty. The longest stream is still arriving when the
  // snoop comes.
  task automatic cold_stream_case(int unsigned count, int unsigned offset, output int unsigned seen,
                                  output int unsigned early);
    line_addr_t line = fresh_line();
    amu_op ops[$];
    int unsigned t0 = env.cycle + 2;
    int unsigned grant;
    env.home.line_latency[line] = CLOSE_LATENCY;
    env.home.snoop_on_grant[line] = offset;
    for (int unsigned i = 0; i < count; i++) begin
      amu_op op = random_op(line, 70);
      ops.push_back(op);
      send(op, t0 + i);
    end
    wait_grant(line, grant);
    wait_quiet();
    wait_answer(line, grant);
    seen = env.home.snp_sent_cycle[line] - grant;
    early = answered_before(ops, env.home.snp_answer_cycle[line]);
    release_line(line);
  endtask

  // A held line gets one op while another line's chain keeps P2 busy, so the
  // op waits on a one-entry chain. The snoop is swept around its arrival.
  task automatic busy_line_case(int offset, output int unsigned early);
    line_addr_t line = fresh_line();
    line_addr_t busy = fresh_line();
    int unsigned chain = (cfg.entries > 32) ? 16 : cfg.entries / 2;
    int unsigned t0;
    int unsigned ru;
    int unsigned at;
    amu_op op;
    warm_line(line);
    env.home.line_latency[busy] = CLOSE_LATENCY;
    t0 = env.cycle + 2;
    for (int unsigned i = 0; i < chain; i++) send(random_op(busy, 70), t0 + i);
    wait_ru(busy, ru);
    at = ru + CLOSE_LATENCY + 10;
    op = mk(OP_ADD, SIZE_8B, addr_of(line, 8 * (offset & 7)), 64'd1);
    send(op, at);
    env.home.snoop_at(line, at + offset, SNP_HELD);
    wait_quiet();
    wait_answer(line, at + offset);
    if (op.arrival != at) close_misplaced++;
    if (env.home.snp_sent_cycle[line] != at + offset) close_misplaced++;
    early = op.rsp_cycle < env.home.snp_answer_cycle[line];
    release_line(line);
    release_line(busy);
  endtask

  task automatic test_close_stream_sweep();
    int unsigned lengths[3] = '{2, 8, 48};
    int unsigned reach[3] = '{16, 26, 40};
    int unsigned cases = 0;
    start();
    need_snoop_credits();
    fadd_percent = 0;
    cfg.grant_latency_min = CLOSE_LATENCY;
    cfg.grant_latency_max = CLOSE_LATENCY;
    for (int shape = 0; shape < 3; shape++) begin
      string row = "";
      int unsigned previous = 0;
      for (int unsigned offset = 1; offset <= reach[shape]; offset++) begin
        int unsigned seen;
        int unsigned early;
        cold_stream_case(lengths[shape], offset, seen, early);
        row = {row, $sformatf(" %0d:%0d", seen, early)};
        if (offset > 1 && seen > previous + 1)
          tb_fail($sformatf(
                  "stream of %0d ops: snoops went out %0d and %0d cycles after the Grant, a cycle was skipped",
                  lengths[shape],
                  previous,
                  seen
                  ));
        previous = seen;
        cases++;
      end
      $display(
          "INFO stream of %0d ops to a cold line, snoop cycle after the Grant : ops answered before the snoop answer:%s",
          lengths[shape], row);
    end

    begin
      string row = "";
      for (int offset = -4; offset <= 8; offset++) begin
        int unsigned early;
        busy_line_case(offset, early);
        row = {row, $sformatf(" %0d:%0d", offset, early)};
        cases++;
      end
      $display(
          "INFO one op on a held line beside a busy chain, snoop offset from its arrival : answered before the snoop answer:%s",
          row);
    end
    snoop_summary();
    $display("INFO %0d cases, one snoop each", cases);
    if (env.model.progress_rule && env.model.progress_checks == 0)
      tb_fail("no snoop answer had to carry a waiting op");
    close_finish();
  endtask

  // OP HELD IN P2 BEHIND AN FP ADD
  // An integer op to the lane of an FP add still in the adder waits, while
  // ops behind it keep its line picked every cycle. The held op must come
  // back first. Every op of a trial has one source, so same-source,
  // same-address order is checked with arrival order. Half the trials also
  // place a snoop at an offset swept from -4 to +8 cycles of the first op.
  function void fp_hold_ops(int unsigned pattern, line_addr_t line, ref amu_op ops[$]);
    addr_t lane = addr_of(line, 4 * $urandom_range(15));
    addr_t other = addr_of(line, 8 * ((lane[5:3] + 1 + $urandom_range(6)) % 8));
    case (pattern)
      0: begin
        ops.push_back(fadd_at(lane, 1'b0));
        ops.push_back(mk(OP_ADD, SIZE_4B, lane, 64'd1));
        for (int i = 0; i < 3; i++) ops.push_back(mk(OP_ADD, SIZE_8B, other, 64'd2));
      end
      1: begin
        ops.push_back(fadd_at(lane, 1'b0));
        ops.push_back(mk(OP_SWAP, SIZE_4B, lane, 64'h3F80_0000));
        ops.push_back(fadd_at(lane, 1'b0));
        ops.push_back(mk(OP_CAS, SIZE_4B, lane, rand64(), guess(lane, SIZE_4B)));
        ops.push_back(mk(OP_XOR, SIZE_8B, other, rand64()));
        ops.push_back(mk(OP_ADD, SIZE_4B, lane, 64'd5));
      end
      2: begin
        ops.push_back(fadd_at(lane + 2, 1'b1));
        ops.push_back(mk(OP_ADD, SIZE_8B, {lane[ADDR_W-1:3], 3'b000}, 64'h1_0001));
        ops.push_back(mk(OP_OR, SIZE_8B, other, rand64()));
        ops.push_back(fadd_at(lane, 1'b1));
        ops.push_back(mk(OP_UMAX, SIZE_4B, lane, rand64()));
      end
      3: begin
        for (int i = 0; i < 3; i++) ops.push_back(fadd_at(lane, 1'b0));
        ops.push_back(mk(OP_ADD, SIZE_4B, lane, 64'd7));
        ops.push_back(mk(OP_ADD, SIZE_4B, lane, 64'd9));
      end
      4: begin
        ops.push_back(fadd_at(lane, 1'b0));
        ops.push_back(mk(OP_ADD, SIZE_8B, other, 64'd1));
        ops.push_back(mk(OP_ADD, SIZE_8B, other, 64'd1));
        ops.push_back(mk(OP_SMAX, SIZE_4B, lane, rand64()));
        ops.push_back(mk(OP_ADD, SIZE_8B, other, 64'd1));
      end
      5: begin
        ops.push_back(fadd_at(lane, 1'b0));
        ops.push_back(mk(OP_ADD, SIZE_4B, lane, 64'd1));
      end
      default: begin
        for (int i = 0; i < 8; i++)
        ops.push_back(chance(40) ? fadd_at(lane, 1'b0) : (chance(50) ? mk(
            OP_ADD, SIZE_4B, lane, 64'd3
        ) : random_op_words(
            line, 8, 60
        )));
      end
    endcase
  endfunction

  localparam int unsigned FP_HOLD_PATTERNS = 7;

  task automatic test_close_fp_hold();
    int unsigned offsets = 13;
    int unsigned with_snoop = 0;
    int unsigned in_flight = 0;
    if (!cfg.fp_en) tb_fail("close_fp_hold needs a build with FP_EN=1");
    start();
    need_snoop_credits();
    cfg.grant_latency_min = CLOSE_LATENCY;
    cfg.grant_latency_max = CLOSE_LATENCY;
    for (int unsigned pattern = 0; pattern < FP_HOLD_PATTERNS; pattern++) begin
      for (int unsigned trial = 0; trial < 2 * offsets; trial++) begin
        line_addr_t line = fresh_line();
        amu_op ops[$];
        int src = 128 + $urandom_range(127);
        int offset = -4 + int'(trial / 2);
        int unsigned t0;
        warm_line(line);
        fp_hold_ops(pattern, line, ops);
        t0 = env.cycle + 6;
        foreach (ops[i]) begin
          ops[i].flit.src = src_t'(src);
          send(ops[i], t0 + i);
        end
        if (trial[0]) begin
          env.home.snoop_at(line, t0 + offset, SNP_HELD);
          with_snoop++;
        end
        wait_quiet();
        foreach (ops[i]) begin
          if (ops[i].arrival != t0 + i) close_misplaced++;
          if (trial[0] && ops[i].arrival < t0 + offset && ops[i].rsp_cycle >= t0 + offset)
            in_flight++;
        end
        if (trial[0]) begin
          wait_answer(line, t0 + offset);
          if (env.home.snp_sent_cycle[line] != t0 + offset) close_misplaced++;
        end
        release_line(line);
      end
    end
    snoop_summary();
    $display(
        "INFO %0d trials of %0d patterns, %0d with a snoop, %0d ops had no response when their snoop arrived",
        FP_HOLD_PATTERNS * 2 * offsets, FP_HOLD_PATTERNS, with_snoop, in_flight);
    if (in_flight == 0) tb_fail("no snoop arrived with an op in flight");
    close_finish();
  endtask

  // SNOOP AT EVERY OFFSET FROM THE GRANT
  // The head op of the fill writes word 7, and no other op of the case writes
  // it, so the snoop data must hold the head op's result there whatever else
  // is performed before the release.
  localparam int unsigned GRANT_VARIANTS = 5;
  localparam int unsigned GRANT_REACH = 30;

  task automatic grant_case(int unsigned variant, int unsigned offset, output int unsigned seen,
                            output bit head_first);
    line_addr_t line = fresh_line();
    addr_t word7 = addr_of(line, 56);
    bit [LINE_W-1:0] granted = env.mem.get(line);
    bit [63:0] initial_word = granted[64*7+:64];
    bit [63:0] operand = rand64();
    bit [63:0] expect_word;
    bit expect_dirty = 1'b1;
    amu_op head;
    amu_op ops[$];
    int unsigned t0 = env.cycle + 2;
    int unsigned ru;
    int unsigned grant;
    env.home.line_latency[line] = CLOSE_LATENCY;
    env.home.snoop_on_grant[line] = offset;
    case (variant)
      3: begin
        head = mk(OP_CAS, SIZE_8B, word7, operand, ~initial_word);
        expect_word = initial_word;
        expect_dirty = 1'b0;
      end
      4: begin
        head = fadd_op(word7, 1'b0, fp_operand(1'b0, initial_word[31:0]));
        expect_word = {initial_word[63:32], amu_ref_fadd(1'b0, initial_word[31:0], head.flit.data[31:0])};
      end
      default: begin
        head = mk(OP_ADD, SIZE_8B, word7, operand);
        expect_word = initial_word + operand;
      end
    endcase
    send(head, t0);
    ops.push_back(head);
    case (variant)
      1, 4: for (int i = 1; i <= 3; i++) ops.push_back(random_op_words(line, 7, 60));
      3: ops.push_back(random_op_words(line, 7, 60));
      default: ;
    endcase
    for (int i = 1; i < ops.size(); i++) send(ops[i], t0 + i);
    if (variant == 2) begin
      wait_ru(line, ru);
      for (int i = -2; i <= 4; i++) begin
        amu_op op = random_op_words(line, 7, 60);
        ops.push_back(op);
        send(op, ru + CLOSE_LATENCY + i);
      end
    end
    wait_grant(line, grant);
    wait_quiet();
    wait_answer(line, grant);
    seen = env.home.snp_sent_cycle[line] - grant;
    head_first = head.rsp_cycle < env.home.snp_answer_cycle[line];

    // the head op's result is in the snoop data
    if (expect_dirty && env.home.snp_answer[line] != SRSP_SNP_RESP_DATA)
      tb_fail($sformatf(
              "%s for line 0x%011h whose fill head %s wrote",
              srsp_name(
                  env.home.snp_answer[line]
              ),
              line,
              head.describe()
              ));
    if (env.home.snp_answer[line] == SRSP_SNP_RESP_DATA &&
        env.home.snp_answer_data[line][64*7+:64] != expect_word)
      tb_fail($sformatf(
              "snoop data of line 0x%011h holds 0x%016h in word 7, expected 0x%016h after the fill head %s (snoop %0d cycles after the Grant)",
              line,
              env.home.snp_answer_data[line][64*7+:64],
              expect_word,
              head.describe(),
              seen
              ));
    release_line(line);
  endtask

  task automatic test_close_after_grant();
    int unsigned head_late = 0;
    int unsigned cases = 0;
    start();
    need_snoop_credits();
    fadd_percent = 0;
    cfg.grant_latency_min = CLOSE_LATENCY;
    cfg.grant_latency_max = CLOSE_LATENCY;
    for (int unsigned variant = 0; variant < GRANT_VARIANTS; variant++) begin
      string row = "";
      int unsigned first = GRANT_REACH + 1;
      int unsigned previous = 0;
      if (variant == 4 && !cfg.fp_en) continue;
      for (int unsigned offset = 1; offset <= GRANT_REACH; offset++) begin
        int unsigned seen;
        bit head_first;
        grant_case(variant, offset, seen, head_first);
        if (seen < first) first = seen;
        if (offset > 1 && seen > previous + 1)
          tb_fail($sformatf(
                  "variant %0d: snoops went out %0d and %0d cycles after the Grant, a cycle was skipped",
                  variant,
                  previous,
                  seen
                  ));
        previous = seen;
        if (!head_first) head_late++;
        row = {row, $sformatf(" %0d", seen)};
        if (!head_first) row = {row, "*"};
        cases++;
      end
      $display(
          "INFO variant %0d, snoop cycles after the Grant (* head op answered after the snoop answer):%s",
          variant, row);
      $display("INFO variant %0d: every offset from %0d to %0d cycles after the Grant", variant,
               first, previous);
    end
    snoop_summary();
    $display("INFO %0d cases, %0d fill heads answered after the snoop answer", cases, head_late);
    if (env.model.progress_rule && env.model.progress_checks == 0)
      tb_fail("no snoop answer had to carry a waiting op");
    close_finish();
  endtask

  // SMALL LINE STORE UNDER EVICTION AND SNOOPS
  // Three times as many lines as the store holds, bursts to one line at one
  // op per cycle, and snoops of every kind, with the design's assertions on.
  task automatic test_close_small_random();
    int unsigned total = knob("OPS", 6000);
    int unsigned pool = cfg.lines * 3;
    int unsigned bursts = 0;
    line_addr_t base;
    start();
    need_snoop_credits();
    cfg.grant_latency_min = 4;
    cfg.grant_latency_max = 40;
    cfg.wback_latency_min = 4;
    cfg.wback_latency_max = 60;
    cfg.snoop_permille = knob("SNOOP_PERMILLE", 80);
    cfg.snoop_free_percent = 5;
    cfg.snoop_wb_percent = 10;
    cfg.snoop_idle_percent = 20;
    cfg.snoop_on_ack_permille = 300;
    cfg.snoop_on_wb_percent = 10;
    cfg.home_entry_hold_min = 1;
    cfg.home_entry_hold_max = 4;
    cfg.sources = 8;
    env.home.unused_base = fresh_block(4096);
    env.home.unused_valid = 1'b1;
    base = fresh_block(pool);
    for (int unsigned i = 0; i < total;) begin
      line_addr_t line = base + $urandom_range(pool - 1);
      wait_queue_below(12);
      if (chance(15)) begin
        int unsigned n = urange(4, 12);
        int unsigned at = env.cycle + 1;
        if (env.drv.queue.size() > 0 && env.drv.queue[$].not_before > at)
          at = env.drv.queue[$].not_before;
        for (int unsigned k = 0; k < n; k++) send(random_op(line, 70), at + k);
        bursts++;
        i += n;
      end else begin
        send(random_op(line, 60), chance(20) ? env.cycle + urange(1, 20) : 0);
        i++;
      end
    end
    wait_quiet(400000);
    cfg.snoop_permille = 0;
    cfg.snoop_on_ack_permille = 0;
    cfg.snoop_on_wb_percent = 0;
    wait_home_idle();
    snoop_summary();
    $display("INFO %0d ops over %0d lines, %0d bursts", total, pool, bursts);
    if (env.home.writeback_count + env.home.evict_count < 200)
      tb_fail($sformatf(
              "only %0d lines given back, eviction not exercised",
              env.home.writeback_count + env.home.evict_count
              ));
    if (env.home.snoop_by_state[HL_HELD] < 100)
      tb_fail($sformatf("only %0d snoops found a held line", env.home.snoop_by_state[HL_HELD]));
    close_finish();
  endtask

  // ONE-ENTRY CHAIN, THEN NOTHING, THEN ANOTHER REQUEST
  // The op on a one-entry chain must be performed once. Each case has the
  // op X (ADD 1) and a later ADD to the same word whose old value shows how
  // often X was applied. Every request has a key of its own, so a second
  // response to X cannot pass as an answer to anything else.
  task automatic one_entry_case(int unsigned shape, int unsigned gap);
    line_addr_t line = fresh_line();
    addr_t addr = addr_of(line, 8 * (gap % 7));
    amu_op x = keyed(mk(OP_ADD, SIZE_8B, addr, 64'd1));
    amu_op later = keyed(mk(OP_ADD, SIZE_8B, addr, 64'd16));
    amu_op head;
    line_addr_t busy;
    bit busy_used = 1'b0;
    bit [63:0] old_word;
    bit [LINE_W-1:0] granted;
    int unsigned ru;
    int unsigned at;
    int unsigned t0;
    case (shape)
      // behind the fill head
      0: begin
        env.home.line_latency[line] = CLOSE_LATENCY;
        granted = env.mem.get(line);
        old_word = granted[64*(gap%7)+:64];
        head = keyed(mk(OP_OR, SIZE_8B, addr_of(line, 56), 64'd0));
        t0 = env.cycle + 2;
        send(head, t0);
        send(x, t0 + 1);
        wait_ru(line, ru);
        at = ru + CLOSE_LATENCY + gap;
      end
      // behind an FP add to its own word, which holds it at issue
      1: begin
        warm_line(line);
        head = keyed(fadd_at(addr, 1'b0));
        t0 = env.cycle + 2;
        send(head, t0);
        old_word = guess(addr, SIZE_8B);
        send(x, t0 + 1);
        at = t0 + 2 + gap;
      end
      // beside another line's chain in P2
      default: begin
        int unsigned chain = (cfg.entries > 32) ? 16 : cfg.entries / 2;
        busy = fresh_line();
        warm_line(line);
        old_word = guess(addr, SIZE_8B);
        env.home.line_latency[busy] = CLOSE_LATENCY;
        t0 = env.cycle + 2;
        for (int unsigned i = 0; i < chain; i++) send(keyed(random_op(busy, 70)), t0 + i);
        wait_ru(busy, ru);
        t0 = ru + CLOSE_LATENCY + 10;
        busy_used = 1'b1;
        send(x, t0);
        at = t0 + 1 + gap;
      end
    endcase
    send(later, at);
    wait_quiet();
    if (later.arrival != at || x.arrival < t0) close_misplaced++;
    if (x.rsp.status != ST_OK || x.rsp.data != old_word)
      tb_fail($sformatf(
              "%s answered %s data 0x%016h, expected OK data 0x%016h",
              x.describe(),
              status_name(
                  x.rsp.status
              ),
              x.rsp.data,
              old_word
              ));
    if (later.rsp.status != ST_OK || later.rsp.data != old_word + 64'd1)
      tb_fail($sformatf(
              "%s answered %s data 0x%016h, expected OK data 0x%016h after one ADD 1 (shape %0d, gap %0d)",
              later.describe(),
              status_name(
                  later.rsp.status
              ),
              later.rsp.data,
              old_word + 64'd1,
              shape,
              gap
              ));
    release_line(line);
    if (busy_used) release_line(busy);
  endtask

  task automatic test_close_one_entry();
    int unsigned shapes = cfg.fp_en ? 3 : 2;
    int unsigned cases = 0;
    int unsigned sent_before;
    start();
    fadd_percent = 0;
    cfg.grant_latency_min = CLOSE_LATENCY;
    cfg.grant_latency_max = CLOSE_LATENCY;
    for (int unsigned shape = 0; shape < 3; shape++) begin
      if (shape == 1 && !cfg.fp_en) continue;
      for (int unsigned gap = 0; gap <= 20; gap++) begin
        one_entry_case(shape, gap);
        cases++;
      end
    end
    wait_cycles(40);
    $display("INFO %0d one-entry cases in %0d shapes, %0d requests, %0d responses", cases, shapes,
             env.model.sent, env.model.answered);
    if (env.sink.received != env.model.sent)
      tb_fail($sformatf(
              "%0d responses seen at the port for %0d requests", env.sink.received, env.model.sent));
    close_finish();
  endtask

  // SNOOPS UNDER CONTENTION
  // Four snoops of held lines with ops arriving, while eight fills arrive in
  // eight cycles running with chains of their own, so snoops and fills share
  // the top issue priority. A chain of 40 ops on another line issues one op
  // per cycle meanwhile, so E1 reads the line store in every cycle and the
  // release reads must wait for a free one. The snoops are placed from 14
  // cycles before the first Grant to 16 after it, 1, 2 or 4 cycles apart, so
  // that some answers meet the GrantAcks of the fills on SRSP.
  //
  // In the first sweep each snooped line gets six ops spread over the round.
  // In the second its ops arrive just ahead of its snoop (lead cycles), while
  // the busy chain keeps them off the fast path, so the snoop finds ops
  // waiting and none in flight and must push the oldest through first.
  task automatic contended_round(int delta, int unsigned spacing, int unsigned lead,
                                 int unsigned burst, output int unsigned round_worst);
    int unsigned fill_latency = 30;
    int unsigned fills = (cfg.fetch_slots < cfg.gnt_credits) ? cfg.fetch_slots : cfg.gnt_credits;
    line_addr_t snooped[4];
    line_addr_t fill_base = fresh_block(fills);
    line_addr_t stream = fresh_line();
    int unsigned t0;
    int unsigned ru;
    int unsigned grant;
    int unsigned first_op;
    round_worst = 0;
    for (int j = 0; j < 4; j++) begin
      snooped[j] = fresh_line();
      send(mk(OP_OR, SIZE_8B, addr_of(snooped[j], 56), 64'd0));
    end
    wait_quiet();
    for (int j = 0; j < 4; j++) wait_held(snooped[j]);

    // a chain whose fill lands just before the others
    t0 = env.cycle + 2;
    env.home.line_latency[stream] = fill_latency + 27;
    for (int unsigned i = 0; i < 40; i++) send(random_op(stream, 60), t0 + i);

    // fills, first ops first so the ReadUniques go out in consecutive cycles
    t0 += 40;
    for (int unsigned i = 0; i < fills; i++) begin
      env.home.line_latency[fill_base+i] = fill_latency;
      send(random_op(fill_base + i, 60), t0 + i);
    end
    for (int unsigned i = 0; i < fills; i++) send(random_op(fill_base + i, 60), t0 + fills + i);
    wait_ru(fill_base, ru);
    grant = ru + fill_latency;

    // ops to the snooped lines, then the snoops
    if (lead == 0) begin
      first_op = grant + delta - 8;
      if (first_op < t0 + 2 * fills) first_op = t0 + 2 * fills;
      for (int k = 0; k < 6; k++)
      for (int j = 0; j < 4; j++) send(random_op(snooped[j], 60), first_op + 4 * k + j);
    end else begin
      for (int k = int'(burst) - 1; k >= 0; k--)
      for (int j = 0; j < 4; j++)
      send(random_op(snooped[j], 60), grant + delta - lead - 4 * k + j);
    end
    for (int j = 0; j < 4; j++) env.home.snoop_at(snooped[j], grant + delta + j * spacing, SNP_HELD);
    wait_quiet();
    for (int j = 0; j < 4; j++) begin
      int unsigned latency;
      wait_answer(snooped[j], grant + delta);
      if (env.home.snp_sent_cycle[snooped[j]] != grant + delta + j * spacing) close_misplaced++;
      latency = env.home.snp_answer_cycle[snooped[j]] - env.home.snp_sent_cycle[snooped[j]];
      if (latency > round_worst) round_worst = latency;
    end
    for (int j = 0; j < 4; j++) release_line(snooped[j]);
    for (int unsigned i = 0; i < fills; i++) release_line(fill_base + i);
    release_line(stream);
  endtask

  // The sweep sends no hits, so its watchdog is 32 cycles, well inside the
  // Snoops bound. The worst is then held to the Snoops bound.
  task automatic test_close_snoop_contended();
    int unsigned bound = cfg.snoop_bound;
    int unsigned worst = 0;
    string worst_round = "none";
    int unsigned rounds = 0;
    int unsigned progress_before;
    start();
    need_snoop_credits();
    cfg.snoop_bound = 32;
    fadd_percent = 0;
    cfg.grant_latency_min = CLOSE_LATENCY;
    cfg.grant_latency_max = CLOSE_LATENCY;
    for (int unsigned spacing = 1; spacing <= 4; spacing *= 2) begin
      for (int delta = -14; delta <= 16; delta++) begin
        int unsigned round_worst;
        contended_round(delta, spacing, 0, 0, round_worst);
        if (round_worst > worst) begin
          worst = round_worst;
          worst_round = $sformatf("spread ops, snoops %0d cycles from the first Grant, %0d apart",
                                  delta, spacing);
        end
        rounds++;
      end
    end
    progress_before = env.model.progress_checks;
    for (int unsigned lead = 2; lead <= 4; lead++) begin
      for (int unsigned burst = 1; burst <= 3; burst++) begin
        for (int delta = -10; delta <= 12; delta += 2) begin
          int unsigned round_worst;
          contended_round(delta, 1, lead, burst, round_worst);
          if (round_worst > worst) begin
            worst = round_worst;
            worst_round = $sformatf(
                "%0d ops %0d cycles ahead of each snoop, snoops %0d cycles from the first Grant",
                burst,
                lead,
                delta
            );
          end
          rounds++;
        end
      end
    end
    snoop_summary();
    $display("INFO %0d rounds, worst snoop to answer %0d cycles (%s)", rounds, worst, worst_round);
    $display("INFO %0d snoop answers of the second sweep had to carry a waiting op",
             env.model.progress_checks - progress_before);
    tb_measure("snoop_contended_worst_cycles", $sformatf("%0d", env.home.snoop_worst));
    cfg.snoop_bound = bound;
    if (env.home.snoop_worst > bound)
      tb_fail($sformatf(
              "snoop answered after %0d cycles under contention, bound %0d",
              env.home.snoop_worst,
              bound
              ));
    if (env.model.progress_rule && env.model.progress_checks == progress_before)
      tb_fail("no snoop of the second sweep found ops waiting");
    close_finish();
  endtask

  // STATUS.IDLE WITH HELD LINES AND WITH A WRITEBACK OUTSTANDING
  // Held lines do not count. A line given back does, even with the request
  // table empty. Each read comes long after the last event, since the
  // register's delay is not specified.
  task automatic test_close_idle_status();
    int unsigned given_back = 0;
    line_addr_t watched;
    start();
    need_snoop_credits();
    fadd_percent = 0;
    cfg.grant_latency_min = CLOSE_LATENCY;
    cfg.grant_latency_max = CLOSE_LATENCY;

    // one ADD to a cold line, the line stays held
    for (int variant = 0; variant < 4; variant++) begin
      line_addr_t line = fresh_line();
      amu_srsp_kind_e kind;
      case (variant)
        0: send(mk(OP_ADD, SIZE_8B, addr_of(line, 0), 64'd1));
        1: for (int i = 0; i < 3; i++) send(mk(OP_ADD, SIZE_8B, addr_of(line, 8 * i), 64'd1));
        2: begin
          send(mk(OP_ADD, SIZE_8B, addr_of(line, 0), 64'd1));
          wait_quiet();
          wait_held(line);
          env.home.snoop_at(line, env.cycle + 2, SNP_HELD);
          wait_answer(line, env.cycle);
          send(mk(OP_ADD, SIZE_8B, addr_of(line, 8), 64'd1));
        end
        default:
        if (cfg.fp_en) send(fadd_at(addr_of(line, 4), 1'b0));
        else send(mk(OP_XOR, SIZE_4B, addr_of(line, 4), rand64()));
      endcase
      wait_quiet();
      wait_home_idle();
      wait_cycles(64);
      if (env.home.state_of(line) != HL_HELD) tb_fail($sformatf("line 0x%011h not held", line));
      reg_expect(REG_STATUS, 32'h2, 32'h2,
                 $sformatf("STATUS.IDLE 64 cycles after the last response, lines held (case %0d)",
                           variant));
    end

    // a WriteBack or Evict outstanding with the table empty
    cfg.wback_latency_min = 800;
    cfg.wback_latency_max = 800;
    begin
      line_addr_t block = fresh_block(cfg.lines * 2);
      for (int unsigned i = 0; i < cfg.lines * 2; i++) begin
        if (env.home.writeback_count + env.home.evict_count > 0) break;
        wait_queue_below(8);
        send(mk(OP_ADD, SIZE_8B, addr_of(block + i, 0), 64'd1));
      end
    end
    wait_quiet();
    wait_cycles(64);
    foreach (env.home.line_state[l]) begin
      if (env.home.line_state[l] == HL_WB) begin
        if (given_back == 0) watched = l;
        given_back++;
      end
    end
    if (given_back == 0) tb_fail("no line being given back with the request table empty");
    reg_expect(REG_STATUS, 32'h2, 32'h0,
               $sformatf("STATUS.IDLE with %0d lines being given back and no request outstanding",
                         given_back));
    if (env.home.state_of(watched) != HL_WB)
      tb_fail("the WbAck came before the STATUS read ended, so the read proves nothing");
    if (env.model.outstanding.size() != 0) tb_fail("a request was outstanding at the STATUS read");
    wait_home_idle();
    wait_cycles(64);
    reg_expect(REG_STATUS, 32'h2, 32'h2, "STATUS.IDLE 64 cycles after the last WbAck");
    $display("INFO %0d lines were being given back at the STATUS read", given_back);
    cfg.wback_latency_min = 60;
    cfg.wback_latency_max = 60;
    close_finish();
  endtask
