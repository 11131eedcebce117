  // ERRORS
  function hn_srsp_flit_t raw_answer(int unsigned node_id, logic [1:0] kind, int unsigned id, line_addr_t line);
    hn_srsp_flit_t flit;
    flit.node = node_t'(node_id);
    flit.kind = kind;
    flit.state = SNP_LEFT_INVALID;
    flit.id = id_t'(id);
    flit.line_addr = line;
    flit.data = random_line();
    return flit;
  endfunction

  task automatic send_raw(hn_srsp_flit_t flit);
    env.raw_srsp.push_back(flit);
    while (env.raw_srsp.size() > 0) @(env.tick);
  endtask

  task automatic test_err_mem_read();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    line_addr_t line = fresh_line();
    hn_event_t grant;

    reg_write(HN_REG_ERR_IRQ_EN, 32'(1 << ERR_BIT_MEM_READ));
    env.mem.read_errors[line] = 1;
    log_start();
    req(a, 2'(REQ_READ_UNIQUE), line);
    grant = last(EV_GNT, line, a.id);
    if (!grant.error) tb_fail("no Grant with error after a memory read error");
    expect_count("GrantAck after a Grant with error", count(EV_SRSP, line, a.id, SRSP_GRANT_ACK), 1);
    expect_errors(1 << ERR_BIT_MEM_READ, "memory read error");
    expect_capture(ERR_BIT_MEM_READ, OP_READ_UNIQUE, a.id, grant.id, line, 1'b1, "memory read error");
    if (env.o_irq !== 1'b1) tb_fail("irq_o low with MEM_READ set and enabled");
    expect_holders("after a memory read error", line, '0);

    // holders snooped before the error stay snooped, and the requester is removed
    clear_errors();
    line = fresh_line();
    make_shared('{b, c, a}, line);
    env.mem.read_errors[line] = 1;
    log_start();
    req(a, 2'(REQ_READ_UNIQUE), line);
    if (!last(EV_GNT, line, a.id).error) tb_fail("no Grant with error on Shared");
    expect_snooped("ReadUnique on Shared with a read error", line, node_bit(b.id) | node_bit(c.id));
    if (a.cache.exists(line)) tb_fail("the requester kept its copy after a Grant with error");
    expect_holders("after a read error on Shared", line, '0);

    // ReadOnce: its Grant with error is not acknowledged
    line = fresh_line();
    env.mem.read_errors[line] = 1;
    log_start();
    req(a, 2'(REQ_READ_ONCE), line);
    if (!last(EV_GNT, line, a.id).error) tb_fail("no Grant with error for a ReadOnce");
    expect_count("GrantAck of a ReadOnce", count(EV_SRSP, line, a.id), 0);
    req(a, 2'(REQ_READ_SHARED), line);
    expect_grant("ReadShared after a failed ReadOnce", a, line, GNT_UNIQUE);
    expect_errors(1 << ERR_BIT_MEM_READ, "memory read errors");
    clear_errors();
    reg_write(HN_REG_ERR_IRQ_EN, 32'h0);
    cycles(3);
    if (env.o_irq !== 1'b0) tb_fail("irq_o high with nothing enabled");
  endtask

  task automatic test_err_mem_write();
    hn_node b = core(2);
    line_addr_t line = fresh_line();
    hn_event_t ack;
    reg_write(HN_REG_ERR_IRQ_EN, 32'(1 << ERR_BIT_MEM_WRITE));
    make_unique(b, line, 1'b1);
    env.mem.write_errors[line] = 1;
    log_start();
    write_back(b, line);
    wait_quiet();
    ack = last(EV_RSP, line, b.id);
    expect_errors(1 << ERR_BIT_MEM_WRITE, "memory write error");
    expect_capture(ERR_BIT_MEM_WRITE, OP_WRITE_BACK, b.id, ack.id, line, 1'b1, "memory write error");
    if (env.o_irq !== 1'b1) tb_fail("irq_o low with MEM_WRITE set and enabled");
    clear_errors();
    cycles(3);
    if (env.o_irq !== 1'b0) tb_fail("irq_o high after ERR_STATUS was cleared");
  endtask

  task automatic test_err_decode();
    hn_node a = core(1);
    line_addr_t line = fresh_line();
    line_addr_t other = fresh_line();
    hn_event_t grant;
    bit [31:0] lookups_before;
    bit [31:0] lookups_after;

    reg_read(HN_REG_CNT_LOOKUPS, lookups_before);
    log_start();
    req(a, 2'd3, line);
    grant = last(EV_GNT, line, a.id);
    if (!grant.error) tb_fail("REQ opcode 3 answered without error");
    expect_count("GrantAck after a DECODE error", count(EV_SRSP, line, a.id, SRSP_GRANT_ACK), 1);
    expect_errors(1 << ERR_BIT_DECODE, "REQ opcode 3");
    expect_capture(ERR_BIT_DECODE, OP_REQ_UNKNOWN, a.id, grant.id, line, 1'b1, "REQ opcode 3");
    clear_errors();

    // WB kind 3: WbAck and the data dropped
    log_start();
    a.write_unknown(other);
    wait_line(a, other);
    wait_quiet();
    expect_count("WB kind 3, MWR", count(EV_MWR, other), 0);
    expect_count("WB kind 3, WbAck", count(EV_RSP, other, a.id, RSP_WB_ACK), 1);
    expect_errors(1 << ERR_BIT_DECODE, "WB kind 3");
    expect_capture(ERR_BIT_DECODE, OP_WB_UNKNOWN, a.id, last(EV_RSP, other, a.id).id, other, 1'b1, "WB kind 3");
    reg_read(HN_REG_CNT_LOOKUPS, lookups_after);
    expect_count("lookups of flits with a DECODE error", lookups_after - lookups_before, 0);
    clear_errors();
    req(a, 2'(REQ_READ_SHARED), other);
  endtask

  task automatic test_err_node();
    hn_node a = core(5);
    hn_node b = core(6);
    line_addr_t line = fresh_line();
    hn_event_t grant;
    make_unique(b, line, 1'b1);
    set_node_mask(a.id, 1'b0);
    log_start();
    req(a, 2'(REQ_READ_SHARED), line);
    grant = last(EV_GNT, line, a.id);
    if (!grant.error) tb_fail("ReadShared from a node outside NODE_MASK answered without error");
    expect_snooped("ReadShared refused", line, '0);
    expect_errors(1 << ERR_BIT_NODE, "ReadShared outside NODE_MASK");
    expect_capture(ERR_BIT_NODE, OP_READ_SHARED, a.id, grant.id, line, 1'b1, "ReadShared outside NODE_MASK");
    clear_errors();
    req(a, 2'(REQ_READ_UNIQUE), line);
    if (!last(EV_GNT, line, a.id).error) tb_fail("ReadUnique from a node outside NODE_MASK answered without error");
    expect_errors(1 << ERR_BIT_NODE, "ReadUnique outside NODE_MASK");
    clear_errors();

    // ReadOnce keeps no copy, so it is served
    log_start();
    req(a, 2'(REQ_READ_ONCE), line);
    expect_grant("ReadOnce outside NODE_MASK", a, line, GNT_INVALID);
    expect_snooped("ReadOnce outside NODE_MASK", line, node_bit(b.id), SNP_SHARED);
    set_node_mask(a.id, 1'b1);
    req(a, 2'(REQ_READ_SHARED), line);
    expect_grant("ReadShared back in NODE_MASK", a, line, GNT_SHARED);
  endtask

  // The WB FIFO fills while no memory write can go out, then one flit goes without a credit
  task automatic test_err_no_credit();
    hn_node b = core(2);
    hn_node stray = core(9);
    line_addr_t lines[$];
    hn_wb_flit_t flit;
    int unsigned total = env.wb_trackers + WB_CREDITS + 2;
    for (int i = 0; i < total; i++) begin
      lines.push_back(fresh_line());
      b.request(2'(REQ_READ_UNIQUE), lines[i]);
    end
    foreach (lines[i]) wait_line(b, lines[i]);
    env.mwr_credits.stop = 1'b1;
    while (env.mwr_credits.dut_held > 0) begin
      hn_node filler = core(3);
      line_addr_t line = fresh_line();
      make_unique(filler, line, 1'b1);
      filler.write_back(line);
      cycles(20);
    end
    foreach (lines[i]) b.write_back(lines[i]);
    cycles(200);
    if (env.wb_credits.held != 0 || b.wb_q.size() == 0) tb_fail("the WB channel did not run out of credits");
    flit.node = stray.id;
    flit.kind = 2'(WB_EVICT);
    flit.id = 8'h5A;
    flit.line_addr = fresh_line();
    flit.mask = '0;
    flit.data = random_line();
    env.stray_wb.push_back(flit);
    while (env.strays_sent == 0) @(env.tick);
    cycles(20);
    env.mwr_credits.stop = 1'b0;
    wait_quiet();
    expect_errors(1 << ERR_BIT_PROTOCOL, "WB flit without a credit");
    expect_capture(ERR_BIT_PROTOCOL, OP_EVICT, stray.id, 8'h5A, flit.line_addr, 1'b1, "WB flit without a credit");
    clear_errors();
  endtask

  task automatic test_err_protocol();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    line_addr_t line = fresh_line();


    // GrantAck of a ReadOnce
    log_start();
    req(a, 2'(REQ_READ_ONCE), line);
    send_raw(raw_answer(a.id, 2'(SRSP_GRANT_ACK), last(EV_GNT, line, a.id).id, line));
    expect_errors(1 << ERR_BIT_PROTOCOL, "GrantAck of a ReadOnce");
    clear_errors();

    // snoop answer for a line nobody snoops, and SRSP kind 3
    send_raw(raw_answer(8, 2'(SRSP_SNP_RESP), 0, line));
    expect_errors(1 << ERR_BIT_PROTOCOL, "SnpResp for a line with no snooping transaction");
    expect_capture(ERR_BIT_PROTOCOL, OP_SRSP, 8, 0, line, 1'b0, "unexpected SnpResp");
    clear_errors();
    send_raw(raw_answer(8, 2'd3, 0, line));
    expect_errors(1 << ERR_BIT_PROTOCOL, "SRSP kind 3");
    clear_errors();

    // SnpRespData with state Shared from a holder found Shared: data ignored, still its answer
    line = fresh_line();
    make_shared('{b, c}, line);
    b.shared_gives_data = 1'b1;
    b.shared_data_state = SNP_LEFT_SHARED;
    log_start();
    req(a, 2'(REQ_READ_UNIQUE), line);
    b.shared_gives_data = 1'b0;
    b.shared_data_state = SNP_LEFT_INVALID;
    expect_grant("ReadUnique after SnpRespData from a sharer", a, line, GNT_UNIQUE);
    expect_errors(1 << ERR_BIT_PROTOCOL, "SnpRespData from a node found Shared");
    expect_capture(ERR_BIT_PROTOCOL, OP_SRSP, b.id, 0, line, 1'b0, "SnpRespData from a sharer");
    clear_errors();
    a.drop(line);
    expect_holders("after SnpRespData from a sharer", line, node_bit(a.id));

    // write ack of a free slot
    wait_quiet();
    env.mem.stray_ack(env.cycle, slot_t'(env.write_slots - 1));
    wait_quiet();
    expect_errors(1 << ERR_BIT_PROTOCOL, "write ack of a free slot");
    begin
      bit [31:0] word0;
      reg_read(HN_REG_ERR_CAPTURE0, word0);
      if (!word0[31] || word0[23:20] != 4'(ERR_BIT_PROTOCOL))
        tb_fail($sformatf("write ack of a free slot: ERR_CAPTURE0 0x%08h", word0));
    end
    clear_errors();

    // GrantAck that no Grant waits for
    line = fresh_line();
    send_raw(raw_answer(7, 2'(SRSP_GRANT_ACK), 3, line));
    expect_errors(1 << ERR_BIT_PROTOCOL, "GrantAck without a Grant");
    expect_capture(ERR_BIT_PROTOCOL, OP_SRSP, 7, 3, line, 1'b1, "GrantAck without a Grant");
    clear_errors();
  endtask

  // REGISTERS
  task automatic test_regs();
    hn_node a = core(1);
    bit [31:0] data;
    bit slverr;
    bit [11:0] unmapped[$] = '{12'h014, 12'h01C, 12'h034, 12'h03C, 12'h060, 12'h07C, 12'h098, 12'hFFC};
    bit [11:0] read_only[$] = '{HN_REG_ID, HN_REG_PARAM0, HN_REG_PARAM1, HN_REG_STATUS, HN_REG_CNT_LOOKUPS,
                                HN_REG_CNT_SF_MISSES, HN_REG_CNT_STALE_WBS};
    line_addr_t lines[$];

    // reset values
    reg_expect(HN_REG_ID, HN_ID_VALUE, "ID");
    reg_expect(HN_REG_PARAM0, {8'd0, 8'(env.sf_banks), 8'(env.sf_ways), 8'($clog2(env.sf_sets))}, "PARAM0");
    reg_expect(HN_REG_PARAM1, {8'(env.reserve_slots), 8'(env.bi_trackers), 8'(env.wb_trackers),
                               8'(env.req_trackers)}, "PARAM1");
    reg_expect(HN_REG_STATUS, {16'd0, 8'(env.write_slots), 8'd1}, "STATUS");
    reg_expect(HN_REG_RESERVE_TIMEOUT, 32'd1024, "RESERVE_TIMEOUT");
    reg_expect(HN_REG_ERR_STATUS, 32'd0, "ERR_STATUS");
    reg_expect(HN_REG_ERR_IRQ_EN, 32'd0, "ERR_IRQ_EN");
    reg_expect(HN_REG_ERR_CAPTURE0, 32'd0, "ERR_CAPTURE0");
    reg_expect(HN_REG_ERR_CAPTURE1, 32'd0, "ERR_CAPTURE1");
    reg_expect(HN_REG_ERR_CAPTURE2, 32'd0, "ERR_CAPTURE2");
    for (int w = 0; w < NODE_MASK_WORDS; w++) reg_expect(HN_REG_NODE_MASK0 + 12'(4 * w), '1, "NODE_MASK");
    for (int r = 0; r < 6; r++) reg_expect(HN_REG_CNT_LOOKUPS + 12'(4 * r), 0, "counter");

    // read-write fields
    reg_write(HN_REG_RESERVE_TIMEOUT, 32'hABCD_1234);
    reg_expect(HN_REG_RESERVE_TIMEOUT, 32'h0000_1234, "RESERVE_TIMEOUT written");
    reg_write(HN_REG_RESERVE_TIMEOUT, 32'd1024);
    reg_write(HN_REG_ERR_IRQ_EN, 32'hFFFF_FFFF);
    reg_expect(HN_REG_ERR_IRQ_EN, 32'h1F, "ERR_IRQ_EN written");
    cycles(3);
    if (env.o_irq !== 1'b0) tb_fail("irq_o high with ERR_STATUS clear");
    reg_write(HN_REG_ERR_IRQ_EN, 32'h0);
    for (int w = 0; w < NODE_MASK_WORDS; w++) begin
      reg_write(HN_REG_NODE_MASK0 + 12'(4 * w), 32'h1234_5678 ^ 32'(w));
      reg_expect(HN_REG_NODE_MASK0 + 12'(4 * w), 32'h1234_5678 ^ 32'(w), "NODE_MASK written");
      reg_write(HN_REG_NODE_MASK0 + 12'(4 * w), '1);
    end
    reg_write(HN_REG_ERR_STATUS, 32'h1F);
    reg_expect(HN_REG_ERR_STATUS, 32'd0, "ERR_STATUS after a clear of nothing");

    // writes to read-only registers are ignored without error
    foreach (read_only[i]) begin
      bit [31:0] old_value;
      reg_read(read_only[i], old_value);
      reg_access(1'b1, read_only[i], ~old_value, data, slverr);
      if (slverr) tb_fail($sformatf("PSLVERR on a write of read-only 0x%03h", read_only[i]));
      reg_expect(read_only[i], old_value, "read-only register after a write");
    end

    // addresses not in the map
    foreach (unmapped[i]) begin
      reg_access(1'b1, unmapped[i], 32'hFFFF_FFFF, data, slverr);
      if (!slverr) tb_fail($sformatf("no PSLVERR on a write of 0x%03h", unmapped[i]));
      reg_access(1'b0, unmapped[i], 0, data, slverr);
      if (!slverr || data != 0) tb_fail($sformatf("read of 0x%03h: PSLVERR %0d data 0x%08h", unmapped[i], slverr, data));
    end

    // counters after three misses and a WriteBack
    for (int i = 0; i < 3; i++) begin
      lines.push_back(fresh_line());
      make_unique(a, lines[i], 1'b1);
    end
    write_back(a, lines[0]);
    wait_quiet();
    reg_expect(HN_REG_CNT_LOOKUPS, 4, "CNT_LOOKUPS");
    reg_expect(HN_REG_CNT_SF_MISSES, 3, "CNT_SF_MISSES");
    reg_expect(HN_REG_CNT_BACK_INVALS, 0, "CNT_BACK_INVALS");
    reg_expect(HN_REG_CNT_RETRIES, 0, "CNT_RETRIES");
    reg_expect(HN_REG_CNT_RESERVE_TIMEOUTS, 0, "CNT_RESERVE_TIMEOUTS");
    reg_expect(HN_REG_CNT_STALE_WBS, 0, "CNT_STALE_WBS");
  endtask
