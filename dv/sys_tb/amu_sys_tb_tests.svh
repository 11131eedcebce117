// SYSTEM TESTS
class sys_tests;
  sys_env env;

  function new(sys_env env);
    this.env = env;
  endfunction

  task automatic run(string name);
    case (name)
      "sys_shared_lines": shared_lines();
      "sys_cold_lines": cold_lines();
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // BRING-UP
  task automatic start();
    env.wait_cycles(8);
    env.rst_n = 1'b1;
    while (!(env.mesh.amu_link && env.mesh.hn_link && env.mem.link_seen && env.fabric.link_seen))
      @(env.tick);
    env.wait_cycles(2 * MESH_ENTRIES);
    env.apb_write(env.hn_apb, HN_REG_ERR_IRQ_EN, 32'h1F);
  endtask

  task automatic wait_until_quiet(string what, int unsigned limit);
    int unsigned since = env.cycle;
    forever begin
      bit quiet = env.mesh.empty() && env.mem.idle() && env.fabric.idle();
      foreach (env.cores[k]) quiet &= env.cores[k].quiet();
      if (quiet) break;
      if (env.cycle - since > limit)
        tb_fail($sformatf("%s not finished after %0d cycles\n%s", what, limit, env.summary()));
      @(env.tick);
    end
  endtask

  // DRAIN AND FINAL CHECKS
  task automatic drain_and_check();
    bit [31:0] value;
    int unsigned since;

    // AMU drain, with the cores still at work so that its WriteBacks meet their snoops
    env.apb_write(env.amu_apb, amu_pkg::REG_CTRL, 32'h3);
    env.fabric.return_credits = 1'b1;
    since = env.cycle;
    forever begin
      env.apb_read(env.amu_apb, amu_pkg::REG_STATUS, value);
      if (value[0]) break;
      if (env.cycle - since > 200_000)
        tb_fail($sformatf("AMU drain not done after 200000 cycles\n%s", env.summary()));
      env.wait_cycles(16);
    end
    $display("INFO AMU drain done in %0d cycles", env.cycle - since);
    foreach (env.cores[k]) env.cores[k].traffic = 1'b0;
    wait_until_quiet("traffic", 200_000);

    // cores give their lines back
    foreach (env.cores[k]) env.cores[k].flush(env.cycle);
    wait_until_quiet("core flush", 100_000);
    since = env.cycle;
    forever begin
      env.apb_read(env.hn_apb, HN_REG_STATUS, value);
      if (!value[1] && env.mem.idle() && env.mesh.empty()) break;
      if (env.cycle - since > 10_000) tb_fail("home node still busy 10000 cycles after the flush");
      env.wait_cycles(8);
    end

    // line values
    foreach (env.ref_model.lines[line]) begin
      sys_line entry = env.ref_model.lines[line];
      string error = env.ref_model.check_amu_line(entry);
      line_data_t memory = env.mem.read(line);
      if (error != "") tb_fail($sformatf("AMU ops on line %h: %s", line, error));
      if (entry.owner >= 0)
        tb_fail($sformatf(
                "line %h still owned by %s after the drain and flush",
                line,
                env.ref_model.owner_name(
                    entry.owner
                )
                ));
      if (memory !== entry.value)
        tb_fail($sformatf("final memory of line %h: %s", line, line_diff(memory, entry.value)));
    end

    // error registers
    env.apb_read(env.hn_apb, HN_REG_ERR_STATUS, value);
    if (value != 0) begin
      bit [31:0] capture0, capture1, capture2;
      line_addr_t line;
      env.apb_read(env.hn_apb, HN_REG_ERR_CAPTURE0, capture0);
      env.apb_read(env.hn_apb, HN_REG_ERR_CAPTURE1, capture1);
      env.apb_read(env.hn_apb, HN_REG_ERR_CAPTURE2, capture2);
      line = {capture2[9:0], capture1};
      tb_fail($sformatf(
              "home node ERR_STATUS %h, first error bit %0d node %0d opcode %h line %h, interrupt in cycle %0d\n%s",
              value,
              capture0[23:20],
              capture0[7:0],
              capture0[19:16],
              line,
              env.hn_irq_cycle,
              env.summary()
              ));
    end
    env.apb_read(env.amu_apb, amu_pkg::REG_ERR_STATUS, value);
    if ((value & ~(32'(1) << amu_pkg::ERR_BIT_PROTOCOL)) != 0)
      tb_fail($sformatf("AMU ERR_STATUS %h", value));
    if (value[amu_pkg::ERR_BIT_PROTOCOL] && env.mesh.amu_snoops_fetching == 0)
      tb_fail("AMU PROTOCOL error without a snoop of a line it was fetching");
    report();
  endtask

  task automatic report();
    bit [31:0] lookups, back_invals, retries, stale;
    int unsigned ops = 0;
    int unsigned lines_used = 0;
    env.apb_read(env.hn_apb, HN_REG_CNT_LOOKUPS, lookups);
    env.apb_read(env.hn_apb, HN_REG_CNT_BACK_INVALS, back_invals);
    env.apb_read(env.hn_apb, HN_REG_CNT_RETRIES, retries);
    env.apb_read(env.hn_apb, HN_REG_CNT_STALE_WBS, stale);
    foreach (env.ref_model.lines[line]) begin
      ops += env.ref_model.lines[line].ops.size();
      lines_used++;
    end
    $display(
        "INFO %0d cycles, %0d lines, %0d AMU ops in %0d AMU tenures, %0d WriteUniques taken effect",
        env.cycle, lines_used, ops, env.ref_model.amu_epochs, env.ref_model.wu_commits);
    $display(
        "INFO home node counters: %0d lookups, %0d back-invalidations, %0d Retries, %0d stale WriteBacks",
        lookups, back_invals, retries, stale);
    $write("%s", env.summary());
  endtask

  // TESTS
  task automatic shared_lines();
    line_addr_t shared[$];
    line_addr_t own[$];
    int unsigned total = 10000;

    // Four shared lines compete for one filter set and four sit in sets of
    // their own. The AMU also works on lines of its own, which fills the
    // filter and the request trackers.
    for (int k = 0; k < 4; k++) shared.push_back(42'h1000 + 42'(k * 16));
    for (int k = 0; k < 4; k++) shared.push_back(42'h2000 + 42'(k + 1));
    for (int k = 0; k < 24; k++) own.push_back(42'h8000 + 42'(k * 5));
    foreach (env.cores[k]) begin
      foreach (shared[i]) env.cores[k].add_line(shared[i]);
      env.cores[k].traffic  = 1'b1;
      env.cores[k].activity = 25;
    end
    for (int i = 0; i < total; i++)
      env.fabric.push(env.fabric.make_op(chance(80) ? shared[urange(0, 7)] : own[urange(0, 23)]));
    env.fabric.send_percent = 30;

    start();
    while (env.fabric.answered < total) @(env.tick);
    drain_and_check();
  endtask

  task automatic cold_lines();
    int unsigned total = 2256;
    int unsigned first;
    int unsigned last;
    real rate;
    for (int i = 0; i < total; i++) env.fabric.push(env.fabric.make_op(42'h40_0000 + 42'(i)));
    start();
    while (env.fabric.answered < total) @(env.tick);
    first = env.fabric.rsp_cycles[255];
    last  = env.fabric.rsp_cycles[total-1];
    rate  = real'(total - 256) / real'(last - first);
    $display("MEASURE sys_cold_lines %0.3f", rate);
    $display("INFO the AMU alone against its own home model measures 0.519 on cold_line_stream");
    drain_and_check();
  endtask
endclass
