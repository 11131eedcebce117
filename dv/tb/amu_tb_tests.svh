// RANDOM TRAFFIC SETTINGS
class amu_traffic;
  int unsigned ops = 1000;
  line_addr_t base;
  int unsigned pool = 64;
  int unsigned hot = 4;
  int unsigned hot_percent = 30;
  int unsigned error_percent = 2;
  int unsigned gap_percent = 20;
  int unsigned gap_max = 20;
  int unsigned sources = 64;
  int unsigned credit_returns = 0;
  int unsigned cas_hit_percent = 60;
  int unsigned max_queue = 16;
  int unsigned sync_percent = 0;  // barrier ops and waits, when the sync engine is built
  int unsigned barriers = 8;  // barrier ids the sync ops use, from 0
endclass

// TEST LIBRARY
class amu_tb_tests;
  amu_tb_env env;
  amu_tb_cfg cfg;
  line_addr_t next_line;
  bit [LINE_W-1:0] shadow[line_addr_t];
  bit protocol_errors_sent;  // the test sends messages the protocol forbids
  int unsigned p2_drops;  // issue picks dropped in P2, sampled from the design for reports only
  int unsigned src_rr;

  function new(amu_tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    next_line = line_addr_t'({$urandom(), $urandom()}) & ~line_addr_t'(16'hFFFF);
    env.model.sync.rsp_sink = env.sink;
    env.model.sync.apb = env.apb;
    env.model.sync.wake_bound = knob("WAKE_BOUND", env.model.sync.wake_bound);
  endfunction

  // A plusarg of the same name overrides a test setting when a failure is reduced.
  function int unsigned knob(string name, int unsigned value);
    int unsigned v;
    if ($value$plusargs({name, "=%d"}, v)) return v;
    return value;
  endfunction

  // STIMULUS HELPERS
  function line_addr_t fresh_line();
    return next_line++;
  endfunction

  function line_addr_t fresh_block(int unsigned n);
    line_addr_t first = next_line;
    next_line += n;
    return first;
  endfunction

  function int unsigned any_src();
    src_rr = (src_rr + 1 + $urandom_range(6)) % cfg.sources;
    return src_rr;
  endfunction

  function amu_op mk(logic [3:0] opcode, amu_size_e size, addr_t addr, bit [63:0] data,
                     bit [63:0] compare = 64'd0, int src = -1);
    amu_op op = new();
    op.flit = '0;
    op.flit.opcode = amu_opcode_e'(opcode);
    op.flit.size = size;
    op.flit.addr = addr;
    op.flit.data = data;
    op.flit.compare = compare;
    op.flit.src = src_t'((src < 0) ? any_src() : src);
    return op;
  endfunction

  function bit [LINE_W-1:0] shadow_line(line_addr_t line);
    if (!shadow.exists(line)) shadow[line] = env.mem.initial_value(line);
    return shadow[line];
  endfunction

  // Generator guess of a word, assuming every earlier op was performed.
  function bit [63:0] guess(addr_t addr, amu_size_e size);
    bit [LINE_W-1:0] line = shadow_line(line_of(addr));
    bit [63:0] value = '0;
    for (int b = 0; b < size_bytes(size); b++)
    value[8*b+:8] = line[8*(addr[LINE_OFFSET_W-1:0]+b)+:8];
    return value;
  endfunction

  function void predict(amu_op op);
    amu_op probe;
    amu_status_e st;
    bit [63:0] old;
    bit wrote;
    bit [LINE_W-1:0] line;
    if (op.flit.opcode == OP_FADD) begin
      if (!cfg.fp_en || op.flit.size inside {SIZE_1B, SIZE_8B} || op.flit.addr % size_bytes(
              op.flit.size
          ) != 0)
        return;
    end else if (!is_int_op(
            op.flit.opcode
        ) || op.flit.size inside {SIZE_1B, SIZE_2B} || op.flit.addr % size_bytes(
            op.flit.size
        ) != 0)
      return;
    line = shadow_line(line_of(op.flit.addr));
    env.model.execute(op, line, line, st, old, wrote);
    shadow[line_of(op.flit.addr)] = line;
  endfunction

  function void send(amu_op op, int unsigned at = 0);
    op.not_before = at;
    predict(op);
    env.drv.push(op);
  endfunction


  // TIMING HELPERS
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(env.tick);
  endtask

  task automatic wait_quiet(int unsigned timeout = 100000);
    int unsigned start = env.cycle;
    int unsigned woke = 0;
    while (env.drv.queue.size() != 0 || env.model.outstanding.size() != 0) begin
      // waits left parked with nothing else in flight are woken
      if (env.drv.queue.size() == 0 && env.model.sync.only_parked_left() &&
          env.cycle > env.model.last_progress + 50 && env.cycle > woke + 400) begin
        woke = env.cycle;
        wake_parked();
      end
      @(env.tick);
      if (env.cycle > start + timeout)
        tb_fail($sformatf("requests still outstanding after %0d cycles", timeout));
    end
  endtask

  task automatic wait_home_idle(int unsigned timeout = 20000);
    int unsigned start = env.cycle;
    while (env.home.busy()) begin
      @(env.tick);
      if (env.cycle > start + timeout)
        tb_fail($sformatf(
                "home transactions still open after %0d cycles: %s", timeout, env.home.busy_text()
                ));
    end
  endtask

  task automatic wait_queue_below(int unsigned n);
    while (env.drv.queue.size() >= n) @(env.tick);
  endtask

  task automatic wait_ru(line_addr_t line, output int unsigned cycle,
                         input int unsigned timeout = 5000);
    int unsigned start = env.cycle;
    while (!env.home.ru_cycle.exists(
        line
    )) begin
      @(env.tick);
      if (env.cycle > start + timeout)
        tb_fail($sformatf("no ReadUnique for line 0x%011h after %0d cycles", line, timeout));
    end
    cycle = env.home.ru_cycle[line];
  endtask

  task automatic wait_response(amu_op op, int unsigned timeout = 20000);
    int unsigned start = env.cycle;
    while (!op.have_rsp) begin
      @(env.tick);
      if (env.cycle > start + timeout)
        tb_fail($sformatf("no response after %0d cycles to %s", timeout, op.describe()));
    end
  endtask

  // APB
  task automatic apb_write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    amu_apb_xfer x = env.apb.push(1'b1, addr, data);
    while (!x.done) @(env.tick);
    slverr = x.slverr;
  endtask

  task automatic apb_read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    amu_apb_xfer x = env.apb.push(1'b0, addr, 32'd0);
    while (!x.done) @(env.tick);
    data   = x.rdata;
    slverr = x.slverr;
  endtask

  task automatic reg_write(bit [11:0] addr, bit [31:0] data);
    bit err;
    apb_write(addr, data, err);
    if (err) tb_fail($sformatf("PSLVERR on write to register 0x%03h", addr));
  endtask

  task automatic reg_expect(bit [11:0] addr, bit [31:0] mask, bit [31:0] expect_value, string what);
    bit [31:0] data;
    bit err;
    apb_read(addr, data, err);
    if (err) tb_fail($sformatf("PSLVERR on read of register 0x%03h (%s)", addr, what));
    if ((data & mask) != (expect_value & mask))
      tb_fail($sformatf(
              "%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
              what,
              addr,
              data,
              expect_value,
              mask
              ));
  endtask

  // The home checks each resend against the value of the write, and against
  // either value for a Retry close to the write's access cycle.
  task automatic write_backoff(bit [31:0] value);
    amu_apb_xfer x = env.apb.push(1'b1, REG_RETRY_BACKOFF, value);
    while (!x.done) @(env.tick);
    if (x.slverr) tb_fail("PSLVERR on write to RETRY_BACKOFF");
    env.home.set_retry_backoff(value[11:0], x.end_cycle);
  endtask

  // RESET AND END OF TEST
  task automatic start(int unsigned reset_cycles = 8);
    env.reset_request = 1'b1;
    wait_cycles(1);
    env.checks_on = 1'b1;
    wait_cycles(reset_cycles);
    env.release_request = 1'b1;
    wait_link_up();
  endtask

  task automatic wait_link_up(int unsigned timeout = 200);
    int unsigned start = env.cycle;
    while (!(env.drv.link_seen && env.home.link_seen && env.sink.link_seen)) begin
      @(env.tick);
      if (env.cycle > start + timeout)
        tb_fail($sformatf("link-up not seen %0d cycles after reset", timeout));
    end
  endtask

  task automatic unit_reset(int unsigned cycles);
    env.reset_request = 1'b1;
    wait_cycles(cycles + 1);
    env.release_request = 1'b1;
    wait_link_up();
  endtask

  // Every touched line is read back with OR 0 so the model checks the whole
  // line, then lines no longer held are compared with the home memory.
  task automatic read_back();
    line_addr_t all[$];
    foreach (env.model.lines[l]) all.push_back(l);
    foreach (all[i]) begin
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        wait_queue_below(16);
        send(mk(OP_OR, SIZE_8B, addr_of(all[i], 8 * w), 64'd0));
      end
    end
    wait_quiet();
  endtask

  task automatic finish(bit with_read_back = 1'b1);
    bit held[line_addr_t];
    wait_quiet();
    if (with_read_back) read_back();
    wait_home_idle();
    wait_cycles(20);
    env.home.end_check(env.cycle);
    env.home.held_lines(held);
    env.model.final_check(held);
    // A run that kept the protocol ends with no protocol error. A snoop of a
    // line we are fetching may raise one, so such runs are not checked.
    if (!protocol_errors_sent && env.home.snoop_by_state[HL_FETCH] == 0)
      reg_expect(REG_ERR_STATUS, 32'h1 << ERR_BIT_PROTOCOL, 32'h0,
                 "ERR_STATUS.PROTOCOL at the end of a run that kept the protocol");
    $display(
        "INFO %0d requests answered, %0d ReadUnique (%0d retried), %0d grants (%0d with error), %0d WriteBack, %0d Evict, %0d releases checked",
        env.model.answered, env.home.ru_count, env.home.retry_count, env.home.grant_count,
        env.home.grant_error_count, env.home.writeback_count, env.home.evict_count,
        env.model.wb_checks);
  endtask

  // RANDOM TRAFFIC
  function amu_op random_error_op(line_addr_t line);
    int unsigned kind = $urandom_range(4);
    addr_t addr = addr_of(line, 8 * $urandom_range(7));
    case (kind)
      0: return mk(4'hE, SIZE_8B, addr, rand64());
      1: return mk(OP_FADD, SIZE_4B, addr, rand64());
      2: return mk(OP_BARRIER_ARRIVE + $urandom_range(2), SIZE_8B, addr, rand64());
      3: return mk($urandom_range(9), amu_size_e'($urandom_range(1)), addr, rand64());
      default:
      return mk(
          $urandom_range(9), SIZE_8B, addr + 4 * $urandom_range(1) + $urandom_range(3), rand64()
      );
    endcase
  endfunction

  function amu_op random_op(line_addr_t line, int unsigned cas_hit_percent);
    amu_size_e size = chance(50) ? SIZE_8B : SIZE_4B;
    addr_t addr = addr_of(line, (size == SIZE_8B) ? 8 * $urandom_range(7) : 4 * $urandom_range(15));
    logic [3:0] opcode = $urandom_range(9);
    bit [63:0] data;
    bit [63:0] compare = rand64();
    case ($urandom_range(
        5
    ))
      0: data = $urandom_range(15);
      1: data = -$urandom_range(15);
      2: data = 64'h8000_0000_8000_0000 >> $urandom_range(1);
      default: data = rand64();
    endcase
    if (opcode == OP_CAS && chance(cas_hit_percent)) compare = guess(addr, size);
    // FADD draws only when built, so streams without FP stay as they were
    if (cfg.fp_en && chance(fadd_percent)) return random_fadd(line);
    return mk(opcode, size, addr, data, compare);
  endfunction

  task automatic traffic(amu_traffic t);
    int unsigned returns_left = t.credit_returns;
    int unsigned saved_sources = cfg.sources;
    cfg.sources = t.sources;
    for (int unsigned i = 0; i < t.ops; i++) begin
      line_addr_t line;
      amu_op op;
      int unsigned at = 0;
      wait_queue_below(t.max_queue);
      if (chance(t.hot_percent)) line = t.base + $urandom_range(t.hot - 1);
      else line = t.base + $urandom_range(t.pool - 1);
      if (chance(t.error_percent)) op = random_error_op(line);
      else if (cfg.sync_en && chance(t.sync_percent)) op = random_sync_op(line, t.barriers);
      else op = random_op(line, t.cas_hit_percent);
      if (returns_left > 0 && $urandom_range(t.ops) < t.credit_returns) begin
        op.flit.opcode = OP_CREDIT_RETURN;
        returns_left--;
      end
      if (chance(t.gap_percent)) begin
        // a gap counts from the last op queued
        int unsigned last = env.cycle;
        if (env.drv.queue.size() > 0) last = env.drv.queue[$].not_before;
        if (last < env.cycle) last = env.cycle;
        at = last + $urandom_range(t.gap_max, 1);
      end
      send(op, at);
    end
    cfg.sources = saved_sources;
  endtask

  `include "amu_tb_tests_fp.svh"
  `include "amu_tb_tests_issue.svh"
  `include "amu_tb_tests_close.svh"
  `include "amu_tb_tests_sync.svh"
  `include "amu_tb_tests_flow.svh"

  `include "amu_tb_tests_power.svh"
  `include "amu_tb_tests_review.svh"
  `include "amu_tb_tests_directed.svh"
  `include "amu_tb_tests_snoop_order.svh"
  `include "amu_tb_tests_snoop_drain.svh"
  `include "amu_tb_tests_evict.svh"
  `include "amu_tb_tests_progress.svh"
  `include "amu_tb_tests_credit_hit.svh"
  // TESTS
  task automatic run(string name);
    case (name)
      "regs": test_regs();
      "op_swap": test_op(OP_SWAP);
      "op_cas": test_op(OP_CAS);
      "op_add": test_op(OP_ADD);
      "op_and": test_op(OP_AND);
      "op_or": test_op(OP_OR);
      "op_xor": test_op(OP_XOR);
      "op_smin": test_op(OP_SMIN);
      "op_smax": test_op(OP_SMAX);
      "op_umin": test_op(OP_UMIN);
      "op_umax": test_op(OP_UMAX);
      "cas_success": test_cas_success();
      "cas_fail": test_cas_fail();
      "hit": test_hit();
      "miss": test_miss();
      "chain_fetching": test_chain_fetching();
      "back_to_back_miss": test_back_to_back_miss();
      "append_meets_last_issue": test_append_meets_last_issue();
      "fill_first_op_writes_nothing": test_fill_first_op_writes_nothing();
      "evict_hits": test_evict_hits();
      "decode_errors": test_decode_errors();
      "grant_error": test_grant_error();
      "rsp_backpressure": test_rsp_backpressure();
      "retry": test_retry();
      "credit_return": test_credit_return();
      "reset_mid_traffic": test_reset_mid_traffic();
      "reset_first_cycle": test_reset_first_cycle();
      "random": test_random();
      "hit_latency_opcodes": test_hit_latency_opcodes();
      "hit_latency_idle": test_hit_latency_idle();
      "same_line_stream": test_same_line_stream();
      "cold_line_stream": test_cold_line_stream();
      "protocol_error": test_protocol_error();
      "drain": test_drain();
      "drain_parked_waiter": test_drain_parked_waiter();
      "drain_ingress_credits": test_drain_ingress_credits();
      "drain_snoop": test_drain_snoop();
      "drain_idle_lines": test_drain_idle_lines();
      "drain_reset_first_cycle": test_drain_reset_first_cycle();
      "regs_fields": test_regs_fields();
      "idle_power": test_idle_power();
      "idle_gate_races": test_idle_gate_races();
      "power_random": test_power_random();
      "gated_credits": test_gated_credits();
      "idle_gate_races_parked": test_idle_gate_races_parked();
      "drain_parked_gated": test_drain_parked_gated();
      "snoop_not_held": test_snoop_not_held();
      "snoop_between_grant_and_first_op": test_snoop_between_grant_and_first_op();
      "snoop_races_hit": test_snoop_races_hit();
      "snoop_forward_progress": test_snoop_forward_progress();
      "snoop_dirty_and_clean": test_snoop_dirty_and_clean();
      "snoop_crosses_writeback": test_snoop_crosses_writeback();
      "snoop_bound": test_snoop_bound();
      "hit_latency_fp_background": test_hit_latency_fp_background();
      "snoop_meets_eviction": test_snoop_meets_eviction();
      "snoop_meets_eviction_placed": test_snoop_meets_eviction_placed();
      "reset_pending_snoop": test_reset_pending_snoop();
      "fadd_ops": test_fadd_ops();
      "fp_int_mix": test_fp_int_mix();
      "fp_snoop": test_fp_snoop();
      "fp_random": test_fp_random();
      "same_line_fp_lanes": test_same_line_fp_lanes();
      "issue_hold_error_waiting": test_issue_hold_error_waiting();
      "fp_hold_other_line": test_fp_hold_other_line();
      "close_stream_sweep": test_close_stream_sweep();
      "close_fp_hold": test_close_fp_hold();
      "close_after_grant": test_close_after_grant();
      "close_small_random": test_close_small_random();
      "close_one_entry": test_close_one_entry();
      "close_snoop_contended": test_close_snoop_contended();
      "close_idle_status": test_close_idle_status();
      "barrier_basic": test_barrier_basic();
      "barrier_generation_wrap": test_barrier_generation_wrap();
      "barrier_setup_race": test_barrier_setup_race();
      "barrier_wakes_together": test_barrier_wakes_together();
      "barrier_arrival_rate": test_barrier_arrival_rate();
      "wait_addr": test_wait_addr();
      "wait_barrier": test_wait_barrier();
      "wait_drain": test_wait_drain();
      "sync_random": test_sync_random();
      "sync_reset": test_sync_reset();
      "sync_absent": test_sync_absent();
      "barrier_setup_held": test_barrier_setup_held();
      "barrier_setup_dropped": test_barrier_setup_dropped();
      "barrier_setup_error": test_barrier_setup_error();
      "barrier_setup_absent": test_barrier_setup_absent();
      "barrier_setup_drain": test_barrier_setup_drain();
      "barrier_setup_reset": test_barrier_setup_reset();
      "barrier_setup_apb_wait": test_barrier_setup_apb_wait();
      "barrier_out_of_range": test_barrier_out_of_range();
      "request_no_credit": test_request_no_credit();
      "side_chain_meets_p2": test_side_chain_meets_p2();
      "snoop_before_stale_writeback": test_snoop_before_stale_writeback();
      "hit_run_behind_table_op": test_hit_run_behind_table_op();
      "snoop_answer_order": test_snoop_answer_order();
      "snoop_during_drain": test_snoop_during_drain();
      "snoop_grantack_contention": test_snoop_grantack_contention();
      "snoop_progress_boundary": test_snoop_progress_boundary();
      "credit_return_cycle_request": test_credit_return_cycle_request();
      "credit_return_cycle_snoop": test_credit_return_cycle_snoop();
      "credit_return_cycle_grant": test_credit_return_cycle_grant();
      "credit_return_cycle_rsp": test_credit_return_cycle_rsp();
      "hit_beside_fill": test_hit_beside_fill();
      "hit_run_beside_fill": test_hit_run_beside_fill();
      "hit_beside_snoop": test_hit_beside_snoop();
      "hit_beside_snoop_table": test_hit_beside_snoop_table();
      "hit_beside_snooped_table": test_hit_beside_snooped_table();
      "hit_pair_beside_snoop": test_hit_pair_beside_snoop();
      "hit_beside_snoop_hold": test_hit_beside_snoop_hold();
      "hit_pair_beside_snooped": test_hit_pair_beside_snooped();
      "hit_behind_side_ops": test_hit_behind_side_ops();
      "hit_run_beside_snoop": test_hit_run_beside_snoop();
      "snoop_trackers_beside_hits": test_snoop_trackers_beside_hits();
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // REGISTERS
  task automatic test_regs();
    bit [31:0] data;
    bit err;
    bit [11:0] unmapped[] = '{
        12'h014,
        12'h018,
        12'h01C,
        12'h02C,
        12'h030,
        12'h03C,
        12'h050,
        12'h100,
        12'h800,
        12'hFFC
    };
    bit [11:0] unaligned[] = '{12'h001, 12'h002, 12'h003, 12'h00A, 12'h011, 12'h027, 12'h04D};
    bit [31:0] feature = {30'd0, cfg.sync_en, cfg.fp_en};
    start();

    // reset values, reserved bits read 0
    reg_expect(REG_ID, '1, AMU_ID_VALUE, "ID");
    reg_expect(REG_FEATURE, '1, feature, "FEATURE");
    reg_expect(REG_CTRL, '1, 32'h2, "CTRL reset");
    reg_expect(REG_STATUS, '1, 32'h2, "STATUS after reset");
    reg_expect(REG_RETRY_BACKOFF, '1, 32'd16, "RETRY_BACKOFF reset");
    reg_expect(REG_ERR_STATUS, '1, 32'h0, "ERR_STATUS reset");
    reg_expect(REG_ERR_IRQ_EN, '1, 32'h0, "ERR_IRQ_EN reset");
    reg_expect(REG_ERR_CAPTURE, '1, 32'h0, "ERR_CAPTURE reset");
    reg_expect(REG_BAR_SELECT, '1, 32'h0, "BAR_SELECT reset");
    reg_expect(REG_BAR_CONFIG, '1, 32'h0, "BAR_CONFIG reset");
    reg_expect(REG_BAR_GEN, '1, 32'h0, "BAR_GEN reset");
    reg_expect(REG_BAR_STATUS, '1, 32'h0, "BAR_STATUS reset");

    // read-write fields with random PSTRB, which is ignored
    reg_write(REG_CTRL, 32'hFFFF_FFFE);
    reg_expect(REG_CTRL, '1, 32'h2, "CTRL written with DRAIN clear");
    reg_write(REG_CTRL, 32'h0);
    reg_expect(REG_CTRL, '1, 32'h0, "CTRL written 0");
    reg_write(REG_CTRL, 32'h2);
    reg_expect(REG_CTRL, '1, 32'h2, "CTRL written 2");
    for (int i = 0; i < 8; i++) begin
      bit [31:0] value = (i == 0) ? 32'hFFFF_FFFF : $urandom();
      reg_write(REG_RETRY_BACKOFF, value);
      reg_expect(REG_RETRY_BACKOFF, '1, value & 32'hFFF, "RETRY_BACKOFF");
      reg_write(REG_ERR_IRQ_EN, value);
      reg_expect(REG_ERR_IRQ_EN, '1, value & 32'h7F, "ERR_IRQ_EN");
      if (env.o_irq) tb_fail("irq_o high with no error recorded");
    end
    reg_write(REG_RETRY_BACKOFF, 32'd16);
    reg_write(REG_ERR_IRQ_EN, 32'h0);

    // read-only registers ignore writes
    reg_write(REG_ID, 32'h0);
    reg_expect(REG_ID, '1, AMU_ID_VALUE, "ID after write");
    reg_write(REG_FEATURE, 32'hFFFF_FFFF);
    reg_expect(REG_FEATURE, '1, feature, "FEATURE after write");
    reg_write(REG_ERR_CAPTURE, 32'hFFFF_FFFF);
    reg_expect(REG_ERR_CAPTURE, '1, 32'h0, "ERR_CAPTURE after write");
    reg_write(REG_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_STATUS, '1, 32'h2, "STATUS after write");
    reg_write(REG_ERR_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_ERR_STATUS, '1, 32'h0, "ERR_STATUS after W1C");

    // barrier registers
    if (!cfg.sync_en) begin
      reg_write(REG_BAR_SELECT, 32'h15);
      apb_write(REG_BAR_CONFIG, 32'h0301, err);
      if (!err) tb_fail("no PSLVERR on a setup write without the sync engine");
      apb_write(REG_BAR_GEN, 32'h1234, err);
      if (!err) tb_fail("no PSLVERR on a setup write without the sync engine");
      reg_expect(REG_BAR_SELECT, '1, 32'h0, "BAR_SELECT without sync engine");
      reg_expect(REG_BAR_CONFIG, '1, 32'h0, "BAR_CONFIG without sync engine");
      reg_expect(REG_BAR_GEN, '1, 32'h0, "BAR_GEN without sync engine");
      reg_expect(REG_BAR_STATUS, '1, 32'h0, "BAR_STATUS without sync engine");
    end

    // unmapped and unaligned addresses answer PSLVERR and read 0
    foreach (unmapped[i]) begin
      apb_write(unmapped[i], $urandom(), err);
      if (!err) tb_fail($sformatf("no PSLVERR on write of unmapped 0x%03h", unmapped[i]));
      apb_read(unmapped[i], data, err);
      if (!err || data != 0)
        tb_fail($sformatf("read of unmapped 0x%03h: PSLVERR %0d data 0x%08h", unmapped[i], err, data
                ));
    end
    foreach (unaligned[i]) begin
      apb_write(unaligned[i], 32'h0000_0FFF, err);
      if (!err) tb_fail($sformatf("no PSLVERR on write of unaligned 0x%03h", unaligned[i]));
      apb_read(unaligned[i], data, err);
      if (!err || data != 0)
        tb_fail($sformatf(
                "read of unaligned 0x%03h: PSLVERR %0d data 0x%08h", unaligned[i], err, data));
    end
    reg_expect(REG_RETRY_BACKOFF, '1, 32'd16, "RETRY_BACKOFF after unaligned writes");
    reg_expect(REG_ERR_IRQ_EN, '1, 32'h0, "ERR_IRQ_EN after unaligned writes");

    // STATUS.IDLE clears while a line is being fetched
    begin
      line_addr_t line = fresh_line();
      amu_op op = mk(OP_ADD, SIZE_8B, addr_of(line, 0), 64'd1);
      env.home.line_latency[line] = 200;
      send(op);
      wait_cycles(40);
      reg_expect(REG_STATUS, '1, 32'h0, "STATUS with a request outstanding and its line fetched");
      wait_response(op);
    end
    finish();
  endtask

  // ONE OPCODE, EVERY SIZE AND POSITION
  task automatic test_op(amu_opcode_e opcode);
    bit [63:0] edges[] = '{
        64'h0,
        64'h1,
        64'h2,
        64'h7FFF_FFFF,
        64'h8000_0000,
        64'hFFFF_FFFF,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h5555_5555_AAAA_AAAA,
        64'hFFFF_FFFF_0000_0001,
        rand64()
    };
    int unsigned pair = 0;
    start();

    // first op of each line on memory contents
    for (int i = 0; i < 4; i++) begin
      line_addr_t line = fresh_line();
      amu_size_e size = i[0] ? SIZE_4B : SIZE_8B;
      addr_t addr = addr_of(line, 8 * $urandom_range(7) + (i[0] ? 4 * i[1] : 0));
      send(mk(opcode, size, addr, edges[$urandom_range(edges.size()-1)], guess(addr, size)));
    end
    wait_quiet();

    // every pair of edge values at every position: set the word with SWAP, then the op
    foreach (edges[a]) begin
      foreach (edges[b]) begin
        line_addr_t line = (pair % 16 == 0) ? fresh_line() : next_line - 1;
        amu_size_e size = pair[0] ? SIZE_4B : SIZE_8B;
        int unsigned pos = (pair >> 1) % ((size == SIZE_8B) ? 8 : 16);
        addr_t addr = addr_of(line, pos * size_bytes(size));
        bit [63:0] compare = (pair[1] ? edges[a] : edges[a] ^ 64'h1);
        wait_queue_below(8);
        send(mk(OP_SWAP, size, addr, edges[a]));
        send(mk(opcode, size, addr, edges[b], compare), chance(20) ? env.cycle + $urandom_range(8
             ) : 0);
        pair++;
      end
    end

    // both halves of one word back to back
    for (int i = 0; i < 16; i++) begin
      line_addr_t line = fresh_line();
      addr_t addr = addr_of(line, 8 * (i % 8));
      send(mk(opcode, SIZE_4B, addr, edges[i%edges.size()], guess(addr, SIZE_4B)));
      send(mk(opcode, SIZE_4B, addr + 4, edges[(i+5)%edges.size()], guess(addr + 4, SIZE_4B)));
      send(mk(opcode, SIZE_8B, addr, edges[(i+7)%edges.size()], guess(addr, SIZE_8B)));
      send(mk(opcode, SIZE_4B, addr, edges[(i+3)%edges.size()], guess(addr, SIZE_4B)));
    end
    finish();
  endtask

  // COMPARE AND SWAP
  task automatic test_cas_success();
    line_addr_t line;
    start();
    line = fresh_line();
    for (int i = 0; i < 40; i++) begin
      amu_size_e size = i[0] ? SIZE_4B : SIZE_8B;
      addr_t addr = addr_of(line, (size == SIZE_8B) ? 8 * (i % 8) : 4 * (i % 16));
      send(mk(OP_CAS, size, addr, rand64(), guess(addr, size)), chance(30
           ) ? env.cycle + $urandom_range(70) : 0);
    end
    wait_quiet();
    if (env.model.status_count[ST_CMP_FAIL] != 0)
      tb_fail("a compare-and-swap with the current value failed");
    force_eviction(line);
    if (!env.home.wb_log.exists(line) || env.home.wb_log[line][0].kind != WB_WRITEBACK)
      tb_fail($sformatf("line 0x%011h written by compare-and-swap was not written back", line));
    finish();
  endtask

  task automatic test_cas_fail();
    line_addr_t lines_under_test[$];
    start();
    for (int n = 0; n < 4; n++) begin
      line_addr_t line = fresh_line();
      lines_under_test.push_back(line);
      for (int i = 0; i < 12; i++) begin
        amu_size_e size = i[0] ? SIZE_4B : SIZE_8B;
        addr_t addr = addr_of(line, (size == SIZE_8B) ? 8 * (i % 8) : 4 * (i % 16));
        send(mk(OP_CAS, size, addr, rand64(), guess(addr, size) ^ (64'h1 << $urandom_range(31))));
      end
    end
    wait_quiet();
    if (env.model.status_count[ST_CMP_FAIL] != 48)
      tb_fail($sformatf(
              "%0d of 48 failing compare-and-swap answered CMP_FAIL",
              env.model.status_count[ST_CMP_FAIL]
              ));
    foreach (lines_under_test[i]) force_eviction(lines_under_test[i]);
    foreach (lines_under_test[i]) begin
      line_addr_t line = lines_under_test[i];
      foreach (env.home.wb_log[line][k])
      if (env.home.wb_log[line][k].kind != WB_EVICT)
        tb_fail($sformatf(
                "line 0x%011h touched only by failing compare-and-swap was given back with WriteBack",
                line
                ));
    end
    finish();
  endtask

  // Fill the store with other lines until the line is given back.
  task automatic force_eviction(line_addr_t line);
    line_addr_t others = fresh_block(cfg.lines * 2);
    for (int i = 0; i < cfg.lines * 2 && !env.home.wb_log.exists(line); i++) begin
      wait_queue_below(8);
      send(mk(OP_ADD, SIZE_8B, addr_of(others + i, 0), 64'd1));
    end
    wait_quiet();
    wait_cycles(200);
    if (!env.home.wb_log.exists(line))
      tb_fail($sformatf(
              "line 0x%011h still held after %0d other lines were fetched", line, cfg.lines * 2));
  endtask

  // HIT AND MISS
  task automatic test_hit();
    line_addr_t line;
    amu_op first;
    start();
    line  = fresh_line();
    first = mk(OP_ADD, SIZE_8B, addr_of(line, 0), 64'd5);
    send(first);
    wait_response(first);
    for (int i = 0; i < 200; i++) begin
      amu_op op = random_op(line, 60);
      send(op, chance(50) ? env.cycle + $urandom_range(12) : 0);
      if (chance(30)) wait_quiet();
    end
    wait_quiet();
    if (env.home.ru_count != 1)
      tb_fail($sformatf("%0d ReadUnique for one line that stayed held", env.home.ru_count));
    finish();
  endtask

  task automatic test_miss();
    start();
    for (int i = 0; i < 24; i++) begin
      line_addr_t line = fresh_line();
      amu_op op = random_op(line, 50);
      send(op);
      wait_response(op);
      if (env.home.ru_count != i + 1)
        tb_fail($sformatf("%0d ReadUnique after %0d misses", env.home.ru_count, i + 1));
      if (op.rsp_cycle < env.home.grant_cycle[line])
        tb_fail($sformatf(
                "miss answered in cycle %0d before its Grant in cycle %0d",
                op.rsp_cycle,
                env.home.grant_cycle[line]
                ));
      wait_cycles($urandom_range(5));
    end
    // misses to different lines in flight together
    for (int i = 0; i < 64; i++) send(random_op(fresh_line(), 50));
    // lines that differ only in the top address bit
    for (int i = 0; i < 4; i++) begin
      line_addr_t low = fresh_line();
      line_addr_t high = low | (line_addr_t'(1) << (LINE_ADDR_W - 1));
      send(random_op(low, 50));
      send(random_op(high, 50));
    end
    finish();
  endtask

  // A LINE BEING FETCHED
  task automatic test_chain_fetching();
    int unsigned offsets[] = '{
        1,
        2,
        3,
        4,
        5,
        6,
        7,
        10,
        20,
        30,
        45,
        55,
        58,
        59,
        60,
        61,
        62,
        63,
        64,
        65,
        66,
        68,
        70,
        75,
        80
    };
    start();
    for (int round = 0; round < 6; round++) begin
      line_addr_t  line_a = fresh_line();
      line_addr_t  line_b = fresh_line();
      int unsigned t0 = env.cycle + 2;
      send(random_op(line_a, 50), t0);
      if (round >= 3) send(random_op(line_b, 50), t0);
      foreach (offsets[i]) begin
        send(random_op(line_a, 60), t0 + offsets[i]);
        if (round >= 3 && i % 3 == 0) send(random_op(line_b, 60), t0 + offsets[i]);
      end
      wait_quiet();
    end
    finish();
  endtask

  task automatic test_back_to_back_miss();
    start();
    for (int n = 2; n <= 8; n++) begin
      line_addr_t  line = fresh_line();
      int unsigned t0 = env.cycle + 2;
      for (int i = 0; i < n; i++) send(random_op(line, 50), t0 + i);
      wait_quiet();
    end
    // two lines interleaved, then one line from many sources in one burst
    for (int r = 0; r < 8; r++) begin
      line_addr_t  line_a = fresh_line();
      line_addr_t  line_b = fresh_line();
      int unsigned t0 = env.cycle + 2;
      for (int i = 0; i < 8; i++) send(random_op(i[0] ? line_b : line_a, 50), t0 + i);
      wait_quiet();
    end
    begin
      line_addr_t  line = fresh_line();
      int unsigned t0 = env.cycle + 2;
      for (int i = 0; i < 40; i++) send(random_op(line, 50), t0 + i);
    end
    finish();
  endtask

  // APPEND AT THE LAST ISSUE OF A CHAIN
  // The issue cycle of the chain is not visible at the ports, so a request is
  // placed at every offset around it, each on its own line.
  task automatic test_append_meets_last_issue();
    int unsigned latency = 30;
    int unsigned misplaced = 0;
    int unsigned total = 0;
    start();
    for (int chain = 1; chain <= 6; chain++) begin
      for (int offset = -3; offset <= chain + 14; offset++) begin
        line_addr_t line = fresh_line();
        int unsigned ru;
        int unsigned grant;
        amu_op append;
        int unsigned t0 = env.cycle + 1;
        env.home.line_latency[line] = latency;
        for (int i = 0; i < chain; i++) send(random_op(line, 70), t0 + i);
        wait_ru(line, ru);
        grant  = ru + latency;
        append = random_op(line, 80);
        if (int'(grant) + offset <= int'(env.cycle)) tb_fail("append offset already passed");
        send(append, grant + offset);
        wait_quiet();
        total++;
        if (append.arrival != grant + offset) misplaced++;
        if (env.home.grant_cycle[line] != grant)
          tb_fail($sformatf(
                  "Grant of line 0x%011h went out in cycle %0d, planned %0d",
                  line,
                  env.home.grant_cycle[line],
                  grant
                  ));
      end
    end
    $display("INFO %0d appends placed, %0d off their planned cycle", total, misplaced);
    if (misplaced != 0)
      tb_fail($sformatf(
              "%0d of %0d appends could not be sent in their cycle for lack of request credits",
              misplaced,
              total
              ));
    finish();
  endtask

  // FILL WHOSE FIRST OP WRITES NOTHING
  task automatic test_fill_first_op_writes_nothing();
    start();
    for (int n = 0; n < 16; n++) begin
      line_addr_t line = fresh_line();
      amu_size_e size = n[0] ? SIZE_4B : SIZE_8B;
      addr_t addr = addr_of(line, (size == SIZE_8B) ? 8 * (n % 8) : 4 * (n % 16));
      int unsigned t0 = env.cycle + 1;
      amu_op failing = mk(OP_CAS, size, addr, rand64(), guess(addr, size) ^ 64'h10);
      send(failing, t0);
      case (n % 4)
        0: ;  // alone, then hits after the fill
        1: begin  // followed in the next cycle by ops on the same word
          send(mk(OP_ADD, size, addr, 64'd3), t0 + 1);
          send(mk(OP_CAS, size, addr, 64'h1234, guess(addr, size)), t0 + 2);
        end
        2: begin  // ops on other words while the line is fetched
          for (int i = 1; i < 6; i++) send(random_op(line, 80), t0 + 4 * i);
        end
        default: begin  // a second failing compare-and-swap, then a read
          send(mk(OP_CAS, size, addr, rand64(), guess(addr, size) ^ 64'h2), t0 + 1);
          send(mk(OP_OR, SIZE_8B, addr_of(line, 8 * ((n + 1) % 8)), 64'd0), t0 + 2);
        end
      endcase
      wait_response(failing);
      for (int i = 0; i < 8; i++) send(mk(OP_OR, SIZE_8B, addr_of(line, 8 * i), 64'd0));
      send(mk(OP_ADD, size, addr, 64'd1));
      wait_quiet();
    end
    finish();
  endtask

  // EVICTIONS WITH HITS
  task automatic test_evict_hits();
    amu_traffic t = new();
    start();
    cfg.grant_latency_min = 10;
    cfg.grant_latency_max = 60;
    cfg.wback_latency_min = 20;
    cfg.wback_latency_max = 120;
    t.ops = 4000;
    t.base = fresh_block(cfg.lines * 3);
    t.pool = cfg.lines + cfg.lines / 2;
    t.hot = cfg.lines / 3;
    t.hot_percent = 50;
    t.error_percent = 1;
    t.gap_percent = 10;
    t.gap_max = 30;
    traffic(t);
    wait_quiet();
    // a line given back is asked for again at once, from many sources
    for (int i = 0; i < 40; i++) begin
      line_addr_t line = t.base + $urandom_range(t.pool - 1);
      for (int k = 0; k < 4; k++) send(random_op(line, 60));
      for (int k = 0; k < cfg.lines / 2; k++)
      send(random_op(t.base + t.pool + $urandom_range(cfg.lines - 1), 60));
      wait_queue_below(8);
    end
    if (env.home.writeback_count + env.home.evict_count < 100)
      tb_fail($sformatf(
              "only %0d lines given back, eviction not exercised",
              env.home.writeback_count + env.home.evict_count
              ));
    finish();
  endtask

  // DECODE ERRORS
  task automatic check_error_regs(amu_op op, int unsigned bit_index);
    bit [31:0] capture;
    bit [31:0] status;
    bit err;
    apb_read(REG_ERR_STATUS, status, err);
    if (status[6:0] != 7'(1 << bit_index))
      tb_fail($sformatf(
              "ERR_STATUS 0x%02h after %s, expected bit %0d", status[6:0], op.describe(), bit_index
              ));
    apb_read(REG_ERR_CAPTURE, capture, err);
    if (capture != {1'b1, 7'd0, 4'(op.exp_status), 4'(op.flit.opcode), op.flit.txn, op.flit.src})
      tb_fail($sformatf(
              "ERR_CAPTURE 0x%08h after %s answered %s",
              capture,
              op.describe(),
              status_name(
                  op.rsp.status
              )
              ));
  endtask

  task automatic one_error(amu_op op, amu_status_e expect_status, int unsigned bit_index);
    reg_write(REG_ERR_STATUS, 32'h7F);
    send(op);
    wait_response(op);
    if (op.rsp.status != expect_status)
      tb_fail($sformatf(
              "%s answered %s, expected %s",
              op.describe(),
              status_name(
                  op.rsp.status
              ),
              status_name(
                  expect_status
              )
              ));
    check_error_regs(op, bit_index);
  endtask

  task automatic test_decode_errors();
    line_addr_t line;
    start();
    line = fresh_line();
    reg_write(REG_ERR_IRQ_EN, 32'h0);

    // unassigned opcode wins over size and alignment
    one_error(mk(4'hE, SIZE_8B, addr_of(line, 0), 1), ST_ERR_OPCODE, ERR_BIT_OPCODE);
    one_error(mk(4'hE, SIZE_1B, addr_of(line, 3), 1), ST_ERR_OPCODE, ERR_BIT_OPCODE);
    one_error(mk(4'hE, SIZE_8B, addr_of(line, 5), 1), ST_ERR_OPCODE, ERR_BIT_OPCODE);

    // features not built
    if (!cfg.fp_en) begin
      one_error(mk(OP_FADD, SIZE_4B, addr_of(line, 4), 1), ST_ERR_UNSUPPORTED, ERR_BIT_UNSUPPORTED);
      one_error(mk(OP_FADD, SIZE_8B, addr_of(line, 3), 1), ST_ERR_UNSUPPORTED, ERR_BIT_UNSUPPORTED);
      one_error(mk(OP_FADD, SIZE_2B, addr_of(line, 2), 1), ST_ERR_UNSUPPORTED, ERR_BIT_UNSUPPORTED);
    end else begin
      one_error(mk(OP_FADD, SIZE_8B, addr_of(line, 8), 1), ST_ERR_SIZE, ERR_BIT_SIZE);
      one_error(mk(OP_FADD, SIZE_1B, addr_of(line, 1), 1), ST_ERR_SIZE, ERR_BIT_SIZE);
      one_error(mk(OP_FADD, SIZE_4B, addr_of(line, 6), 1), ST_ERR_ALIGN, ERR_BIT_ALIGN);
      one_error(mk(OP_FADD, SIZE_2B, addr_of(line, 1), 1), ST_ERR_ALIGN, ERR_BIT_ALIGN);
    end
    if (!cfg.sync_en) begin
      one_error(mk(OP_BARRIER_ARRIVE, SIZE_8B, 48'd3, 1), ST_ERR_UNSUPPORTED, ERR_BIT_UNSUPPORTED);
      one_error(mk(OP_WAIT_ADDR, SIZE_8B, addr_of(line, 8), 1), ST_ERR_UNSUPPORTED,
                ERR_BIT_UNSUPPORTED);
      one_error(mk(OP_WAIT_ADDR, SIZE_1B, addr_of(line, 3), 1), ST_ERR_UNSUPPORTED,
                ERR_BIT_UNSUPPORTED);
      one_error(mk(OP_WAIT_BARRIER, SIZE_4B, 48'd7, 1), ST_ERR_UNSUPPORTED, ERR_BIT_UNSUPPORTED);
    end

    // bad size, also when misaligned
    for (int op = 0; op <= 9; op++) begin
      one_error(mk(op, SIZE_1B, addr_of(line, 8 + op), 1), ST_ERR_SIZE, ERR_BIT_SIZE);
      one_error(mk(op, SIZE_2B, addr_of(line, 16 + 2 * op + (op % 2)), 1), ST_ERR_SIZE,
                ERR_BIT_SIZE);
    end

    // misaligned
    for (int op = 0; op <= 9; op++) begin
      one_error(mk(op, SIZE_4B, addr_of(line, 4 * op + 1 + op % 3), 1), ST_ERR_ALIGN,
                ERR_BIT_ALIGN);
      one_error(mk(op, SIZE_8B, addr_of(line, 8 * (op % 8) + 4), 1), ST_ERR_ALIGN, ERR_BIT_ALIGN);
      one_error(mk(op, SIZE_8B, addr_of(line, 8 * (op % 8) + 1 + op % 7), 1), ST_ERR_ALIGN,
                ERR_BIT_ALIGN);
    end

    // capture keeps the first error until the status is all zero again
    begin
      amu_op first = mk(4'hE, SIZE_8B, addr_of(line, 0), 1);
      amu_op second = mk(OP_ADD, SIZE_8B, addr_of(line, 2), 1);
      bit [31:0] capture;
      bit [31:0] status;
      bit err;
      reg_write(REG_ERR_STATUS, 32'h7F);
      send(first);
      wait_response(first);
      send(second);
      wait_response(second);
      apb_read(REG_ERR_STATUS, status, err);
      if (status[6:0] != 7'h05)
        tb_fail($sformatf("ERR_STATUS 0x%02h after two errors", status[6:0]));
      apb_read(REG_ERR_CAPTURE, capture, err);
      if (capture != {1'b1, 7'd0, 4'(ST_ERR_OPCODE), 4'hE, first.flit.txn, first.flit.src})
        tb_fail($sformatf("ERR_CAPTURE 0x%08h does not hold the first error", capture));
      reg_write(REG_ERR_STATUS, 32'h01);
      reg_expect(REG_ERR_STATUS, 32'h7F, 32'h04, "ERR_STATUS after clearing one bit");
      reg_expect(REG_ERR_CAPTURE, '1, capture, "ERR_CAPTURE while a bit stays set");
    end

    // interrupt follows the enabled sticky bits
    begin
      amu_op op;
      reg_write(REG_ERR_STATUS, 32'h7F);
      reg_write(REG_ERR_IRQ_EN, 32'h1 << ERR_BIT_ALIGN);
      one_error(mk(4'hE, SIZE_8B, addr_of(line, 0), 1), ST_ERR_OPCODE, ERR_BIT_OPCODE);
      wait_cycles(2);
      if (env.o_irq) tb_fail("irq_o high for a disabled error bit");
      op = mk(OP_ADD, SIZE_4B, addr_of(line, 2), 1);
      send(op);
      wait_response(op);
      wait_cycles(2);
      if (!env.o_irq) tb_fail("irq_o low with an enabled error bit set");
      reg_write(REG_ERR_STATUS, 32'h1 << ERR_BIT_ALIGN);
      wait_cycles(2);
      if (env.o_irq) tb_fail("irq_o high after the error bit was cleared");
      reg_write(REG_ERR_IRQ_EN, 32'h0);
    end

    // errors in a stream to one line change nothing
    for (int i = 0; i < 300; i++) begin
      if (chance(30)) send(random_error_op(line));
      else send(random_op(line, 60));
      if (i == 150) line = fresh_line();
    end
    finish();
  endtask

  // GRANT WITH ERROR
  task automatic test_grant_error();
    int unsigned latency = 40;
    start();

    // every op of the failed fetch gets ERR_FETCH
    for (int n = 1; n <= 6; n++) begin
      line_addr_t line = fresh_line();
      amu_op ops[$];
      int unsigned t0 = env.cycle + 1;
      env.home.error_lines[line]  = (n == 6) ? 2 : 1;
      env.home.line_latency[line] = latency;
      reg_write(REG_ERR_STATUS, 32'h7F);
      for (int i = 0; i < n; i++) begin
        amu_op op = random_op(line, 50);
        ops.push_back(op);
        send(op, t0 + 3 * i);
      end
      wait_quiet();
      foreach (ops[i])
      if (ops[i].rsp.status != ST_ERR_FETCH)
        tb_fail($sformatf(
                "%s answered %s after a Grant with error",
                ops[i].describe(),
                status_name(
                    ops[i].rsp.status
                )
                ));
      begin
        bit [31:0] capture;
        bit [31:0] status;
        bit err;
        bit found = 1'b0;
        apb_read(REG_ERR_STATUS, status, err);
        if (status[6:0] != 7'(1 << ERR_BIT_FETCH))
          tb_fail($sformatf("ERR_STATUS 0x%02h after ERR_FETCH", status[6:0]));
        apb_read(REG_ERR_CAPTURE, capture, err);
        foreach (ops[i])
        if (capture == {1'b1, 7'd0, 4'(ST_ERR_FETCH), 4'(ops[i].flit.opcode), ops[i].flit.txn,
                          ops[i].flit.src})
          found = 1'b1;
        if (!found) tb_fail($sformatf("ERR_CAPTURE 0x%08h matches no ERR_FETCH answer", capture));
      end
      // the line is fetched again later and answers from memory
      wait_cycles(10);
      for (int i = 0; i < 4; i++) send(random_op(line, 60));
      wait_quiet();
    end

    // a second request around the error beat, at every offset
    for (int offset = -4; offset <= 10; offset++) begin
      line_addr_t line = fresh_line();
      int unsigned ru;
      amu_op first = random_op(line, 50);
      amu_op second = random_op(line, 50);
      env.home.error_lines[line]  = 1;
      env.home.line_latency[line] = latency;
      send(first);
      wait_ru(line, ru);
      send(second, ru + latency + offset);
      wait_quiet();
      if (first.rsp.status != ST_ERR_FETCH)
        tb_fail($sformatf("%s not ERR_FETCH", first.describe()));
      $display("INFO request %0d cycles after the error beat answered %s", offset, status_name(
               second.rsp.status));
    end

    // requests that wait for a free fetch slot when their line's Grant with error comes
    for (int n = 1; n <= 12; n++) begin
      line_addr_t  busy = fresh_block(cfg.fetch_slots);
      line_addr_t  line = fresh_line();
      int unsigned t0;
      for (int i = 0; i < cfg.fetch_slots; i++) begin
        env.home.line_latency[busy+i] = 30 + 2 * i;
        send(random_op(busy + i, 50));
      end
      env.home.error_lines[line]  = 1;
      env.home.line_latency[line] = 20 + 10 * (n % 3);
      wait_cycles(cfg.fetch_slots + 2);
      t0 = env.cycle;
      for (int i = 0; i < 1 + n % 4; i++) send(random_op(line, 50), t0 + (2 + n / 4) * i + i * i);
      wait_quiet();
    end

    // a request that waits in the ingress while the request table is full
    begin
      int unsigned placed = 0;
      for (int n = 0; n < 6; n++) begin
        line_addr_t line = fresh_line();
        line_addr_t slow = fresh_block(cfg.entries + 8);
        amu_op first = random_op(line, 50);
        amu_op waiting = random_op(line, 50);
        env.home.error_lines[line]  = 1;
        env.home.line_latency[line] = (n < 3) ? 150 : 80;
        // the line's own fetch goes first in the second half
        if (n >= 3) send(first);
        for (int i = 0; i < cfg.entries - 1 + n % 3; i++) begin
          env.home.line_latency[slow+i] = (n < 3) ? 400 : 300;
          send(random_op(slow + i, 50));
        end
        if (n < 3) send(first);
        send(waiting);
        wait_quiet();
        if (waiting.arrival < env.home.error_cycle[line]) placed++;
        if (waiting.arrival < env.home.error_cycle[line] && waiting.rsp.status != ST_ERR_FETCH)
          tb_fail($sformatf(
                  "%s, valid on the port in cycle %0d before the Grant with error in %0d, answered %s",
                  waiting.describe(),
                  waiting.arrival,
                  env.home.error_cycle[line],
                  status_name(
                      waiting.rsp.status
                  )
                  ));
      end
      if (placed == 0) tb_fail("no request could be placed behind a full request table");
    end

    // a request after one error beat refetches, and the refetch fails too
    for (int n = 0; n < 4; n++) begin
      line_addr_t line = fresh_line();
      line_addr_t busy = fresh_block(cfg.fetch_slots);
      amu_op first = random_op(line, 50);
      amu_op later = random_op(line, 50);
      env.home.error_lines[line]  = 2;
      env.home.line_latency[line] = 20;
      send(first);
      wait_response(first);
      if (n[0]) begin
        for (int i = 0; i < cfg.fetch_slots; i++) begin
          env.home.line_latency[busy+i] = 40 + 2 * i;
          send(random_op(busy + i, 50));
        end
      end
      wait_cycles(6 + n);
      send(later);
      wait_quiet();
      if (later.rsp.status != ST_ERR_FETCH)
        tb_fail($sformatf(
                "%s answered %s, its refetch got a Grant with error",
                later.describe(),
                status_name(
                    later.rsp.status
                )
                ));
    end

    // random error grants mixed with traffic
    begin
      amu_traffic t = new();
      cfg.grant_error_percent = 15;
      cfg.grant_latency_min = 5;
      cfg.grant_latency_max = 80;
      t.ops = 3000;
      t.base = fresh_block(512);
      t.pool = 200;
      t.hot = 8;
      t.error_percent = 0;
      traffic(t);
      wait_quiet();
      cfg.grant_error_percent = 0;
    end
    finish();
  endtask

  // RESPONSE BACKPRESSURE
  task automatic test_rsp_backpressure();
    amu_traffic t = new();
    start();
    env.sink.set_backpressure(30, 40, 300, 3000);
    env.sink.open_min = 20;
    env.sink.open_max = 300;
    cfg.grant_latency_min = 10;
    cfg.grant_latency_max = 90;
    t.ops = 3000;
    t.base = fresh_block(512);
    t.pool = 300;
    t.hot = 6;
    t.gap_percent = 5;
    traffic(t);
    wait_quiet(200000);
    $display("INFO sink withheld credits for %0d cycles", env.sink.stall_cycles);
    env.sink.set_backpressure(100, 0, 0, 0);
    finish();
  endtask

  // RETRY
  task automatic test_retry();
    bit [31:0] backoffs[] = '{40, 0, 1, 16, 100};
    start();
    foreach (backoffs[b]) begin
      write_backoff(backoffs[b]);
      for (int i = 0; i < 8; i++) begin
        line_addr_t line = fresh_line();
        env.home.retry_lines[line] = 1 + i % 3;
        send(random_op(line, 50));
        send(random_op(line, 50), env.cycle + $urandom_range(40));
      end
      wait_quiet();
    end
    // random retries under traffic
    begin
      amu_traffic t = new();
      write_backoff(8);
      cfg.retry_percent = 25;
      cfg.retry_latency = 3;
      cfg.grant_latency_min = 10;
      cfg.grant_latency_max = 70;
      t.ops = 2000;
      t.base = fresh_block(512);
      t.pool = 300;
      traffic(t);
      wait_quiet();
      cfg.retry_percent = 0;
    end
    wait_home_idle();
    if (env.home.resend_count != env.home.retry_count)
      tb_fail($sformatf(
              "%0d Retry answered by %0d resends", env.home.retry_count, env.home.resend_count));
    finish();
  endtask

  // CREDIT RETURN FLITS
  task automatic test_credit_return();
    amu_traffic t = new();
    line_addr_t line;
    start();
    line = fresh_line();
    for (int i = 0; i < 3; i++) begin
      send(random_op(line, 60));
      send(mk(OP_CREDIT_RETURN, SIZE_8B, addr_of(line, 0), rand64()));
      send(random_op(line, 60));
      wait_quiet();
      wait_cycles(50);
      if (env.drv.credits != REQ_CREDITS)
        tb_fail($sformatf(
                "fabric holds %0d request credits after a CREDIT_RETURN outside a drain",
                env.drv.credits
                ));
    end
    t.ops = 1000;
    t.base = fresh_block(128);
    t.credit_returns = 2;
    traffic(t);
    wait_quiet();
    wait_cycles(400);
    $display("INFO fabric holds %0d request credits after %0d CREDIT_RETURN flits in all",
             env.drv.credits, env.drv.credit_returns);
    if (env.drv.credits != REQ_CREDITS)
      tb_fail($sformatf(
              "fabric holds %0d request credits after CREDIT_RETURN flits outside a drain",
              env.drv.credits
              ));
    finish();
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset_mid_traffic();
    amu_traffic t = new();
    start();
    env.sink.set_backpressure(60, 10, 20, 200);
    cfg.grant_latency_min = 10;
    cfg.grant_latency_max = 80;
    t.base = fresh_block(512);
    t.pool = 300;
    t.hot = 8;
    for (int r = 0; r < 4; r++) begin
      t.ops = 600 + $urandom_range(600);
      fork
        traffic(t);
        begin
          wait_cycles(200 + $urandom_range(800));
          unit_reset(1 + $urandom_range(9));
        end
      join
      wait_quiet(400000);
    end
    env.sink.set_backpressure(100, 0, 0, 0);
    finish();
  endtask

  // FIRST CYCLE AFTER RESET
  task automatic test_reset_first_cycle();
    amu_traffic t = new();
    line_addr_t lines_after[$];
    amu_apb_xfer id_read;
    amu_op first;
    bit [31:0] data;
    bit err;
    start();
    t.ops  = 400;
    t.base = fresh_block(256);
    t.pool = 100;
    traffic(t);

    // The accesses below must be the first the fabric sends after reset, so
    // nothing of the traffic may still wait in its queue.
    for (int unsigned waited = 0; env.drv.queue.size() != 0; waited++) begin
      if (waited == 20000) tb_fail("traffic still queued at the fabric before the reset");
      @(env.tick);
    end
    wait_cycles(100);

    // reset with noise on every input, peers narrowed to catch stray credits
    env.garbage = 1'b1;
    env.home.rx_req.entries = 1;
    env.home.rx_srsp.entries = 1;
    env.sink.entries = 2;
    env.sink.set_backpressure(5, 0, 0, 0);
    cfg.home_entry_hold_min = 20;
    cfg.home_entry_hold_max = 20;
    env.reset_request = 1'b1;
    wait_cycles(12);

    // accesses queued for the first cycle after reset
    first = mk(OP_ADD, SIZE_8B, addr_of(fresh_line(), 8), 64'd7);
    lines_after.push_back(line_of(first.flit.addr));
    env.home.line_latency[line_of(first.flit.addr)] = 1;
    env.home.retry_lines[line_of(first.flit.addr)] = knob("RETRY_AFTER_RESET", 1);
    cfg.retry_latency = 1;
    send(first);
    for (int i = 0; i < 6; i++) send(random_op(fresh_line(), 50));
    id_read = env.apb.push(1'b0, REG_ID, 0);
    env.release_request = 1'b1;
    wait_cycles(1);
    env.garbage = 1'b0;
    wait_link_up();
    while (!id_read.done) @(env.tick);
    if (id_read.start_cycle != env.release_cycle)
      tb_fail($sformatf(
              "APB read started in cycle %0d, reset released in %0d",
              id_read.start_cycle,
              env.release_cycle
              ));
    if (id_read.rdata != AMU_ID_VALUE || id_read.slverr)
      tb_fail($sformatf("ID reads 0x%08h right after reset", id_read.rdata));
    if (env.pready_first_cycle + 1 < env.fab_link_rise_cycle)
      tb_fail($sformatf(
              "PREADY high in cycle %0d, link-up rose in %0d",
              env.pready_first_cycle,
              env.fab_link_rise_cycle
              ));
    wait_quiet();
    $display(
        "INFO reset released in cycle %0d, PREADY in %0d, link-up in %0d, first request credit in %0d, all %0d in %0d, first request in %0d",
        env.release_cycle, env.pready_first_cycle, env.fab_link_rise_cycle,
        env.drv.first_credit_cycle, REQ_CREDITS, env.drv.full_credit_cycle,
        env.drv.first_send_cycle);

    // credits and the first request after link-up
    if (env.drv.first_credit_cycle != env.fab_link_rise_cycle + 1 ||
        env.drv.full_credit_cycle != env.drv.first_credit_cycle + REQ_CREDITS - 1)
      tb_fail($sformatf(
              "request credits after reset: first in cycle %0d, %0d in %0d, link-up rose in %0d",
              env.drv.first_credit_cycle,
              REQ_CREDITS,
              env.drv.full_credit_cycle,
              env.fab_link_rise_cycle
              ));
    if (env.drv.first_send_cycle != env.drv.first_credit_cycle + 1)
      tb_fail($sformatf(
              "first request after reset sent in cycle %0d, first credit came in %0d",
              env.drv.first_send_cycle,
              env.drv.first_credit_cycle
              ));
    if (first.arrival != env.drv.first_send_cycle)
      tb_fail($sformatf(
              "ADD queued in reset sent in cycle %0d, first request after reset in %0d",
              first.arrival,
              env.drv.first_send_cycle
              ));
    cfg.home_entry_hold_min = 1;
    cfg.home_entry_hold_max = 1;
    env.sink.set_backpressure(100, 0, 0, 0);
    wait_home_idle();
    wait_cycles(50);
    reg_expect(REG_ERR_IRQ_EN, 32'h7F, 32'h0, "ERR_IRQ_EN after writes in reset");
    reg_expect(REG_RETRY_BACKOFF, 32'hFFF, 32'd16, "RETRY_BACKOFF after writes in reset");
    if (env.drv.credits != REQ_CREDITS)
      tb_fail(
          $sformatf(
          "fabric holds %0d request credits after reset, expected %0d", env.drv.credits, REQ_CREDITS
          ));
    if (env.home.gnt_credits != int'(cfg.gnt_credits) || env.home.rsp_credits != HRSP_CREDITS ||
        env.home.snp_credits != SNP_CREDITS)
      tb_fail($sformatf(
              "home holds GNT %0d RSP %0d SNP %0d credits after reset",
              env.home.gnt_credits,
              env.home.rsp_credits,
              env.home.snp_credits
              ));
    if (env.home.retry_count == 0 && knob("RETRY_AFTER_RESET", 1) != 0)
      tb_fail("no Retry was exercised after reset");
    finish();
  endtask

  // RANDOM STREAM
  task automatic test_random();
    amu_traffic t = new();
    bit snoops = knob("SNOOPS", 1) != 0;
    start();
    if (snoops) begin
      cfg.snoop_permille = knob("SNOOP_PERMILLE", 20);
      cfg.snoop_free_percent = 5;
      cfg.snoop_wb_percent = 5;
      cfg.snoop_idle_percent = 30;
      cfg.snoop_on_ack_permille = 20;
      env.home.unused_base = fresh_block(4096);
      env.home.unused_valid = 1'b1;
    end
    cfg.grant_latency_min = 5;
    cfg.grant_latency_max = 100;
    cfg.wback_latency_min = 5;
    cfg.wback_latency_max = 100;
    cfg.retry_percent = knob("RETRY_PERCENT", 3);
    cfg.grant_error_percent = knob("GRANT_ERROR_PERCENT", 1);
    cfg.home_entry_hold_min = 1;
    cfg.home_entry_hold_max = 6;
    env.sink.set_backpressure(70, 5, 50, 600);
    t.ops = 12000;
    t.base = fresh_block(cfg.lines * 4);
    t.pool = cfg.lines + cfg.lines / 2 + $urandom_range(cfg.lines);
    t.hot = 2 + $urandom_range(10);
    t.hot_percent = 20 + $urandom_range(40);
    t.sources = 256;
    t.gap_percent = $urandom_range(30);
    t.gap_max = 40;
    t.credit_returns = 1;
    cfg.sources = 256;
    if (cfg.sync_en) begin
      t.sync_percent = knob("SYNC_PERCENT", 10);
      sync_barriers(t.barriers);
    end
    traffic(t);
    wait_quiet(400000);
    env.sink.set_backpressure(100, 0, 0, 0);
    cfg.retry_percent = 0;
    cfg.grant_error_percent = 0;
    cfg.snoop_permille = 0;
    cfg.snoop_on_ack_permille = 0;
    if (snoops) begin
      snoop_summary();
      if (env.home.snoop_count == 0)
        tb_fail("no snoop could be sent: the home never held an SNP credit");
    end
    finish();
  endtask

  // HIT LATENCY
  // Every opcode on a held line, error answers included, one at a time with a
  // response credit held and nothing else in flight.
  function void latency_ops(line_addr_t line, ref amu_op ops[$]);
    for (int opcode = 0; opcode <= 9; opcode++) begin
      for (int s = 0; s < 2; s++) begin
        amu_size_e size = s ? SIZE_4B : SIZE_8B;
        addr_t addr = addr_of(line, 8 * ((opcode + s) % 8) + (s ? 4 : 0));
        ops.push_back(mk(opcode, size, addr, rand64(), 64'd0));
      end
    end
    if (!cfg.fp_en) ops.push_back(mk(OP_FADD, SIZE_4B, addr_of(line, 4), rand64()));
    else begin
      ops.push_back(mk(OP_FADD, SIZE_4B, addr_of(line, 36), 64'h3F80_0000));
      ops.push_back(mk(OP_FADD, SIZE_2B, addr_of(line, 42), 64'h3F80));
      ops.push_back(mk(OP_FADD, SIZE_8B, addr_of(line, 40), 64'h3F80));
      ops.push_back(mk(OP_FADD, SIZE_2B, addr_of(line, 43), 64'h3F80));
    end
    if (!cfg.sync_en) begin
      ops.push_back(mk(OP_BARRIER_ARRIVE, SIZE_8B, 48'd1, rand64()));
      ops.push_back(mk(OP_WAIT_ADDR, SIZE_8B, addr_of(line, 16), rand64()));
      ops.push_back(mk(OP_WAIT_BARRIER, SIZE_8B, 48'd2, rand64()));
    end else begin
      // barrier 1 takes two participants and barrier 2 is disabled, see measure_hits
      ops.push_back(mk(OP_BARRIER_ARRIVE, SIZE_8B, 48'd1, rand64()));
      ops.push_back(mk(OP_BARRIER_ARRIVE, SIZE_1B, 48'd1, rand64()));
      ops.push_back(mk(OP_BARRIER_ARRIVE, SIZE_8B, 48'd2, rand64()));
      ops.push_back(mk(OP_BARRIER_ARRIVE, SIZE_8B, 48'd64, rand64()));
      ops.push_back(mk(OP_WAIT_ADDR, SIZE_8B, addr_of(line, 16), rand64()));
      ops.push_back(mk(OP_WAIT_ADDR, SIZE_4B, addr_of(line, 28), rand64()));
      ops.push_back(mk(OP_WAIT_ADDR, SIZE_2B, addr_of(line, 2), rand64()));
      ops.push_back(mk(OP_WAIT_ADDR, SIZE_8B, addr_of(line, 20), rand64()));
      ops.push_back(mk(OP_WAIT_BARRIER, SIZE_8B, 48'd1, rand64()));
      ops.push_back(mk(OP_WAIT_BARRIER, SIZE_8B, 48'd2, rand64()));
      ops.push_back(mk(OP_WAIT_BARRIER, SIZE_8B, 48'd100, rand64()));
    end
    ops.push_back(mk(4'hE, SIZE_8B, addr_of(line, 0), rand64()));
    ops.push_back(mk(OP_ADD, SIZE_2B, addr_of(line, 2), rand64()));
    ops.push_back(mk(OP_SWAP, SIZE_8B, addr_of(line, 12), rand64()));
  endfunction

  task automatic measure_hits(int unsigned idle, string name);
    line_addr_t line;
    amu_op warm;
    amu_op ops[$];
    int unsigned worst = 0;
    line = fresh_line();
    warm = mk(OP_OR, SIZE_8B, addr_of(line, 0), 64'd0);
    send(warm);
    wait_response(warm);
    if (cfg.sync_en) begin
      bar_setup(1, 1'b1, 2);
      bar_setup(2, 1'b0, 1);
    end
    latency_ops(line, ops);
    foreach (ops[i]) begin
      int unsigned latency;
      if (ops[i].flit.opcode == OP_CAS)
        ops[i].flit.compare = guess(ops[i].flit.addr, ops[i].flit.size);
      // waits that answer at once
      if (ops[i].flit.opcode == OP_WAIT_ADDR)
        ops[i].flit.compare = ~guess(ops[i].flit.addr, ops[i].flit.size);
      if (ops[i].flit.opcode == OP_WAIT_BARRIER && ops[i].flit.addr < cfg.barriers)
        ops[i].flit.compare = 64'(bar_generation(int'(ops[i].flit.addr)) ^ 16'h8000);
      wait_cycles(idle);
      // after 1,000 quiet cycles every gate must have closed
      if (idle >= 1000 && FLOP_ENABLES != 0 && unit_en != 0)
        tb_fail($sformatf("unit_en_o 0x%0h after %0d idle cycles, gating is not on", unit_en, idle
                ));
      if (env.drv.credits == 0 || env.sink.dut_credits == 0 || env.model.outstanding.size() != 0)
        tb_fail("hit latency measured without credits or with traffic in flight");
      send(ops[i]);
      wait_response(ops[i]);
      latency = ops[i].rsp_cycle - ops[i].arrival;
      if (latency > worst) worst = latency;
      if (latency > 6)
        $display(
            "INFO %s answered %s after %0d cycles (idle %0d)",
            ops[i].describe(),
            status_name(
                ops[i].rsp.status
            ),
            latency,
            idle
        );
    end
    if (env.home.grant_cycle[line] > warm.rsp_cycle) tb_fail("the measured line was fetched again");
    tb_measure(name, $sformatf("%0d", worst));
    if (worst > 6) tb_fail($sformatf("%s %0d cycles, target 6", name, worst));
  endtask

  task automatic test_hit_latency_opcodes();
    start();
    env.sink.resize(16);
    measure_hits(4, "hit_latency_cycles");
    finish();
  endtask

  task automatic test_hit_latency_idle();
    start();
    reg_write(REG_CTRL, 32'h2);
    reg_expect(REG_CTRL, '1, 32'h2, "CTRL.IDLE_GATE_EN for the hit latency from idle");
    env.sink.resize(16);
    measure_hits(40, "hit_latency_after_40_idle_cycles");
    measure_hits(1000, "hit_latency_after_1000_idle_cycles");
    finish();
  endtask

  // SAME-LINE STREAM
  task automatic test_same_line_stream();
    int unsigned n = 1024;
    line_addr_t line;
    amu_op first;
    amu_op ops[$];
    int unsigned t_first;
    int unsigned t_last = 0;
    int unsigned window;
    int unsigned stalls;
    real rate;
    real span_rate;
    start();
    env.sink.resize(64);
    fadd_percent = 0;
    line  = fresh_line();
    first = mk(OP_ADD, SIZE_8B, addr_of(line, 0), 64'd1);
    send(first);
    wait_response(first);
    wait_cycles(20);
    t_first = env.cycle + 1;
    stalls  = env.drv.credit_stall_cycles;
    for (int i = 0; i < n; i++) begin
      amu_op op = random_op(line, 70);
      ops.push_back(op);
      send(op, t_first);
    end
    wait_quiet();
    foreach (ops[i]) if (ops[i].rsp_cycle > t_last) t_last = ops[i].rsp_cycle;
    window = t_last - t_first + 1 - (ops[0].rsp_cycle - ops[0].arrival);
    rate   = real'(n) / real'(window);
    stalls = env.drv.credit_stall_cycles - stalls;
    begin
      int unsigned t_first_rsp = ops[0].rsp_cycle;
      foreach (ops[i]) if (ops[i].rsp_cycle < t_first_rsp) t_first_rsp = ops[i].rsp_cycle;
      span_rate = real'(n) / real'(t_last - t_first_rsp + 1);
    end
    $display(
        "INFO same-line stream: %0d ops, first sent in cycle %0d, last answered in %0d, first latency %0d, %0d cycles without a request credit",
        n, t_first, t_last, ops[0].rsp_cycle - ops[0].arrival, stalls);
    tb_measure("same_line_ops_per_cycle", $sformatf("%0.3f", rate));
    tb_measure("same_line_ops_per_response_cycle", $sformatf("%0.3f", span_rate));
    finish();
    if (window > n || span_rate < 0.99)
      tb_fail($sformatf(
              "same-line stream %0.3f ops per cycle (%0.3f over the responses), target 1",
              rate,
              span_rate
              ));
  endtask

  // DISTINCT COLD LINES
  // Two figures: ops over cycles from the first request to the last response
  // less the first latency, and ops over the 2,000 responses after the first
  // 256 as the interface specification measures it.
  task automatic test_cold_line_stream();
    int unsigned n = 2304;
    line_addr_t base;
    amu_op ops[$];
    int unsigned rsp_cycles[$];
    int unsigned t_first;
    int unsigned t_last;
    int unsigned window;
    real rate;
    real spec_rate;
    start();
    env.sink.resize(64);
    cfg.grant_latency_min = 60;
    cfg.grant_latency_max = 60;
    cfg.wback_latency_min = 60;
    cfg.wback_latency_max = 60;
    base = fresh_block(n);
    t_first = env.cycle + 1;
    for (int i = 0; i < n; i++) begin
      amu_op op = random_op(base + i, 50);
      ops.push_back(op);
      send(op, t_first);
    end
    wait_quiet();
    foreach (ops[i]) rsp_cycles.push_back(ops[i].rsp_cycle);
    rsp_cycles.sort();
    t_last = rsp_cycles[n-1];
    window = t_last - t_first + 1 - (ops[0].rsp_cycle - ops[0].arrival);
    rate = real'(n) / real'(window);
    spec_rate = 2000.0 / real'(rsp_cycles[256+2000-1] - rsp_cycles[255]);
    $display(
        "INFO cold lines: %0d ops from cycle %0d to %0d, first latency %0d, at most %0d fetches outstanding, %0d cycles without a request credit",
        n, t_first, t_last, ops[0].rsp_cycle - ops[0].arrival, env.home.max_fetch_outstanding,
        env.drv.credit_stall_cycles);
    begin
      longint unsigned to_ru = 0;
      longint unsigned to_grant = 0;
      longint unsigned to_rsp = 0;
      foreach (ops[i]) begin
        line_addr_t line = line_of(ops[i].flit.addr);
        to_ru += env.home.ru_cycle[line] - ops[i].arrival;
        to_grant += env.home.grant_cycle[line] - env.home.ru_cycle[line];
        to_rsp += ops[i].rsp_cycle - env.home.grant_cycle[line];
      end
      $display(
          "INFO cold lines mean cycles: request to ReadUnique %0d, ReadUnique to Grant %0d (of which waiting for a GNT credit %0d), Grant to response %0d",
          to_ru / n, to_grant / n, env.home.gnt_credit_wait / n, to_rsp / n);
    end
    tb_measure("cold_line_ops_per_cycle", $sformatf("%0.3f", rate));
    tb_measure("cold_line_p2_drops", $sformatf("%0d", p2_drops));
    tb_measure("cold_line_ops_per_cycle_after_256", $sformatf("%0.3f", spec_rate));
    finish(1'b0);
    if (rate < 0.5 || spec_rate < 0.5)
      tb_fail($sformatf(
              "distinct cold lines %0.3f ops per cycle (%0.3f after the first 256), target 0.5",
              rate,
              spec_rate
              ));
  endtask

  // PROTOCOL ERRORS FROM THE HOME
  // Messages the protocol does not allow set ERR_STATUS.PROTOCOL without a
  // capture, are dropped, and return their credit.
  task automatic protocol_error_check(string what);
    wait_cycles(10);
    reg_expect(REG_ERR_STATUS, '1, 32'h1 << ERR_BIT_PROTOCOL, {"ERR_STATUS after ", what});
    reg_expect(REG_ERR_CAPTURE, '1, 32'h0, {"ERR_CAPTURE after ", what});
    if (env.home.gnt_credits != int'(cfg.gnt_credits) || env.home.rsp_credits != HRSP_CREDITS)
      tb_fail($sformatf(
              "home holds GNT %0d RSP %0d credits after %s",
              env.home.gnt_credits,
              env.home.rsp_credits,
              what
              ));
    reg_write(REG_ERR_STATUS, 32'h7F);
  endtask

  task automatic test_protocol_error();
    amu_traffic t = new();
    protocol_errors_sent = 1'b1;
    start();
    wait_cycles(20);
    env.home.inject_gnt(5, 1'b0);
    protocol_error_check("a Grant with no ReadUnique outstanding");
    env.home.inject_gnt(cfg.fetch_slots - 1, 1'b1);
    protocol_error_check("a Grant with error with no ReadUnique outstanding");
    env.home.inject_rsp(HRSP_RETRY, 3);
    protocol_error_check("a Retry with no ReadUnique outstanding");
    env.home.inject_rsp(HRSP_WB_ACK, 2);
    protocol_error_check("a WbAck with no writeback outstanding");

    // a second Grant for a fetch already answered
    begin
      line_addr_t line = fresh_line();
      amu_op op = random_op(line, 50);
      send(op);
      wait_response(op);
      wait_home_idle();
      env.home.inject_gnt(env.home.last_grant_id, 1'b0);
      protocol_error_check("a second Grant for one ReadUnique");
    end

    // traffic is unaffected
    t.ops  = 1500;
    t.base = fresh_block(512);
    t.pool = 300;
    traffic(t);
    finish();
  endtask

  // DRAIN
  // Random traffic still in flight when the drain starts, then the reset
  // that ends it and traffic on the same lines from the home memory.
  task automatic test_drain();
    amu_traffic t = new();
    start();
    cfg.grant_latency_min = 10;
    cfg.grant_latency_max = 80;
    t.ops = 2000;
    t.base = fresh_block(512);
    t.pool = 200;
    t.error_percent = 0;
    traffic(t);
    while (env.drv.queue.size() != 0) @(env.tick);
    drain_to_done("random traffic with requests in flight");
    t.ops = 500;
    reset_after_drain(t);

    // a reset in the middle of a second drain loses what any reset loses
    while (env.drv.queue.size() != 0) @(env.tick);
    begin
      int unsigned access;
      drain_start(access);
      wait_cycles($urandom_range(300));
      env.drv.return_credits = 1'b0;
      unit_reset(3);
      reg_expect(REG_CTRL, '1, 32'h2, "CTRL after a reset in the middle of a drain");
    end
    traffic(t);
    finish();
  endtask

  // SNOOP HELPERS
  // Snoop tests stop at once when the unit hands out no SNP credit, rather
  // than at the watchdog.
  task automatic need_snoop_credits();
    int unsigned limit = env.cycle + 40;
    while (env.home.snp_credits < int'(SNP_CREDITS)) begin
      @(env.tick);
      if (env.cycle > limit)
        tb_fail($sformatf(
                "home holds %0d SNP credits 40 cycles after link-up, expected %0d",
                env.home.snp_credits,
                SNP_CREDITS
                ));
    end
  endtask

  task automatic wait_held(line_addr_t line, int unsigned timeout = 5000);
    int unsigned start = env.cycle;
    while (env.home.state_of(
        line
    ) != HL_HELD || !env.home.acked(
        line
    )) begin
      @(env.tick);
      if (env.cycle > start + timeout)
        tb_fail($sformatf("line 0x%011h not held and acknowledged after %0d cycles", line, timeout
                ));
    end
  endtask

  task automatic wait_line_free(line_addr_t line, int unsigned timeout = 5000);
    int unsigned start = env.cycle;
    while (env.home.state_of(
        line
    ) != HL_FREE) begin
      @(env.tick);
      if (env.cycle > start + timeout)
        tb_fail($sformatf("line 0x%011h still with us after %0d cycles", line, timeout));
    end
  endtask

  task automatic wait_answer(line_addr_t line, int unsigned since, int unsigned timeout = 3000);
    int unsigned start = env.cycle;
    while (!env.home.snp_answer_cycle.exists(
        line
    ) || env.home.snp_answer_cycle[line] < since) begin
      @(env.tick);
      if (env.cycle > start + timeout)
        tb_fail($sformatf(
                "no snoop of line 0x%011h answered %0d cycles after cycle %0d", line, timeout, since
                ));
    end
  endtask

  // Plans one snoop and returns the kind of its answer.
  task automatic snoop_and_wait(line_addr_t line, int unsigned at, amu_snp_mode_e mode,
                                output amu_srsp_kind_e kind);
    env.home.snoop_at(line, at, mode);
    wait_answer(line, at);
    kind = env.home.snp_answer[line];
  endtask

  function string srsp_name(amu_srsp_kind_e kind);
    return (kind == SRSP_SNP_RESP_DATA) ? "SnpRespData" : "SnpResp";
  endfunction

  // An integer op on one of the first words of a line.
  function amu_op random_op_words(line_addr_t line, int unsigned words, int unsigned cas_hit);
    amu_op op;
    do op = random_op(line, cas_hit); while (op.flit.addr[LINE_OFFSET_W-1:3] >= words);
    return op;
  endfunction

  task automatic expect_protocol_bit(bit set, string what);
    wait_cycles(4);
    reg_expect(REG_ERR_STATUS, 32'h1 << ERR_BIT_PROTOCOL, set ? 32'h1 << ERR_BIT_PROTOCOL : 32'h0, {
               "ERR_STATUS.PROTOCOL after ", what});
    reg_expect(REG_ERR_CAPTURE, '1, 32'h0, {"ERR_CAPTURE after ", what});
    reg_write(REG_ERR_STATUS, 32'h7F);
  endtask

  function void snoop_summary();
    $display(
        "INFO %0d snoops (home state free %0d, fetch %0d, held %0d, given back %0d), %0d SnpResp, %0d SnpRespData, worst %0d cycles without SRSP credit waits, %0d with them",
        env.home.snoop_count, env.home.snoop_by_state[HL_FREE], env.home.snoop_by_state[HL_FETCH],
        env.home.snoop_by_state[HL_HELD], env.home.snoop_by_state[HL_WB],
        env.home.snoop_answers[SRSP_SNP_RESP], env.home.snoop_answers[SRSP_SNP_RESP_DATA],
        env.home.snoop_worst, env.home.snoop_worst_raw);
    $display(
        "INFO %0d snoop answers checked, %0d had to carry a waiting op, %0d found the line being given back; %0d writebacks crossed a snoop, %0d stale, %0d WbAck cycles held",
        env.model.snoop_checks, env.model.progress_checks, env.model.progress_waived,
        env.home.wb_during_snoop, env.home.stale_count, env.home.wback_held);
  endfunction

  // SNOOP OF A LINE WE DO NOT HOLD
  task automatic test_snoop_not_held();
    amu_srsp_kind_e kind;
    protocol_errors_sent = 1'b1;
    start();
    need_snoop_credits();
    reg_write(REG_ERR_STATUS, 32'h7F);

    // never fetched
    for (int i = 0; i < 4; i++) begin
      line_addr_t line = fresh_line();
      snoop_and_wait(line, env.cycle + 1 + i, SNP_ANY, kind);
      if (kind != SRSP_SNP_RESP)
        tb_fail($sformatf("%s for line 0x%011h never fetched", srsp_name(kind), line));
    end
    expect_protocol_bit(1'b0, "snoops of lines never fetched");

    // given back by eviction, dirty and clean
    for (int i = 0; i < 2; i++) begin
      line_addr_t line = fresh_line();
      amu_op op = i ? mk(
          OP_CAS, SIZE_8B, addr_of(line, 8), 64'd1, ~guess(addr_of(line, 8), SIZE_8B)
      ) : mk(
          OP_ADD, SIZE_8B, addr_of(line, 8), 64'd3
      );
      send(op);
      wait_response(op);
      force_eviction(line);
      wait_line_free(line);
      snoop_and_wait(line, env.cycle + 1, SNP_ANY, kind);
      if (kind != SRSP_SNP_RESP)
        tb_fail($sformatf("%s for line 0x%011h already written back", srsp_name(kind), line));
      send(mk(OP_OR, SIZE_8B, addr_of(line, 8), 64'd0));
      wait_quiet();
    end

    // given back by an earlier snoop
    for (int i = 0; i < 3; i++) begin
      line_addr_t line = fresh_line();
      amu_op op = mk(OP_XOR, SIZE_4B, addr_of(line, 4 * i), rand64());
      send(op);
      wait_response(op);
      wait_held(line);
      snoop_and_wait(line, env.cycle + 2, SNP_HELD, kind);
      if (kind != SRSP_SNP_RESP_DATA)
        tb_fail($sformatf("%s for line 0x%011h written once", srsp_name(kind), line));
      snoop_and_wait(line, env.cycle + 1 + i, SNP_ANY, kind);
      if (kind != SRSP_SNP_RESP)
        tb_fail($sformatf("%s for line 0x%011h already snooped", srsp_name(kind), line));
      send(mk(OP_OR, SIZE_8B, addr_of(line, 0), 64'd0));
      wait_quiet();
    end
    expect_protocol_bit(1'b0, "snoops of lines given back");

    // being fetched, against the home rules: answered as a miss, and the fetch goes on
    for (int i = 0; i < 3; i++) begin
      line_addr_t line = fresh_line();
      int unsigned ru;
      amu_op op = random_op(line, 50);
      env.home.line_latency[line] = 120;
      send(op);
      wait_ru(line, ru);
      snoop_and_wait(line, ru + 5 + 20 * i, SNP_INJECTED, kind);
      if (kind != SRSP_SNP_RESP)
        tb_fail($sformatf("%s for line 0x%011h being fetched", srsp_name(kind), line));
      wait_response(op);
      if (op.rsp.status == ST_ERR_FETCH) tb_fail("a snoop of a line being fetched ended the fetch");
      expect_protocol_bit(1'b1, "a snoop of a line being fetched");
    end

    // in Retry backoff, against the home rules
    write_backoff(200);
    cfg.retry_latency = 2;
    for (int i = 0; i < 2; i++) begin
      line_addr_t line = fresh_line();
      int unsigned ru;
      int unsigned retries = env.home.retry_count;
      amu_op op = random_op(line, 50);
      env.home.retry_lines[line] = 1;
      send(op);
      wait_ru(line, ru);
      while (env.home.retry_count == retries) @(env.tick);
      snoop_and_wait(line, env.cycle + 10 + 60 * i, SNP_INJECTED, kind);
      if (kind != SRSP_SNP_RESP)
        tb_fail($sformatf("%s for line 0x%011h in Retry backoff", srsp_name(kind), line));
      wait_response(op);
      if (env.home.resend_count == 0) tb_fail("the Retried ReadUnique was not sent again");
      expect_protocol_bit(1'b1, "a snoop of a line in Retry backoff");
    end
    write_backoff(RETRY_BACKOFF_RESET);
    cfg.retry_latency = 4;
    finish();
  endtask

  // SNOOP RIGHT AFTER THE GRANT
  // The home snoops as soon as the rules let it, from the cycle after our
  // GrantAck, while the fill and its first op are under way.
  task automatic test_snoop_between_grant_and_first_op();
    int unsigned cases = 0;
    int unsigned waiting = 0;
    start();
    need_snoop_credits();
    for (int delay = 0; delay < 8; delay++) begin
      for (int variant = 0; variant < 4; variant++) begin
        line_addr_t line = fresh_line();
        amu_op first;
        amu_op ops[$];
        int unsigned t0 = env.cycle + 2;
        int unsigned ru;
        amu_srsp_kind_e kind;
        env.home.line_latency[line] = 30;
        env.home.snoop_on_ack[line] = delay;
        case (variant)
          0: first = mk(OP_ADD, SIZE_8B, addr_of(line, 8 * delay), 64'd1);
          1:
          first = mk(
              OP_CAS,
              SIZE_4B,
              addr_of(
                  line, 4 * delay
              ),
              64'd5,
              ~guess(
                  addr_of(line, 4 * delay), SIZE_4B)
          );
          2: first = mk(OP_SWAP, SIZE_8B, addr_of(line, 0), guess(addr_of(line, 0), SIZE_8B));
          default: first = random_op(line, 50);
        endcase
        send(first, t0);
        if (variant >= 2) for (int i = 1; i < 2 + delay; i++) send(random_op(line, 60), t0 + i);
        wait_ru(line, ru);
        if (variant == 3)
          for (int i = -2; i <= 4; i++) send(random_op(line, 60), ru + 30 + i + delay);
        wait_quiet();
        wait_answer(line, ru);
        kind = env.home.snp_answer[line];
        cases++;
        if (first.rsp_cycle >= env.home.snp_sent_cycle[line]) waiting++;
        if (first.exp_status == ST_OK && kind != SRSP_SNP_RESP_DATA)
          tb_fail($sformatf(
                  "%s for line 0x%011h whose first op %s wrote before the snoop",
                  srsp_name(
                      kind
                  ),
                  line,
                  first.describe()
                  ));
        if (first.rsp_cycle > env.home.snp_answer_cycle[line])
          $display(
              "INFO first op of line 0x%011h answered in cycle %0d after the snoop answer in %0d",
              line,
              first.rsp_cycle,
              env.home.snp_answer_cycle[line]
          );
      end
    end

    // fills that meet other snooped lines at top priority
    for (int round = 0; round < 6; round++) begin
      int unsigned n = (cfg.fetch_slots < SNP_CREDITS) ? cfg.fetch_slots : SNP_CREDITS;
      line_addr_t  base = fresh_block(n);
      int unsigned t0 = env.cycle + 2;
      for (int i = 0; i < n; i++) begin
        env.home.line_latency[base+i] = 40 - i;
        env.home.snoop_on_ack[base+i] = round % 3;
      end
      for (int k = 0; k < 3; k++)
      for (int i = 0; i < n; i++) send(random_op(base + i, 60), t0 + n * k + i);
      wait_quiet();
      for (int i = 0; i < n; i++) wait_answer(base + i, t0);
      cases += n;
    end
    wait_home_idle();
    $display(
        "INFO %0d lines snooped right after their GrantAck, %0d with the first op unanswered at the snoop",
        cases, waiting);
    snoop_summary();
    if (waiting == 0) tb_fail("no snoop met a first op still in flight");
    if (env.model.progress_rule && env.model.progress_checks == 0)
      tb_fail("no snoop answer had to carry a waiting op");
    finish();
  endtask

  // A HIT AND A SNOOP ON ONE LINE
  // The snoop is valid in cycle t0 and the hit at t0 + offset. A hit 2 or
  // more cycles ahead of the snoop must be in the snoop data.
  task automatic test_snoop_races_hit();
    int unsigned early[7];
    int unsigned late[7];
    int unsigned misplaced = 0;
    start();
    need_snoop_credits();
    for (int offset = -3; offset <= 3; offset++) begin
      for (int variant = 0; variant < 8; variant++) begin
        line_addr_t line = fresh_line();
        amu_op warm;
        amu_op hits[$];
        amu_srsp_kind_e kind;
        int unsigned t0;
        addr_t addr = addr_of(line, 8 * variant);
        if (variant[0]) warm = mk(OP_ADD, SIZE_8B, addr_of(line, 56 - 8 * variant), 64'd9);
        else warm = mk(OP_CAS, SIZE_8B, addr_of(line, 0), 64'd1, ~guess(addr_of(line, 0), SIZE_8B));
        send(warm);
        wait_response(warm);
        wait_held(line);
        wait_cycles(8);
        t0 = env.cycle + 6;
        case (variant / 2)
          0: hits.push_back(mk(OP_ADD, SIZE_8B, addr, 64'd1));
          1: hits.push_back(mk(OP_CAS, SIZE_4B, addr + 4, 64'd7, ~guess(addr + 4, SIZE_4B)));
          2: hits.push_back(mk(OP_SWAP, SIZE_4B, addr, rand64()));
          default: for (int i = 0; i < 4; i++) hits.push_back(random_op(line, 60));
        endcase
        foreach (hits[i]) send(hits[i], t0 + offset + i);
        env.home.snoop_at(line, t0, SNP_HELD);
        wait_quiet();
        wait_answer(line, t0);
        foreach (hits[i]) if (hits[i].arrival != t0 + offset + i) misplaced++;
        if (env.home.snp_sent_cycle[line] != t0) misplaced++;
        if (env.home.grant_cycle.exists(
                line
            ) && env.home.grant_cycle[line] > env.home.snp_answer_cycle[line])
          late[offset+3]++;
        else early[offset+3]++;

        // nothing lost: the next owner sees every op, then the line goes back
        for (int w = 0; w < WORDS_PER_LINE; w++)
        send(mk(OP_OR, SIZE_8B, addr_of(line, 8 * w), 64'd0));
        wait_quiet();
        wait_held(line);
        snoop_and_wait(line, env.cycle + 1, SNP_HELD, kind);
      end
    end
    for (int i = 0; i < 7; i++)
      $display(
          "INFO hit %0d cycles from the snoop: %0d performed before the release, %0d after the refetch",
          i - 3,
          early[i],
          late[i]
      );
    snoop_summary();
    if (misplaced != 0)
      tb_fail($sformatf("%0d hits or snoops could not be placed in their cycle", misplaced));
    finish();
  endtask

  // TWO REQUESTERS ON ONE LINE
  // The competing requester takes the line back as soon as we hold it, and
  // writes word 7, which our ops leave alone.
  task automatic test_snoop_forward_progress();
    int unsigned n_lines = 3;
    int unsigned per_line = 150;
    line_addr_t  base;
    int unsigned grants_before;
    start();
    need_snoop_credits();
    write_backoff(6);
    cfg.retry_latency = 3;
    cfg.grant_latency_min = 8;
    cfg.grant_latency_max = 30;
    cfg.comp_hold_min = 5;
    cfg.comp_hold_max = 40;
    cfg.comp_gap_min = 0;
    cfg.comp_gap_max = 4;
    cfg.comp_retry_percent = 50;
    base = fresh_block(n_lines);
    grants_before = env.home.grant_count;
    for (int i = 0; i < n_lines; i++) env.home.compete(base + i);
    for (int k = 0; k < per_line; k++) begin
      for (int i = 0; i < n_lines; i++) begin
        wait_queue_below(12);
        send(random_op_words(base + i, 7, 60), chance(20) ? env.cycle + $urandom_range(30) : 0);
      end
    end
    wait_quiet(200000);
    for (int i = 0; i < n_lines; i++) env.home.stop_competing(base + i);
    wait_home_idle();
    for (int i = 0; i < n_lines; i++) env.model.end_foreign(base + i);
    $display(
        "INFO competing requester took the lines %0d times (%0d of our ReadUniques Retried meanwhile), %0d Grants to us",
        env.home.comp_takes, env.home.comp_retries, env.home.grant_count - grants_before);
    snoop_summary();
    if (env.home.comp_takes < 20)
      tb_fail($sformatf("the competing requester took the lines only %0d times", env.home.comp_takes
              ));
    if (env.model.progress_rule && env.model.progress_checks < 20)
      tb_fail($sformatf(
              "only %0d snoop answers had to carry a waiting op", env.model.progress_checks));
    finish();
  endtask

  // SNOOP ANSWER OF A DIRTY AND A CLEAN LINE
  // Any op that writes its word makes the line dirty, even with the value
  // already there.
  task automatic test_snoop_dirty_and_clean();
    int unsigned wrong = 0;
    int unsigned judged = 0;
    start();
    need_snoop_credits();
    for (int round = 0; round < 3; round++) begin
      for (int category = 0; category < 11; category++) begin
        line_addr_t line = fresh_line();
        amu_size_e size = (round == 1) ? SIZE_4B : SIZE_8B;
        addr_t addr = addr_of(
            line, (size == SIZE_8B) ? 8 * category % 64 : 4 * category + 4 * round
        );
        bit dirty = 1'b1;
        amu_srsp_kind_e kind;
        case (category)
          0: begin
            send(mk(OP_CAS, size, addr, rand64(), ~guess(addr, size)));
            dirty = 1'b0;
          end
          1: begin
            for (int i = 0; i < 4; i++)
            send(mk(OP_CAS, size, addr + i * 8 % 32, rand64(), ~guess(addr + i * 8 % 32, size)));
            dirty = 1'b0;
          end
          2: send(mk(OP_SWAP, size, addr, guess(addr, size)));
          3: send(mk(OP_ADD, size, addr, 64'd0));
          4: send(mk(OP_AND, size, addr, '1));
          5: send(mk(OP_OR, size, addr, 64'd0));
          6: send(mk(OP_CAS, size, addr, guess(addr, size), guess(addr, size)));
          7: send(mk(OP_UMAX, size, addr, 64'd0));
          8: begin
            amu_op op;
            do op = random_op(line, 50); while (op.flit.opcode == OP_CAS);
            send(op);
          end
          9: begin
            // dirty, snooped, then refetched by a failing compare: clean again
            amu_op op = mk(OP_XOR, size, addr, rand64());
            send(op);
            wait_quiet();
            wait_held(line);
            snoop_and_wait(line, env.cycle + 3, SNP_HELD, kind);
            if (kind != SRSP_SNP_RESP_DATA) wrong++;
            send(mk(OP_CAS, size, addr, rand64(), ~guess(addr, size)));
            dirty = 1'b0;
          end
          default: begin
            // written back by eviction, refetched by a failing compare
            send(mk(OP_ADD, size, addr, 64'd1));
            wait_quiet();
            force_eviction(line);
            wait_line_free(line);
            send(mk(OP_CAS, size, addr, rand64(), ~guess(addr, size)));
            dirty = 1'b0;
          end
        endcase
        wait_quiet();
        wait_held(line);
        wait_cycles(6);
        snoop_and_wait(line, env.cycle + 1, SNP_ANY, kind);
        judged++;
        if (env.home.snp_sent_state[line] != HL_HELD) begin
          judged--;
          $display("INFO line 0x%011h was given back before its snoop", line);
        end else if ((kind == SRSP_SNP_RESP_DATA) != dirty) begin
          wrong++;
          $display("INFO category %0d line 0x%011h answered %s, expected %s", category, line,
                   srsp_name(kind), dirty ? "SnpRespData" : "SnpResp");
        end
      end
    end
    snoop_summary();
    $display("INFO %0d snoop answers judged dirty or clean", judged);
    if (wrong != 0) tb_fail($sformatf("%0d snoops answered with the wrong kind", wrong));
    if (judged < 20) tb_fail($sformatf("only %0d lines were still held at their snoop", judged));
    finish();
  endtask

  // A WRITEBACK OR EVICT THAT CROSSES A SNOOP
  // WB credits come back slowly, so the unit gives lines back while their
  // WriteBack waits, and the home snoops held lines with nothing waiting,
  // which are the ones the evictor picks.
  task automatic test_snoop_crosses_writeback();
    amu_traffic t = new();
    env.home.rx_wb.entries  = 2;
    env.home.rx_wb.hold_min = 20;
    env.home.rx_wb.hold_max = 90;
    start();
    need_snoop_credits();
    cfg.grant_latency_min = 10;
    cfg.grant_latency_max = 60;
    cfg.wback_latency_min = 1;
    cfg.wback_latency_max = 40;
    cfg.snoop_permille = 60;
    cfg.snoop_idle_percent = 90;
    cfg.snoop_wb_percent = 20;
    cfg.snoop_free_percent = 5;
    cfg.snoop_on_wb_percent = 20;
    env.home.unused_base = fresh_block(4096);
    env.home.unused_valid = 1'b1;
    t.ops = (cfg.lines > 64) ? 8000 : 4000;
    t.base = fresh_block(cfg.lines * 4);
    t.pool = cfg.lines * 3;
    t.hot = cfg.lines / 4;
    t.hot_percent = 40;
    t.error_percent = 0;
    t.gap_percent = 5;
    traffic(t);
    wait_quiet(200000);
    cfg.snoop_permille = 0;
    cfg.snoop_on_wb_percent = 0;
    wait_home_idle();
    snoop_summary();
    if (env.home.wb_during_snoop + env.home.stale_count == 0)
      tb_fail("no WriteBack or Evict crossed a snoop of its line");
    if (env.home.snoop_by_state[HL_WB] == 0) tb_fail("no snoop found a line being given back");
    if (env.home.wback_held == 0) tb_fail("no WbAck waited for a snoop answer");
    finish();
  endtask

  // SNOOP BOUND
  // A long random stream with every snoop case, then the same with SRSP
  // credits coming back slowly, where the bound stretches by the waits.
  task automatic test_snoop_bound();
    amu_traffic t = new();
    amu_srsp_kind_e kind;
    start();
    need_snoop_credits();
    cfg.grant_latency_min = 5;
    cfg.grant_latency_max = 100;
    cfg.wback_latency_min = 5;
    cfg.wback_latency_max = 100;
    cfg.retry_percent = 3;
    cfg.grant_error_percent = 1;
    cfg.snoop_permille = knob("SNOOP_PERMILLE", 80);
    cfg.snoop_free_percent = 10;
    cfg.snoop_wb_percent = 10;
    cfg.snoop_idle_percent = 30;
    cfg.snoop_on_ack_permille = 150;
    cfg.snoop_on_wb_percent = 5;
    env.home.unused_base = fresh_block(4096);
    env.home.unused_valid = 1'b1;
    env.sink.set_backpressure(80, 3, 20, 200);
    t.ops = knob("OPS", 16000);
    t.base = fresh_block(cfg.lines * 4);
    t.pool = cfg.lines + cfg.lines / 2 + $urandom_range(cfg.lines);
    t.hot = 2 + $urandom_range(10);
    t.hot_percent = 40;
    t.sources = 256;
    t.gap_percent = 10;
    t.gap_max = 30;
    cfg.sources = 256;
    traffic(t);
    wait_quiet(400000);

    // a line being fetched and one in Retry backoff, against the home rules
    for (int i = 0; i < 2; i++) begin
      line_addr_t line = fresh_line();
      int unsigned ru;
      amu_op op = random_op(line, 50);
      env.home.line_latency[line] = 80;
      if (i == 1) env.home.retry_lines[line] = 1;
      send(op);
      wait_ru(line, ru);
      snoop_and_wait(line, ru + 8, SNP_INJECTED, kind);
      wait_response(op);
    end

    // SRSP credits back slowly
    env.home.rx_srsp.hold_min = 10;
    env.home.rx_srsp.hold_max = 60;
    t.ops = t.ops / 4;
    traffic(t);
    wait_quiet(400000);
    env.sink.set_backpressure(100, 0, 0, 0);
    cfg.retry_percent = 0;
    cfg.grant_error_percent = 0;
    cfg.snoop_permille = 0;
    cfg.snoop_on_ack_permille = 0;
    cfg.snoop_on_wb_percent = 0;
    wait_home_idle();
    env.home.rx_srsp.hold_min = 0;
    snoop_summary();
    tb_measure("snoop_bound_cycles", $sformatf("%0d", env.home.snoop_worst));
    if (env.home.snoop_by_state[HL_FREE] == 0 || env.home.snoop_by_state[HL_FETCH] == 0 ||
        env.home.snoop_by_state[HL_HELD] == 0 || env.home.snoop_by_state[HL_WB] == 0)
      tb_fail("a snoop case was not exercised");
    if (env.model.progress_rule && env.model.progress_checks == 0)
      tb_fail("no snoop answer had to carry a waiting op");
    if (env.home.snoop_worst > cfg.snoop_bound)
      tb_fail($sformatf(
              "snoop answered after %0d cycles, bound %0d", env.home.snoop_worst, cfg.snoop_bound));
    finish();
  endtask
endclass
