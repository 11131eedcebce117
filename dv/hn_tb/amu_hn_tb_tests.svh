// TESTS
class hn_tests;
  hn_env     env;
  err_bits_t expect_err = '0;  // ERR_STATUS at the end of the test
  int unsigned next_line;  // fresh lines for directed tests

  function new(hn_env env);
    this.env = env;
    next_line = (1 << 20) + (env.seed % 13) * 4096;
  endfunction

  // TIME
  task automatic cycles(int unsigned count);
    repeat (count) @(env.tick);
  endtask

  task automatic wait_link();
    while (!env.link_seen) @(env.tick);
  endtask

  // REGISTERS
  task automatic reg_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit slverr);
    hn_apb_xfer xfer = env.apb.push(write, addr, wdata);
    while (!xfer.done) @(env.tick);
    rdata = xfer.rdata;
    slverr = xfer.slverr;
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    reg_access(1'b0, addr, '0, data, slverr);
    if (slverr) tb_fail($sformatf("PSLVERR on a read of 0x%03h", addr));
  endtask

  task automatic reg_write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit slverr;
    reg_access(1'b1, addr, data, rdata, slverr);
    if (slverr) tb_fail($sformatf("PSLVERR on a write of 0x%03h", addr));
  endtask

  task automatic reg_expect(bit [11:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    reg_read(addr, data);
    if (data != value) tb_fail($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data, value));
  endtask

  task automatic set_node_mask(int unsigned node_id, bit present);
    bit [31:0] word;
    reg_read(HN_REG_NODE_MASK0 + 12'(4 * (node_id / 32)), word);
    word[node_id%32] = present;
    reg_write(HN_REG_NODE_MASK0 + 12'(4 * (node_id / 32)), word);
    env.ref_model.node_mask[node_id] = present;
  endtask

  // Errors are seen by APB 16 cycles after their flit
  task automatic expect_errors(err_bits_t bits, string what);
    bit [31:0] data;
    cycles(20);
    reg_read(HN_REG_ERR_STATUS, data);
    if (data != 32'(bits)) tb_fail($sformatf("%s: ERR_STATUS 0x%02h, expected 0x%02h", what, data, bits));
  endtask

  task automatic clear_errors();
    reg_write(HN_REG_ERR_STATUS, 32'h1F);
    reg_write(HN_REG_ERR_CAPTURE0, 32'h8000_0000);
  endtask

  task automatic expect_capture(int unsigned bit_index, int unsigned opcode, int unsigned node_id,
                                int unsigned id, line_addr_t line, bit check_node_id, string what);
    bit [31:0] word0;
    bit [31:0] word1;
    bit [31:0] word2;
    reg_read(HN_REG_ERR_CAPTURE0, word0);
    reg_read(HN_REG_ERR_CAPTURE1, word1);
    reg_read(HN_REG_ERR_CAPTURE2, word2);
    if (!word0[31]) tb_fail({what, ": ERR_CAPTURE0 not valid"});
    if (word0[23:20] != 4'(bit_index) || word0[19:16] != 4'(opcode))
      tb_fail($sformatf("%s: capture bit %0d opcode %0d, expected bit %0d opcode %0d", what, word0[23:20],
                        word0[19:16], bit_index, opcode));
    if (check_node_id && (word0[7:0] != 8'(node_id) || word0[15:8] != 8'(id)))
      tb_fail($sformatf("%s: capture node %0d id %0d, expected node %0d id %0d", what, word0[7:0],
                        word0[15:8], node_id, id));
    if ({word2[9:0], word1} != line)
      tb_fail($sformatf("%s: capture line %0h, expected %0h", what, {word2[9:0], word1}, line));
  endtask

  // END OF TEST
  task automatic wait_quiet(int unsigned limit = 50_000);
    int unsigned start = env.cycle;
    bit [31:0] status;
    while (!env.quiet()) begin
      if (env.cycle - start > limit) tb_fail($sformatf("not quiet after %0d cycles: %s", limit, env.summary()));
      @(env.tick);
    end
    // the busy bit follows the last event by a cycle or so
    for (int poll = 0; poll < 64; poll++) begin
      reg_read(HN_REG_STATUS, status);
      if (!status[1]) break;
      if (poll == 63) tb_fail("STATUS.BUSY still set with nothing outstanding");
      cycles(4);
    end
  endtask

  task automatic finish();
    bit [31:0] data;
    env.traffic = 1'b0;
    wait_quiet();
    cycles(8);
    if (env.req_credits.held != REQ_CREDITS || env.wb_credits.held != WB_CREDITS || env.srsp_credits.held != SRSP_CREDITS ||
        env.mem.mrsp_credits.held != MRSP_CREDITS)
      tb_fail($sformatf("inbound credits held at the end REQ %0d WB %0d SRSP %0d MRSP %0d", env.req_credits.held,
                        env.wb_credits.held, env.srsp_credits.held, env.mem.mrsp_credits.held));
    env.check_memory();
    reg_read(HN_REG_ERR_STATUS, data);
    if (data != 32'(expect_err)) begin
      bit [31:0] capture0;
      bit [31:0] capture1;
      reg_read(HN_REG_ERR_CAPTURE0, capture0);
      reg_read(HN_REG_ERR_CAPTURE1, capture1);
      tb_fail($sformatf("ERR_STATUS 0x%02h at the end, expected 0x%02h, capture 0x%08h line[31:0] 0x%08h", data,
                        expect_err, capture0, capture1));
    end
    $display("INFO cycles %0d REQ %0d WB %0d Grants %0d Retries %0d WbAcks %0d Comps %0d SNP %0d MRD %0d MWR %0d",
             env.cycle, env.req_sent, env.wb_sent, env.gnt_seen, env.retry_seen, env.wb_ack_seen,
             env.comp_seen, env.snp_seen, env.mrd_seen, env.mwr_seen);
  endtask

  // NODES
  function hn_node core(int unsigned id);
    hn_node n = env.node(id);
    n.amu_like = 1'b0;
    return n;
  endfunction

  function hn_node amu(int unsigned id);
    hn_node n = env.node(id);
    n.amu_like = 1'b1;
    return n;
  endfunction

  function line_addr_t fresh_line();
    next_line += 1;
    return line_addr_t'(next_line);
  endfunction

  // A line of a set, never used before in this test
  function line_addr_t fresh_set_line(int unsigned set);
    line_addr_t line;
    next_line += 1;
    line = line_addr_t'(next_line) * line_addr_t'(env.sf_sets) + line_addr_t'(set);
    return line;
  endfunction

  task automatic wait_line(hn_node n, line_addr_t line, int unsigned limit = 20_000);
    int unsigned start = env.cycle;
    while (n.line_busy(line)) begin
      if (env.cycle - start > limit)
        tb_fail($sformatf("node %0d line %0h not done after %0d cycles: %s", n.id, line, limit, env.summary()));
      @(env.tick);
    end
  endtask

  task automatic req(hn_node n, logic [1:0] opcode, line_addr_t line);
    n.request(opcode, line);
    wait_line(n, line);
  endtask

  task automatic write_back(hn_node n, line_addr_t line);
    n.write_back(line);
    wait_line(n, line);
  endtask

  task automatic evict(hn_node n, line_addr_t line);
    n.evict(line);
    wait_line(n, line);
  endtask

  task automatic make_unique(hn_node n, line_addr_t line, bit dirty);
    req(n, 2'(REQ_READ_UNIQUE), line);
    if (dirty) n.write(line);
  endtask

  // Every node of the list ends up Shared
  task automatic make_shared(hn_node list[$], line_addr_t line);
    int unsigned keep = list[0].keep_shared_pct;
    list[0].keep_shared_pct = 100;
    foreach (list[i]) req(list[i], 2'(REQ_READ_SHARED), line);
    list[0].keep_shared_pct = keep;
    foreach (list[i])
      if (!list[i].cache.exists(line) || list[i].cache[line].state != GNT_SHARED)
        tb_fail($sformatf("node %0d does not hold line %0h Shared after the setup", list[i].id, line));
  endtask

  // EVENT LOG
  function void log_start();
    env.logging = 1'b1;
    env.log.delete();
  endfunction

  function int unsigned count(hn_event_e kind, line_addr_t line, int node_id = -1, int code = -1);
    int unsigned total = 0;
    foreach (env.log[i])
      if (env.log[i].kind == kind && env.log[i].line == line && (node_id < 0 || env.log[i].node == node_id) &&
          (code < 0 || env.log[i].code == code))
        total++;
    return total;
  endfunction

  function node_vec_t snooped(line_addr_t line, int code = -1);
    node_vec_t nodes = '0;
    foreach (env.log[i])
      if (env.log[i].kind == EV_SNP && env.log[i].line == line && (code < 0 || env.log[i].code == code))
        nodes[env.log[i].node] = 1'b1;
    return nodes;
  endfunction

  function hn_event_t last(hn_event_e kind, line_addr_t line, int node_id = -1, int code = -1);
    hn_event_t ev;
    ev.cycle = 0;
    foreach (env.log[i])
      if (env.log[i].kind == kind && env.log[i].line == line && (node_id < 0 || env.log[i].node == node_id) &&
          (code < 0 || env.log[i].code == code))
        ev = env.log[i];
    if (ev.cycle == 0) tb_fail($sformatf("no event %s for line %0h in the log", kind.name(), line));
    return ev;
  endfunction

  function void expect_count(string what, int unsigned seen, int unsigned expected);
    if (seen != expected) tb_fail($sformatf("%s: %0d seen, expected %0d", what, seen, expected));
  endfunction

  function void expect_snooped(string what, line_addr_t line, node_vec_t expected, int code = -1);
    node_vec_t seen = snooped(line, code);
    if (seen != expected)
      tb_fail($sformatf("%s: line %0h snooped at %s, expected %s", what, line, nodes_text(seen),
                        nodes_text(expected)));
  endfunction

  function void expect_grant(string what, hn_node n, line_addr_t line, hn_gnt_state_e state);
    hn_event_t ev = last(EV_GNT, line, n.id);
    if (ev.code != state || ev.error)
      tb_fail($sformatf("%s: Grant state %0d error %0d to node %0d, expected state %0d", what, ev.code, ev.error,
                        n.id, state));
  endfunction

  // Holders as the next ReadUnique of a new node reveals them
  task automatic expect_holders(string what, line_addr_t line, node_vec_t expected, int unsigned prober = 250);
    hn_node probe = core(prober);
    log_start();
    req(probe, 2'(REQ_READ_UNIQUE), line);
    expect_snooped({what, ", holders"}, line, expected, SNP_UNIQUE);
    evict(probe, line);
  endtask

  // RANDOM TRAFFIC
  // Lines crowd a few sets, so that back-invalidations meet requests.
  task automatic random_setup(int unsigned cores, int unsigned amus, int unsigned sets, int unsigned per_set);
    line_addr_t lines[$];
    for (int s = 0; s < sets; s++) begin
      int unsigned set = $urandom_range(env.sf_sets - 1);
      for (int k = 0; k < per_set; k++) lines.push_back(env.set_line(set, k));
    end
    for (int i = 0; i < cores + amus; i++) begin
      hn_node n = (i < cores) ? core(1 + i * 3) : amu(1 + i * 3);
      n.active = 1'b1;
      n.pool = lines;
      n.rate_pct = urange(5, 30);
      n.capacity = urange(2, 10);
      n.snoop_delay_max = urange(1, 30);
      n.gack_delay_max = urange(0, 12);
      n.keep_shared_pct = urange(0, 100);
      n.clean_data_pct = urange(0, 100);
      n.silent_pct = urange(0, 100);
    end
  endtask

  task automatic random_run(int unsigned length);
    env.traffic = 1'b1;
    cycles(length);
    env.traffic = 1'b0;
  endtask

  `include "amu_hn_tb_tests_flow.svh"
  `include "amu_hn_tb_tests_error.svh"
  `include "amu_hn_tb_tests_race.svh"
  `include "amu_hn_tb_tests_perf.svh"
  `include "amu_hn_tb_tests_model.svh"
  `include "amu_hn_tb_tests_obligations.svh"

  // SMOKE
  task automatic test_smoke();
    hn_node a = core(1);
    hn_node b = amu(2);
    line_addr_t lines[$];
    for (int i = 0; i < 4; i++) lines.push_back(fresh_line());
    foreach (lines[i]) make_unique(b, lines[i], 1'b1);
    foreach (lines[i]) write_back(b, lines[i]);
    foreach (lines[i]) req(a, 2'(REQ_READ_SHARED), lines[i]);
    foreach (lines[i]) make_unique(b, lines[i], i % 2 == 0);
  endtask

  task automatic test_random(int unsigned length);
    random_setup(6, 2, 4, env.sf_ways + 2);
    random_run(length);
  endtask

  // Memory errors under random traffic, each on the next access of a pool line
  task automatic test_random_errors(int unsigned length);
    line_addr_t pool[$];
    random_setup(6, 2, 4, env.sf_ways + 2);
    pool = env.nodes[env.used[0]].pool;
    env.traffic = 1'b1;
    for (int c = 0; c < length; c++) begin
      if (chance(1)) env.mem.read_errors[pool[$urandom_range(pool.size() - 1)]] = 1;
      if (chance(1)) env.mem.write_errors[pool[$urandom_range(pool.size() - 1)]] = 1;
      @(env.tick);
    end
    env.traffic = 1'b0;
    env.mem.read_errors.delete();
    env.mem.write_errors.delete();
    wait_quiet();
    if (env.mem.read_errors_sent == 0 || env.mem.write_errors_sent == 0)
      tb_fail("no read or no write error reached the home node");
    expect_err = '0;
    expect_err[ERR_BIT_MEM_READ] = 1'b1;
    expect_err[ERR_BIT_MEM_WRITE] = 1'b1;
    $display("INFO read errors %0d write errors %0d", env.mem.read_errors_sent, env.mem.write_errors_sent);
  endtask

  // RUN
  task automatic run(string name);
    env.max_cycles = 400_000;
    // a small MWR credit pool lets a test stop memory writes at once
    if (name inside {"hn_err_no_credit", "hn_pools_full", "hn_wb_waits_for_tracker"}) env.mwr_credits.pool = 2;
    // outbound pools are handed out at link-up, so back-pressure is set before it
    if (name inside {"hn_random", "hn_random_errors", "hn_random_wb_data", "hn_reset_traffic"}) begin
      env.set_backpressure(1, 6, 20);
      env.mem.jitter = 40;
    end
    wait_link();
    cycles(2);
    case (name)
      "hn_smoke": test_smoke();
      "hn_random": test_random(env.sf_sets > 64 ? 12_000 : 30_000);
      "hn_random_errors": test_random_errors(env.sf_sets > 64 ? 8_000 : 20_000);
      "hn_flow_rs_miss": test_flow_rs_miss();
      "hn_flow_rs_shared": test_flow_rs_shared();
      "hn_flow_rs_owner": test_flow_rs_owner();
      "hn_flow_ru_miss": test_flow_ru_miss();
      "hn_flow_ru_shared": test_flow_ru_shared();
      "hn_flow_ru_owner": test_flow_ru_owner();
      "hn_flow_own_owner": test_flow_own_owner();
      "hn_flow_read_once": test_flow_read_once();
      "hn_flow_write_unique": test_flow_write_unique();
      "hn_flow_write_back": test_flow_write_back();
      "hn_flow_evict": test_flow_evict();
      "hn_flow_back_inval": test_flow_back_inval();
      "hn_err_mem_read": test_err_mem_read();
      "hn_err_mem_write": test_err_mem_write();
      "hn_err_decode": test_err_decode();
      "hn_err_node": test_err_node();
      "hn_err_no_credit": test_err_no_credit();
      "hn_err_protocol": test_err_protocol();
      "hn_regs": test_regs();
      "hn_owner_snoop_states": test_owner_snoop_states();
      "hn_same_line_back_to_back": test_same_line_back_to_back();
      "hn_chain_on_ending_tracker": test_chain_on_ending_tracker();
      "hn_writeback_meets_victim": test_writeback_meets_victim();
      "hn_set_spacing": test_set_spacing();
      "hn_full_filter": test_full_filter();
      "hn_write_error_reused_tracker": test_write_error_reused_tracker();
      "hn_race_wb_snoop": test_race_wb_snoop();
      "hn_race_evict_snoop": test_race_evict_snoop();
      "hn_race_wb_gack": test_race_wb_gack();
      "hn_race_chain_bi": test_race_chain_bi();
      "hn_pools_full": test_pools_full();
      "hn_retry_reserve": test_retry_reserve();
      "hn_reserve_timeout": test_reserve_timeout();
      "hn_write_slots_full": test_write_slots_full();
      "hn_coarse": test_coarse();
      "hn_reset_traffic": test_reset_traffic();
      "hn_first_access": test_first_access();
      "hn_perf_latency": test_perf_latency();
      "hn_perf_read_unique": test_perf_read_unique();
      "hn_perf_read_write": test_perf_read_write();
      "hn_perf_full_filter": test_perf_full_filter();
      "hn_perf_snoop": test_perf_snoop();
      "hn_model_grant_ack_holds_line": test_model_grant_ack_holds_line();
      "hn_model_stale_amu_snoop": test_model_stale_amu_snoop();
      "hn_model_bi_reuse_under_chain": test_model_bi_reuse_under_chain();
      "hn_model_wake_in_end_cycle": test_model_wake_in_end_cycle();
      "hn_model_victim_in_h1_retried": test_model_victim_in_h1_retried();
      "hn_wb_waits_for_tracker": test_wb_waits_for_tracker();
      "hn_err_mem_read_restore": test_err_mem_read_restore();
      "hn_err_shared_data": test_err_shared_data();
      "hn_snoop_data_while_writeback_waits": test_snoop_data_while_writeback_waits();
      "hn_err_snoop_data_near_writeback": test_err_snoop_data_near_writeback();
      "hn_random_wb_data": test_random_wb_data(env.sf_sets > 64 ? 12_000 : 30_000);
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
    finish();
  endtask
endclass
