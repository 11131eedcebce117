  // REQUESTERS' OBLIGATIONS
  // A REQ or WB flit has been accepted once its credit is back
  task automatic wait_taken(hn_node n);
    int unsigned start = env.cycle;
    while (n.req_q.size() > 0 || n.wb_q.size() > 0 || env.req_credits.held != REQ_CREDITS ||
           env.wb_credits.held != WB_CREDITS) begin
      if (env.cycle - start > 2_000) tb_fail($sformatf("node %0d: flit not accepted: %s", n.id, env.summary()));
      @(env.tick);
    end
  endtask

  task automatic expect_no_error(string what);
    bit [31:0] status;
    bit [31:0] capture0;
    bit [31:0] capture1;
    cycles(20);
    reg_read(HN_REG_ERR_STATUS, status);
    reg_read(HN_REG_ERR_CAPTURE0, capture0);
    if (status != 0 || capture0[31]) begin
      reg_read(HN_REG_ERR_CAPTURE1, capture1);
      tb_fail($sformatf("%s: ERR_STATUS 0x%02h, capture valid %0d bit %0d opcode 0x%0h node %0d line[31:0] %0h",
                        what, status, capture0[31], capture0[23:20], capture0[19:16], capture0[7:0], capture1));
    end
    if (env.o_irq !== 1'b0) tb_fail({what, ": irq_o high with ERR_STATUS clear"});
  endtask

  // A holds the line Unique and dirty, and its WriteBack is accepted after B's
  // ReadShared and C's ReadUnique of the line. Setup 0 sends the WriteBack while
  // A holds back its answer to B's SnpShared, setup 1 while A holds back the
  // GrantAck of its own ReadUnique.
  task automatic writeback_behind_requests(hn_node a, hn_node b, hn_node c, line_addr_t line, int unsigned setup,
                                           int unsigned delay);
    int unsigned start;
    if (setup == 0) begin
      make_unique(a, line, 1'b1);
      a.snoop_delay_min = delay;
      a.snoop_delay_max = delay;
      log_start();
      b.request(2'(REQ_READ_SHARED), line);
      start = env.cycle;
      while (!a.snoop_due.exists(line)) begin
        if (env.cycle - start > 2_000) tb_fail("setup: the owner was never snooped for the ReadShared");
        @(env.tick);
      end
      c.request(2'(REQ_READ_UNIQUE), line);
      wait_taken(c);
      if (!a.snoop_due.exists(line) || a.snoop_queued[line]) tb_fail("setup: the owner answered before its WriteBack");
    end else begin
      int unsigned grants = a.grants;
      gack_delay(a, delay);
      log_start();
      a.request(2'(REQ_READ_UNIQUE), line);
      wait_grant(a, grants);
      a.write(line);
      b.request(2'(REQ_READ_SHARED), line);
      wait_taken(b);
      c.request(2'(REQ_READ_UNIQUE), line);
      wait_taken(c);
      if (!a.gack_due.exists(line) || a.gack_queued[line]) tb_fail("setup: the owner's GrantAck went before its WriteBack");
    end
    a.write_back(line);
  endtask

  function void restore_delays(hn_node list[$]);
    foreach (list[i]) begin
      list[i].snoop_delay_min = 1;
      list[i].snoop_delay_max = 6;
      list[i].gack_delay_min = 0;
      list[i].gack_delay_max = 3;
    end
  endfunction

  // A's WriteBack waits while B's ReadShared and C's ReadUnique snoop it, and
  // A gives the WriteBack's data with both answers. Neither is an error.
  task automatic test_snoop_data_while_writeback_waits();
    bit watching = 1'b1;
    bit irq_high = 1'b0;
    reg_write(HN_REG_ERR_IRQ_EN, 32'h1F);
    fork
      while (watching) begin
        @(env.tick);
        if (env.o_irq !== 1'b0) irq_high = 1'b1;
      end
    join_none

    for (int round = 0; round < 8; round++) begin
      hn_node a = round % 4 == 3 ? amu(4) : core(1);
      hn_node b = core(2);
      hn_node c = round % 4 == 2 ? amu(5) : core(3);
      line_addr_t line = fresh_line();
      int unsigned setup = round % 2;
      int unsigned delay = setup == 0 ? 20 + 10 * (round / 2) : 60 + 20 * (round / 2);
      string what = $sformatf("round %0d, WriteBack sent while the owner holds back its %s", round,
                              setup == 0 ? "snoop answer" : "GrantAck");
      int unsigned grants = b.grants;
      bit [31:0] stale_before;
      bit [31:0] stale_after;
      hn_event_t snoop;
      hn_event_t wb;
      hn_event_t ack;

      // step 1: A's WriteBack waits behind B and C
      a.wb_data_always = 1'b1;
      gack_delay(b, 40);
      reg_read(HN_REG_CNT_STALE_WBS, stale_before);
      writeback_behind_requests(a, b, c, line, setup, delay);

      // step 2: SnpShared to A, whose data goes to B and to memory
      wait_grant(b, grants);
      expect_no_error({what, ", after B's ReadShared"});
      if (snooped(line, SNP_UNIQUE) != '0) tb_fail({what, ": C's snoops came before the check of B's ReadShared"});

      // step 3: SnpUnique to A and B, A answers with data again
      wait_line(b, line);
      wait_line(c, line);
      wait_line(a, line);
      expect_no_error({what, ", after C's ReadUnique"});
      if (irq_high) tb_fail({what, ": irq_o rose"});

      expect_grant({what, ", B"}, b, line, GNT_SHARED);
      expect_grant({what, ", C"}, c, line, GNT_UNIQUE);
      expect_snooped({what, ", B's ReadShared"}, line, node_bit(a.id), SNP_SHARED);
      expect_snooped({what, ", C's ReadUnique"}, line, node_bit(a.id) | node_bit(b.id), SNP_UNIQUE);
      expect_count({what, ", SnpRespData of A"}, count(EV_SRSP, line, a.id, SRSP_SNP_RESP_DATA), 2);
      snoop = last(EV_SNP, line, a.id, SNP_UNIQUE);
      wb = last(EV_WB, line, a.id);
      ack = last(EV_RSP, line, a.id, RSP_WB_ACK);
      if (wb.cycle >= snoop.cycle || ack.cycle <= snoop.cycle)
        tb_fail($sformatf("%s: WriteBack in cycle %0d and WbAck in %0d do not span the SnpUnique of cycle %0d", what,
                          wb.cycle, ack.cycle, snoop.cycle));

      // B's transaction writes A's data, C's read and the stale WriteBack write nothing
      expect_count({what, ", memory writes"}, count(EV_MWR, line), 1);
      reg_read(HN_REG_CNT_STALE_WBS, stale_after);
      expect_count({what, ", CNT_STALE_WBS"}, stale_after - stale_before, 1);
      if (env.mem.read(line) != env.ref_model.get(line).value)
        tb_fail($sformatf("%s: memory holds %0h, expected %0h (low 64 bits)", what, env.mem.read(line)[63:0],
                          env.ref_model.get(line).value[63:0]));
      a.wb_data_always = 1'b0;
      restore_delays('{a, b});
      expect_holders(what, line, node_bit(c.id));
    end
    watching = 1'b0;
    reg_write(HN_REG_ERR_IRQ_EN, 32'h0);
  endtask

  // SnpRespData like the owner's, from a node that C's ReadUnique did not
  // snoop, stays a protocol error while the WriteBack waits
  task automatic test_err_snoop_data_near_writeback();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    for (int round = 0; round < 4; round++) begin
      line_addr_t line = fresh_line();
      int unsigned setup = round % 2;
      int unsigned stray = round < 2 ? 9 : c.id;
      string what = $sformatf("round %0d, SnpRespData from node %0d, not snooped", round, stray);
      int unsigned start;
      hn_srsp_flit_t flit;
      hn_event_t grant;

      a.wb_data_always = 1'b1;
      writeback_behind_requests(a, b, c, line, setup, setup == 0 ? 30 : 80);

      // the stray answer comes while A and B hold back theirs
      a.snoop_delay_min = 30;
      a.snoop_delay_max = 30;
      b.snoop_delay_min = 30;
      b.snoop_delay_max = 30;
      start = env.cycle;
      while (snooped(line, SNP_UNIQUE) != (node_bit(a.id) | node_bit(b.id))) begin
        if (env.cycle - start > 5_000) tb_fail({what, ": C's snoops never came"});
        @(env.tick);
      end
      flit = raw_answer(stray, 2'(SRSP_SNP_RESP_DATA), 0, line);
      flit.data = env.ref_model.get(line).value;
      send_raw(flit);
      if (!a.snoop_due.exists(line) || !b.snoop_due.exists(line) || a.snoop_queued[line] || b.snoop_queued[line])
        tb_fail({what, ": the holders answered before the stray flit"});
      wait_line(b, line);
      wait_line(c, line);
      wait_line(a, line);

      expect_grant(what, c, line, GNT_UNIQUE);
      grant = last(EV_GNT, line, c.id);
      if (grant.cycle <= last(EV_SRSP, line, a.id, SRSP_SNP_RESP_DATA).cycle ||
          grant.cycle <= last(EV_SRSP, line, b.id, SRSP_SNP_RESP).cycle)
        tb_fail({what, ": C's Grant came before both holders had answered"});
      expect_errors(1 << ERR_BIT_PROTOCOL, what);
      expect_capture(ERR_BIT_PROTOCOL, OP_SRSP, stray, 0, line, 1'b1, what);
      clear_errors();
      a.wb_data_always = 1'b0;
      restore_delays('{a, b});
      expect_holders(what, line, node_bit(c.id));
    end
  endtask

  // Random traffic in which every node gives its WriteBack's data with each snoop answer
  task automatic test_random_wb_data(int unsigned length);
    int unsigned repeats = 0;
    // few lines and late GrantAcks, so that a WriteBack waits behind several requests
    random_setup(6, 2, 1, 4);
    foreach (env.used[i]) begin
      hn_node n = env.nodes[env.used[i]];
      n.wb_data_always = 1'b1;
      n.rate_pct = urange(20, 40);
      n.gack_delay_max = urange(10, 30);
    end
    random_run(length);
    foreach (env.used[i]) repeats += env.nodes[env.used[i]].wb_data_repeats;
    if (repeats == 0) tb_fail("no snoop met a WriteBack whose data an earlier answer had given");
    $display("INFO snoop answers that gave a WriteBack's data again %0d", repeats);
  endtask
