  // FORWARD PROGRESS AT THE REQUEST COUNT BOUNDARY
  // Responses are held until the request table and the ingress FIFO are full.
  // Once they are let out, each freed table entry passes one request on, so
  // request credits come back one per cycle and two ops to the held line
  // arrive well before they are looked up. The snoop of the line moves over a
  // window around the credit of the first of them.
  //
  // With a snoop in cycle s no request credit comes back at s+3, so a count
  // up to s+3 differs from one up to s+2 only through a CREDIT_RETURN, whose
  // credit comes back sooner. Two of three rounds therefore pause the fabric
  // after the two ops and send a CREDIT_RETURN at s+1 or s+2.

  // port record since link-up, by cycle
  int unsigned req_credit_cycles[$];
  int unsigned credit_return_cycles[$];
  int unsigned request_cycles[$];

  int unsigned boundary_counted;
  int unsigned boundary_uncounted;
  int unsigned boundary_uncounted_in;  // uncounted ops performed before the release
  int unsigned boundary_pins_early;  // the op owed differs with the count a cycle early
  int unsigned boundary_pins_late;  // or a cycle late

  task automatic watch_request_port();
    forever begin
      int unsigned c;
      @(env.tick);
      c = env.cycle - 1;
      if (env.o_fab_link_up !== 1'b1) continue;
      if (env.o_fab_req_credit === 1'b1) req_credit_cycles.push_back(c);
      if (env.i_fab_req_valid === 1'b1 && env.i_fab_req_flit.opcode == OP_CREDIT_RETURN)
        credit_return_cycles.push_back(c);
      else if (env.i_fab_req_valid === 1'b1) request_cycles.push_back(c);
    end
  endtask

  // Requests counted for a snoop in cycle s from the credits up to s+last
  // less the CREDIT_RETURN flits up to s+last-1. The rule takes last = 2.
  function int unsigned requests_taken(int unsigned s, int unsigned last);
    int n = -int'(REQ_CREDITS);
    foreach (req_credit_cycles[i]) if (req_credit_cycles[i] <= s + last) n++;
    foreach (credit_return_cycles[i]) if (credit_return_cycles[i] + 1 <= s + last) n--;
    return (n > 0) ? n : 0;
  endfunction

  function int unsigned request_index(amu_op op);
    foreach (request_cycles[i]) if (request_cycles[i] == op.arrival) return i;
    tb_fail($sformatf("%s not seen on the request port", op.describe()));
    return 0;
  endfunction

  function string near_snoop(int unsigned cycles[$], int unsigned s);
    string text = "";
    foreach (cycles[i])
      if (cycles[i] + 2 >= s && cycles[i] <= s + 6)
        text = {text, (cycles[i] >= s) ? $sformatf(" s+%0d", cycles[i] - s) :
                $sformatf(" s-%0d", s - cycles[i])};
    return text;
  endfunction

  function amu_op filler_op(line_addr_t line, int unsigned i);
    return mk(OP_ADD, SIZE_8B, addr_of(line, 8 * (i % WORDS_PER_LINE)), 64'd1);
  endfunction

  // With snoop clear the round only returns the first op's credit from the
  // release. Otherwise the snoop goes out lag plus offset cycles after the
  // release, and a nonzero return_at sends the CREDIT_RETURN at s+return_at.
  task automatic boundary_round(line_addr_t filler, bit snoop, int unsigned lag, int offset,
                                int unsigned return_at, output int unsigned first_lag);
    line_addr_t line = fresh_line();
    addr_t addr = addr_of(line, 8 * $urandom_range(7));
    amu_op ops[2];
    amu_op credit_return = mk(OP_CREDIT_RETURN, SIZE_8B, addr, 64'd0);
    int unsigned released;
    int unsigned s;
    int unsigned checks_before;
    int waiting = -1;
    bit owed[3];
    bit [63:0] seen;
    bit [63:0] after[2];
    bit in_answer[2];

    // line held and clean, nothing in flight
    send(clean_op(line));
    wait_quiet();
    wait_held(line);
    wait_cycles(8);
    ops[0] = mk(OP_ADD, SIZE_8B, addr, 64'($urandom_range(999, 1)));
    ops[1] = mk(OP_ADD, SIZE_8B, addr, 64'($urandom_range(1999, 1000)));
    after[0] = guess(addr, SIZE_8B) + ops[0].flit.data;
    after[1] = after[0] + ops[1].flit.data;

    // responses held, the two ops queued behind more requests than fit
    env.sink.set_backpressure(0, 0, 0, 0);
    for (int i = 0; i < env.sink.entries + cfg.entries + 2 * REQ_CREDITS; i++)
      send(filler_op(filler, i));
    foreach (ops[i]) send(ops[i]);
    if (return_at != 0) send(credit_return);
    for (int i = 0; i < 2 * REQ_CREDITS; i++) send(filler_op(filler, i));
    need_ingress_full("boundary round", 1000);

    released = env.cycle;
    s = released + lag + offset;
    credit_return.not_before = s + return_at;
    checks_before = env.model.progress_checks;
    env.sink.set_backpressure(100, 0, 0, 0);
    if (snoop) env.home.snoop_at(line, s, SNP_HELD);
    wait_quiet();
    wait_cycles(8);
    // no CREDIT_RETURN has gone out before the measuring round
    first_lag = req_credit_cycles[REQ_CREDITS+request_index(ops[0])] - released;
    if (return_at != 0 && credit_return_cycles[$] != s + return_at)
      tb_fail($sformatf("CREDIT_RETURN planned for cycle %0d went out in cycle %0d",
                        s + return_at, credit_return_cycles[$]));
    if (!snoop) begin
      give_back(line);
      return;
    end

    wait_answer(line, s);
    if (env.home.snp_sent_cycle[line] != s)
      tb_fail($sformatf("snoop of line 0x%011h planned for cycle %0d went out in cycle %0d", line, s,
                        env.home.snp_sent_cycle[line]));
    seen = env.home.snp_answer_data[line][64*addr[LINE_OFFSET_W-1:3]+:64];
    in_answer[1] = env.home.snp_answer[line] == SRSP_SNP_RESP_DATA && seen == after[1];
    in_answer[0] = in_answer[1] || env.home.snp_answer[line] == SRSP_SNP_RESP_DATA &&
        seen == after[0];

    // the oldest op waiting at the snoop, and whether the count a cycle
    // early, the count of the rule and the count a cycle late owe it
    foreach (ops[i]) begin
      if (ops[i].arrival + 2 > s || ops[i].rsp_cycle < s) continue;
      if (waiting < 0) waiting = i;
      if (request_index(ops[i]) >= requests_taken(s, 2)) begin
        boundary_uncounted++;
        if (in_answer[i]) boundary_uncounted_in++;
      end
    end
    foreach (owed[k])
      owed[k] = waiting >= 0 && request_index(ops[waiting]) < requests_taken(s, k + 1);
    if (owed[1]) boundary_counted++;
    if (owed[0] != owed[1]) boundary_pins_early++;
    if (owed[2] != owed[1]) boundary_pins_late++;
    $display(
        "INFO snoop %0d cycles after the release, credits at%s, CREDIT_RETURN at%s: ops are requests %0d and %0d, %0d counted, answer %s",
        s - released, near_snoop(req_credit_cycles, s), near_snoop(credit_return_cycles, s),
        request_index(ops[0]), request_index(ops[1]), requests_taken(s, 2),
        srsp_name(env.home.snp_answer[line]));

    // the oldest counted op is in the snoop data
    if (owed[1] && !in_answer[waiting])
      tb_fail($sformatf(
              "%s of line 0x%011h (Snoop in cycle %0d) has word 0x%016h, missing %s, request %0d of %0d counted",
              srsp_name(env.home.snp_answer[line]), line, s, seen, ops[waiting].describe(),
              request_index(ops[waiting]), requests_taken(s, 2)));

    // the model carried an op exactly when the request credits say one is owed
    if (env.model.progress_rule && env.model.progress_checks - checks_before != int'(owed[1]))
      tb_fail($sformatf(
              "model carried %0d ops into the snoop answer of line 0x%011h (Snoop in cycle %0d), the request credits give %0d",
              env.model.progress_checks - checks_before, line, s, owed[1]));

    if (env.home.state_of(line) == HL_HELD) give_back(line);
  endtask

  task automatic test_snoop_progress_boundary();
    int unsigned repeats = knob("REPEATS", 2);
    line_addr_t filler;
    int unsigned lag;
    int unsigned unused;
    fork
      watch_request_port();
    join_none
    start();
    need_snoop_credits();
    filler = fresh_line();
    send(mk(OP_OR, SIZE_8B, addr_of(filler, 0), 64'd0));
    wait_quiet();

    boundary_round(filler, 1'b0, 0, 0, 0, lag);
    $display("INFO first op's request credit %0d cycles after the responses were let out", lag);
    for (int unsigned r = 0; r < 3 * repeats; r++)
      for (int offset = -5; offset <= 2; offset++)
        boundary_round(filler, 1'b1, lag, offset, r % 3, unused);

    snoop_summary();
    $display(
        "INFO %0d snoops had a counted op, %0d an uncounted op (%0d of those performed before the release), the count a cycle early changes what is owed in %0d and a cycle late in %0d",
        boundary_counted, boundary_uncounted, boundary_uncounted_in, boundary_pins_early,
        boundary_pins_late);
    if (boundary_counted == 0 || boundary_uncounted == 0)
      tb_fail("the sweep needs snoops with a counted op and snoops with an uncounted op");
    if (boundary_pins_early == 0 || boundary_pins_late == 0)
      tb_fail("the sweep needs snoops where the count a cycle early or late owes another op");
    finish();
  endtask
