  // FLOWS
  task automatic test_flow_rs_miss();
    hn_node a = core(1);
    line_addr_t line = fresh_line();
    log_start();
    req(a, 2'(REQ_READ_SHARED), line);
    expect_grant("ReadShared not present", a, line, GNT_UNIQUE);
    expect_snooped("ReadShared not present", line, '0);
    expect_count("ReadShared not present, MRD", count(EV_MRD, line), 1);
    expect_holders("ReadShared not present", line, node_bit(a.id));
  endtask

  task automatic test_flow_rs_shared();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    line_addr_t line = fresh_line();
    make_shared('{b, c}, line);
    log_start();
    req(a, 2'(REQ_READ_SHARED), line);
    expect_grant("ReadShared on Shared", a, line, GNT_SHARED);
    expect_snooped("ReadShared on Shared", line, '0);
    expect_count("ReadShared on Shared, MRD", count(EV_MRD, line), 1);

    // A a holder already: dropped silently, asked again
    a.drop(line);
    log_start();
    req(a, 2'(REQ_READ_SHARED), line);
    expect_grant("ReadShared by a holder", a, line, GNT_SHARED);
    expect_snooped("ReadShared by a holder", line, '0);
    a.drop(line);
    b.drop(line);
    c.drop(line);
    expect_holders("ReadShared on Shared", line, node_bit(a.id) | node_bit(b.id) | node_bit(c.id));
  endtask

  task automatic test_flow_rs_owner();
    hn_node a = core(1);
    hn_node b = core(2);
    line_addr_t line = fresh_line();

    // owner dirty, gives data and keeps Shared
    make_unique(b, line, 1'b1);
    b.keep_shared_pct = 100;
    log_start();
    req(a, 2'(REQ_READ_SHARED), line);
    expect_grant("ReadShared on a dirty owner", a, line, GNT_SHARED);
    expect_snooped("ReadShared on a dirty owner", line, node_bit(b.id), SNP_SHARED);
    expect_count("ReadShared on a dirty owner, SNP", count(EV_SNP, line), 1);
    expect_count("ReadShared on a dirty owner, MRD", count(EV_MRD, line), 0);
    cycles(10);
    expect_count("ReadShared on a dirty owner, MWR", count(EV_MWR, line), 1);
    a.drop(line);
    b.drop(line);
    expect_holders("ReadShared on an owner", line, node_bit(a.id) | node_bit(b.id));

    // owner clean, answers without data and keeps nothing
    line = fresh_line();
    make_unique(b, line, 1'b0);
    b.keep_shared_pct = 0;
    b.clean_data_pct = 0;
    log_start();
    req(a, 2'(REQ_READ_SHARED), line);
    expect_grant("ReadShared on a clean owner", a, line, GNT_SHARED);
    expect_snooped("ReadShared on a clean owner", line, node_bit(b.id), SNP_SHARED);
    expect_count("ReadShared on a clean owner, MRD", count(EV_MRD, line), 1);
    if (last(EV_MRD, line).cycle < last(EV_SRSP, line, b.id).cycle)
      tb_fail("ReadShared on a clean owner read memory before the owner answered");
    expect_count("ReadShared on a clean owner, MWR", count(EV_MWR, line), 0);
    a.drop(line);
    expect_holders("ReadShared on a clean owner", line, node_bit(a.id) | node_bit(b.id));
  endtask

  task automatic test_flow_ru_miss();
    hn_node a = core(1);
    line_addr_t line = fresh_line();
    log_start();
    req(a, 2'(REQ_READ_UNIQUE), line);
    expect_grant("ReadUnique not present", a, line, GNT_UNIQUE);
    expect_snooped("ReadUnique not present", line, '0);
    expect_count("ReadUnique not present, MRD", count(EV_MRD, line), 1);
    expect_holders("ReadUnique not present", line, node_bit(a.id));
  endtask

  task automatic test_flow_ru_shared();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    line_addr_t line = fresh_line();
    make_shared('{a, b, c}, line);
    b.snoop_delay_min = 20;
    b.snoop_delay_max = 20;
    log_start();
    req(a, 2'(REQ_READ_UNIQUE), line);
    expect_grant("ReadUnique on Shared", a, line, GNT_UNIQUE);
    expect_snooped("ReadUnique on Shared", line, node_bit(b.id) | node_bit(c.id), SNP_UNIQUE);
    expect_count("ReadUnique on Shared, MRD", count(EV_MRD, line), 1);
    if (last(EV_MRD, line).cycle > last(EV_SNP, line).cycle + 4)
      tb_fail("ReadUnique on Shared did not read memory at once");
    if (last(EV_GNT, line).cycle <= last(EV_SRSP, line, b.id).cycle)
      tb_fail("ReadUnique on Shared granted before every answer was in");
    a.drop(line);
    expect_holders("ReadUnique on Shared", line, node_bit(a.id));

    // the requester the only holder
    line = fresh_line();
    make_shared('{b, a}, line);
    evict(b, line);
    log_start();
    req(a, 2'(REQ_READ_UNIQUE), line);
    expect_grant("ReadUnique by the only holder", a, line, GNT_UNIQUE);
    expect_snooped("ReadUnique by the only holder", line, '0);
  endtask

  task automatic test_flow_ru_owner();
    hn_node a = core(1);
    hn_node b = amu(2);
    line_addr_t line = fresh_line();
    make_unique(b, line, 1'b1);
    log_start();
    req(a, 2'(REQ_READ_UNIQUE), line);
    expect_grant("ReadUnique on an owner", a, line, GNT_UNIQUE);
    expect_snooped("ReadUnique on an owner", line, node_bit(b.id), SNP_UNIQUE);
    expect_count("ReadUnique on an owner, MRD", count(EV_MRD, line), 0);
    cycles(10);
    expect_count("ReadUnique on an owner, MWR", count(EV_MWR, line), 1);
    a.drop(line);
    expect_holders("ReadUnique on an owner", line, node_bit(a.id));
  endtask

  task automatic test_flow_own_owner();
    hn_node a = core(1);
    line_addr_t line = fresh_line();
    make_unique(a, line, 1'b0);
    a.drop(line);
    log_start();
    req(a, 2'(REQ_READ_SHARED), line);
    expect_grant("ReadShared by the owner", a, line, GNT_UNIQUE);
    a.drop(line);
    req(a, 2'(REQ_READ_UNIQUE), line);
    expect_grant("ReadUnique by the owner", a, line, GNT_UNIQUE);
    a.drop(line);
    req(a, 2'(REQ_READ_ONCE), line);
    expect_grant("ReadOnce by the owner", a, line, GNT_INVALID);
    expect_snooped("requests of the owner", line, '0);
    expect_count("requests of the owner, MRD", count(EV_MRD, line), 3);
    expect_holders("requests of the owner", line, node_bit(a.id));
  endtask

  task automatic test_flow_read_once();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    line_addr_t line = fresh_line();

    // not present: no GrantAck, and the filter stays empty
    log_start();
    req(a, 2'(REQ_READ_ONCE), line);
    expect_grant("ReadOnce not present", a, line, GNT_INVALID);
    expect_count("ReadOnce not present, GrantAck", count(EV_SRSP, line, a.id), 0);
    req(a, 2'(REQ_READ_ONCE), line);
    expect_holders("ReadOnce not present", line, '0);

    // Shared: unchanged
    line = fresh_line();
    make_shared('{b, c}, line);
    log_start();
    req(a, 2'(REQ_READ_ONCE), line);
    expect_grant("ReadOnce on Shared", a, line, GNT_INVALID);
    expect_snooped("ReadOnce on Shared", line, '0);
    expect_holders("ReadOnce on Shared", line, node_bit(b.id) | node_bit(c.id));

    // owner B: SnpShared, then Shared with B alone
    line = fresh_line();
    make_unique(b, line, 1'b1);
    b.keep_shared_pct = 0;
    log_start();
    req(a, 2'(REQ_READ_ONCE), line);
    expect_grant("ReadOnce on an owner", a, line, GNT_INVALID);
    expect_snooped("ReadOnce on an owner", line, node_bit(b.id), SNP_SHARED);
    cycles(10);
    expect_count("ReadOnce on an owner, MWR", count(EV_MWR, line), 1);
    expect_holders("ReadOnce on an owner", line, node_bit(b.id));
  endtask

  task automatic test_flow_write_unique();
    hn_node a = core(1);
    hn_node b = core(2);
    hn_node c = core(3);
    line_addr_t line = fresh_line();

    // not present: masked write
    log_start();
    a.write_unique(line, 64'h0000_0000_FFFF_000F, random_line());
    wait_line(a, line);
    expect_snooped("WriteUnique not present", line, '0);
    expect_count("WriteUnique not present, MWR", count(EV_MWR, line), 1);
    if (last(EV_MWR, line).full) tb_fail("WriteUnique not present wrote a whole line");
    if (last(EV_RSP, line, a.id).cycle < last(EV_MWR, line).cycle) tb_fail("Comp before the write was on MWR");

    // Shared without data: every holder snooped, A included, and a masked write
    line = fresh_line();
    make_shared('{a, b, c}, line);
    a.drop(line);
    log_start();
    a.write_unique(line, 64'hF0F0_0000_0000_0001, random_line());
    wait_line(a, line);
    expect_snooped("WriteUnique on Shared", line, node_bit(a.id) | node_bit(b.id) | node_bit(c.id), SNP_UNIQUE);
    expect_count("WriteUnique on Shared, MWR", count(EV_MWR, line), 1);
    if (last(EV_MWR, line).full) tb_fail("WriteUnique on Shared without data wrote a whole line");
    expect_holders("WriteUnique on Shared", line, '0);

    // dirty owner: its data under the bytes, as a whole line
    line = fresh_line();
    make_unique(b, line, 1'b1);
    log_start();
    a.write_unique(line, 64'h8000_0000_0000_0100, random_line());
    wait_line(a, line);
    expect_snooped("WriteUnique on an owner", line, node_bit(b.id), SNP_UNIQUE);
    expect_count("WriteUnique on an owner, MWR", count(EV_MWR, line), 1);
    if (!last(EV_MWR, line).full) tb_fail("WriteUnique over an owner's data wrote a masked line");
    expect_holders("WriteUnique on an owner", line, '0);
  endtask

  task automatic test_flow_write_back();
    hn_node a = core(1);
    hn_node b = amu(2);
    hn_node c = core(3);
    bit [31:0] stale_before;
    bit [31:0] stale_after;
    line_addr_t line = fresh_line();

    // owner: whole-line write, then not present
    make_unique(b, line, 1'b1);
    log_start();
    write_back(b, line);
    cycles(10);
    expect_count("WriteBack of the owner, MWR", count(EV_MWR, line), 1);
    if (!last(EV_MWR, line).full) tb_fail("WriteBack wrote a masked line");
    expect_holders("WriteBack of the owner", line, '0);

    // stale: the request of another node is accepted first
    reg_read(HN_REG_CNT_STALE_WBS, stale_before);
    line = fresh_line();
    make_unique(b, line, 1'b1);
    b.snoop_delay_min = 1;
    b.snoop_delay_max = 1;
    log_start();
    c.request(2'(REQ_READ_UNIQUE), line);
    cycles(2);
    if (!b.cache.exists(line)) tb_fail("snoop before the WriteBack could be sent");
    b.write_back(line);
    wait_line(c, line);
    wait_line(b, line);
    cycles(10);
    expect_count("stale WriteBack, MWR", count(EV_MWR, line), 1);
    if (last(EV_RSP, line, b.id).cycle < last(EV_SRSP, line, c.id).cycle)
      tb_fail("stale WriteBack answered before the request ahead of it ended");
    reg_read(HN_REG_CNT_STALE_WBS, stale_after);
    expect_count("stale WriteBack, CNT_STALE_WBS", stale_after - stale_before, 1);
    c.drop(line);
    expect_holders("stale WriteBack", line, node_bit(c.id));
  endtask

  task automatic test_flow_evict();
    hn_node a = core(1);
    hn_node b = core(2);
    line_addr_t line = fresh_line();
    make_shared('{a, b}, line);
    log_start();
    evict(a, line);
    expect_count("Evict of a holder, WbAck", count(EV_RSP, line, a.id, RSP_WB_ACK), 1);
    b.drop(line);
    expect_holders("Evict of a holder", line, node_bit(b.id));

    // not a holder
    line = fresh_line();
    make_unique(b, line, 1'b0);
    evict(a, line);
    b.drop(line);
    expect_holders("Evict of a node that is not a holder", line, node_bit(b.id));

    // not present
    line = fresh_line();
    log_start();
    evict(a, line);
    expect_count("Evict not present, WbAck", count(EV_RSP, line, a.id, RSP_WB_ACK), 1);
    expect_holders("Evict not present", line, '0);
  endtask

  // Every way of one set held, then one more line of that set
  task automatic test_flow_back_inval();
    hn_node a = core(1);
    hn_node b = core(2);
    int unsigned set = $urandom_range(env.sf_sets - 1);
    line_addr_t lines[$];
    line_addr_t line;
    line_addr_t victim;
    bit found;
    bit [31:0] count_before;
    bit [31:0] count_after;
    for (int k = 0; k < env.sf_ways; k++) begin
      lines.push_back(fresh_set_line(set));
      make_unique(b, lines[k], 1'b1);
    end
    reg_read(HN_REG_CNT_BACK_INVALS, count_before);
    line = fresh_set_line(set);
    log_start();
    req(a, 2'(REQ_READ_UNIQUE), line);
    wait_quiet();
    foreach (lines[k]) begin
      if (count(EV_SNP, lines[k]) > 0) begin
        if (found) tb_fail("two lines back-invalidated for one miss");
        found = 1'b1;
        victim = lines[k];
      end
    end
    if (!found) tb_fail("no line of the full set was back-invalidated");
    expect_snooped("back-invalidation", victim, node_bit(b.id), SNP_UNIQUE);
    expect_count("back-invalidation, MWR of the dirty victim", count(EV_MWR, victim), 1);
    expect_grant("ReadUnique with a victim", a, line, GNT_UNIQUE);
    reg_read(HN_REG_CNT_BACK_INVALS, count_after);
    expect_count("CNT_BACK_INVALS", count_after - count_before, 1);
    expect_holders("back-invalidated line", victim, '0);
  endtask
