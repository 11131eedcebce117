  // SNOOP PLACED AGAINST AN EVICTION
  // The full-size build has too few request table entries to leave one held
  // line as the evictor's only choice, so each round is made repeatable
  // instead. The unit is reset before every round, the same lines are filled
  // cycle for cycle with every home latency fixed, and one miss more takes the
  // Invalid lines below EVICT_LOW_WATER. A round without a snoop names the
  // victim and the cycle its give-back is valid on WB. A snooped round counts
  // at its offset only if every port output matched that round up to the
  // cycle before the snoop, since only then is the unit known to be in the
  // same state when the snoop arrives.
  //
  // The snoops of the victim cover the 13 cycles from the trigger miss's
  // arrival, so they fall on both sides of the pick, and -3 to +3 cycles
  // around the give-back. The snoops of another held line cover -3 to +3. In
  // the third group the home has one WB entry, kept busy by the give-back of
  // one more fill line sent just before the trigger, so the victim's
  // WriteBack waits for its credit well after the pick.

  localparam int PLACED_NEAR = 3;  // offsets -3 to +3 around the give-back, for both targets
  localparam int PLACED_PICK_SPAN = 12;  // victim offsets after the trigger miss's arrival
  localparam int PLACED_SLOTS = 160;
  localparam int PLACED_ZERO = PLACED_SLOTS - PLACED_NEAR - 1;  // slot of offset 0
  localparam int unsigned PLACED_LEAD = 40;  // cycles from the reset release to the first fill
  localparam int unsigned PLACED_WB_HOLD = 100;  // cycles the one WB entry of the third group stays busy
  localparam int unsigned PLACED_EXTRA_LEAD = 24;  // cycles from the extra fill line to the trigger
  localparam int PLACED_GROUPS = 3;

  localparam int PLACED_REACHED = 0;
  localparam int PLACED_HELD = 1;
  localparam int PLACED_GAVE_BACK_FIRST = 2;  // give-back valid on WB before the snoop
  localparam int PLACED_CROSSED = 3;  // give-back while the snoop was open
  localparam int PLACED_STALE = 4;  // give-back after the snoop answer
  localparam int PLACED_DIVERGED = 5;
  localparam int PLACED_REFETCHED = 6;
  localparam int PLACED_VICTIM_OUT = 7;  // snoop of a held line, the victim still given back

  typedef struct {
    int unsigned     cycle;
    amu_wb_kind_e    kind;
    int unsigned     id;
    line_addr_t      line;
    bit [LINE_W-1:0] data;
  } amu_placed_wb_t;

  typedef struct {
    int unsigned cycle;
    int unsigned id;
  } amu_placed_ack_t;

  string placed_group_name[PLACED_GROUPS] = '{"dirty", "clean", "dirty, WB entry busy"};

  // port record of the round, by cycle from its base
  bit placed_recording;
  bit placed_watch_running;
  int unsigned placed_base;
  bit [63:0] placed_trace[$];
  bit [63:0] placed_cal_trace[$];
  amu_placed_wb_t placed_wb[$];
  amu_placed_ack_t placed_wback[$];

  // the fill, the same lines in every round
  line_addr_t placed_fill;
  line_addr_t placed_trigger;
  int unsigned placed_fill_count;  // lines that leave EVICT_LOW_WATER Invalid
  int unsigned placed_extra;  // fill lines past the mark, each given back before the trigger
  int unsigned placed_trigger_rel;
  line_addr_t placed_victim;
  int unsigned placed_victim_index;
  int unsigned placed_early_index;  // fill line given back before the trigger, third group
  int unsigned placed_giveback_rel;
  int placed_victim_sweep[$];

  // by group, target (victim, held line), offset slot and outcome
  int unsigned placed_stats[PLACED_GROUPS][2][PLACED_SLOTS][8];
  int unsigned placed_worst[PLACED_GROUPS][2];

  // PORT WATCH
  task automatic placed_watch();
    forever begin
      int unsigned c;
      bit [63:0] h;
      @(env.tick);
      c = env.cycle - 1;
      if (!placed_recording || c < placed_base) continue;
      h = mix64(64'(c - placed_base));
      h = mix64(h ^ 64'({env.o_fab_req_credit === 1'b1, env.o_home_gnt_credit === 1'b1,
                         env.o_home_rsp_credit === 1'b1, env.o_home_snp_credit === 1'b1}));
      if (env.o_home_req_valid === 1'b1) h = mix64(h ^ 64'(env.o_home_req_flit) ^ 64'd1);
      if (env.o_home_wb_valid === 1'b1) begin
        h = mix64(h ^ 64'({env.o_home_wb_flit.kind, env.o_home_wb_flit.id,
                           env.o_home_wb_flit.line_addr}) ^ 64'd2);
        placed_wb.push_back('{c, amu_wb_kind_e'(env.o_home_wb_flit.kind), 32'(env.o_home_wb_flit.id),
                              env.o_home_wb_flit.line_addr, env.o_home_wb_flit.data});
      end
      if (env.o_home_srsp_valid === 1'b1)
        h = mix64(h ^ 64'({env.o_home_srsp_flit.kind, env.o_home_srsp_flit.id,
                           env.o_home_srsp_flit.line_addr}) ^ 64'd3);
      if (env.o_fab_rsp_valid === 1'b1)
        h = mix64(h ^ 64'({env.o_fab_rsp_flit.src, env.o_fab_rsp_flit.txn,
                           env.o_fab_rsp_flit.status}) ^ 64'd4);
      if (env.i_home_rsp_valid === 1'b1 && env.i_home_rsp_flit.kind == HRSP_WB_ACK)
        placed_wback.push_back('{c, 32'(env.i_home_rsp_flit.id)});
      placed_trace.push_back(h);
    end
  endtask

  // RESET AND FILL
  // Dirty data held at the reset is lost, so the generator copy of each line
  // starts again from the model, which restarts from the home memory.
  task automatic placed_reset();
    wait_quiet();
    wait_home_idle();
    placed_recording = 1'b0;
    unit_reset(3);
    placed_base = env.release_cycle + PLACED_LEAD;
    if (env.cycle + 2 >= placed_base)
      tb_fail($sformatf("link-up seen in cycle %0d, too late for the fill planned from cycle %0d",
                        env.cycle, placed_base));
    placed_trace.delete();
    placed_wb.delete();
    placed_wback.delete();
    placed_recording = 1'b1;
    for (int unsigned i = 0; i <= placed_fill_count; i++)
    shadow[placed_fill+line_addr_t'(i)] = env.model.line_rec(placed_fill + line_addr_t'(i)).value;
    shadow[placed_trigger] = env.model.line_rec(placed_trigger).value;
  endtask

  // Fixed source and transaction ids, so every round sends the same flits
  // apart from the operands. A clean line gets a compare that fails.
  function amu_op placed_fill_op(int unsigned index, bit clean);
    line_addr_t line = (index < placed_fill_count + placed_extra) ?
        placed_fill + line_addr_t'(index) : placed_trigger;
    addr_t addr = addr_of(line, 0);
    amu_op op;
    if (clean) op = mk(OP_CAS, SIZE_8B, addr, rand64(), ~guess(addr, SIZE_8B), index % cfg.sources);
    else op = mk(OP_ADD, SIZE_8B, addr, 64'd1, 64'd0, index % cfg.sources);
    op.auto_txn = 1'b0;
    op.flit.txn = txn_t'(index / cfg.sources);
    return op;
  endfunction

  task automatic placed_send_fill(bit clean);
    for (int unsigned i = 0; i < placed_fill_count; i++)
    send(placed_fill_op(i, clean), placed_base + i);
  endtask

  // the extra fill line and the trigger miss, once the fill is answered
  task automatic placed_send_trigger(bit clean, output amu_op trigger);
    int unsigned t_trig = placed_base + placed_trigger_rel;
    if (placed_extra != 0) begin
      amu_op extra = placed_fill_op(placed_fill_count, clean);
      send(extra, t_trig - PLACED_EXTRA_LEAD);
    end
    trigger = placed_fill_op(placed_fill_count + placed_extra, clean);
    send(trigger, t_trig);
  endtask

  function int unsigned placed_wbacked(amu_placed_wb_t beat);
    foreach (placed_wback[i])
    if (placed_wback[i].id == beat.id && placed_wback[i].cycle > beat.cycle)
      return placed_wback[i].cycle;
    return 0;
  endfunction

  function bit placed_in_fill(line_addr_t line);
    return line >= placed_fill && line < placed_fill + line_addr_t'(placed_fill_count + placed_extra);
  endfunction

  // CALIBRATION
  // The first round fixes the trigger cycle and names the victim. The second
  // must repeat it on every port, or the snooped rounds cannot be placed.
  task automatic placed_calibrate(int group);
    amu_op trigger;
    int unsigned t_trig;
    int unsigned t_mark;
    int unsigned limit;
    int unsigned early = 0;
    int unsigned later = 0;
    bit first = placed_trigger_rel == 0;
    bit clean = group == 1;
    line_addr_t victim;
    line_addr_t early_line;
    int unsigned giveback_rel;

    placed_reset();
    placed_send_fill(clean);
    if (first) begin
      wait_quiet();
      placed_trigger_rel = env.cycle - placed_base + 8 + ((placed_extra != 0) ? PLACED_EXTRA_LEAD : 0);
    end
    t_trig = placed_base + placed_trigger_rel;
    t_mark = t_trig - ((placed_extra != 0) ? PLACED_EXTRA_LEAD : 0);
    placed_send_trigger(clean, trigger);
    wait_quiet();

    // A second give-back after the trigger would wait for a WB credit, so
    // the round runs on for as long as the home keeps one.
    limit = env.cycle + PLACED_WB_HOLD + 400;
    while (placed_wb.size() < placed_extra + 1) begin
      if (env.cycle > limit)
        tb_fail($sformatf("%0d lines given back by cycle %0d, the trigger miss arrived in cycle %0d",
                          placed_wb.size(), env.cycle, t_trig));
      @(env.tick);
    end
    wait_cycles(PLACED_WB_HOLD + 60);
    wait_home_idle();
    if (trigger.arrival != t_trig)
      tb_fail($sformatf("trigger miss sent in cycle %0d, planned %0d", trigger.arrival, t_trig));

    // none at the mark, one for each miss below it
    foreach (placed_wb[i]) begin
      amu_placed_wb_t beat = placed_wb[i];
      if (!placed_in_fill(beat.line))
        tb_fail($sformatf("line 0x%011h given back, not one of the fill", beat.line));
      if (beat.kind != (clean ? WB_EVICT : WB_WRITEBACK))
        tb_fail($sformatf("%s line 0x%011h given back with %s", clean ? "clean" : "dirty",
                          beat.line, beat.kind == WB_EVICT ? "Evict" : "WriteBack"));
      if (beat.cycle < t_mark)
        tb_fail($sformatf(
                "line 0x%011h given back in cycle %0d while %0d lines were Invalid, EVICT_LOW_WATER is %0d",
                beat.line,
                beat.cycle,
                cfg.lines - placed_fill_count,
                cfg.evict_low_water
                ));
      if (beat.cycle < t_trig) begin
        if (early == 0) early_line = beat.line;
        early++;
        continue;
      end
      if (later == 0) begin
        victim = beat.line;
        giveback_rel = beat.cycle - placed_base;
      end
      later++;
    end
    if (early != placed_extra || later != 1)
      tb_fail($sformatf(
              "%0d lines given back before and %0d after the trigger, with %0d fill lines past the %0d that leave EVICT_LOW_WATER (%0d) lines Invalid",
              early,
              later,
              placed_extra,
              placed_fill_count,
              cfg.evict_low_water
              ));

    if (first) begin
      int lowest;
      placed_victim = victim;
      placed_victim_index = victim - placed_fill;
      placed_early_index = (placed_extra != 0) ? early_line - placed_fill : placed_victim_index;
      placed_giveback_rel = giveback_rel;
      placed_cal_trace = placed_trace;
      lowest = -int'(giveback_rel - placed_trigger_rel);
      if (lowest < PLACED_NEAR + 1 - PLACED_SLOTS)
        tb_fail($sformatf("give-back %0d cycles after the trigger, too late for the sweep", -lowest));
      placed_victim_sweep.delete();
      for (int offset = lowest; offset <= PLACED_NEAR; offset++)
      if (offset <= lowest + PLACED_PICK_SPAN || offset >= -PLACED_NEAR)
        placed_victim_sweep.push_back(offset);
      $display(
          "INFO %s fill of %0d lines: fill line %0d given back %0d cycles after the trigger miss arrived",
          placed_group_name[group], placed_fill_count + placed_extra, placed_victim_index,
          -lowest);
      tb_measure($sformatf("placed_group%0d_trigger_to_giveback_cycles", group),
                 $sformatf("%0d", -lowest));
      return;
    end
    if (victim != placed_victim || giveback_rel != placed_giveback_rel)
      tb_fail($sformatf(
              "replayed %s fill gave back fill line %0d in cycle %0d from its base, the first gave back line %0d in cycle %0d",
              placed_group_name[group],
              victim - placed_fill,
              giveback_rel,
              placed_victim_index,
              placed_giveback_rel
              ));
    for (int unsigned k = 0; k <= placed_giveback_rel + 2; k++)
    if (placed_trace[k] != placed_cal_trace[k])
      tb_fail($sformatf("replayed %s fill differs at the ports in cycle %0d from its base",
                        placed_group_name[group], k));
  endtask

  // SNOOPED ROUND
  // The snoop goes to the victim or to another held line of the fill, offset
  // cycles from the victim's give-back, and one op to the same line follows
  // it. The line is read back once the round is quiet.
  task automatic placed_round(int group, bit to_held, int offset);
    line_addr_t target;
    amu_op trigger;
    amu_op again;
    bit [LINE_W-1:0] line_before;
    bit [LINE_W-1:0] line_after;
    int unsigned t_trig;
    int unsigned t_snoop;
    int unsigned gap = 1 + $urandom_range(3);
    int slot = PLACED_ZERO + offset;
    bit clean = group == 1;
    bit same = 1'b1;
    amu_home_line_e found;
    amu_srsp_kind_e answer;
    int unsigned answer_cycle;
    int unsigned latency;
    int unsigned regrant;
    int unsigned carrier_cycle;
    int unsigned given = 0;
    amu_placed_wb_t beat;
    bit carried_by_wb;
    bit carried_by_snoop;
    bit again_kept;
    bit again_wrote;
    bit dirty;
    bit victim_out = 1'b0;
    bit [LINE_W-1:0] expect_data;
    string target_name = to_held ? "held line" : "victim";
    string op_when;
    string what;

    placed_reset();
    t_trig  = placed_base + placed_trigger_rel;
    t_snoop = placed_base + placed_giveback_rel + offset;
    if (to_held) begin
      int unsigned index;
      do
        index = $urandom_range(placed_fill_count + placed_extra - 1);
      while (index == placed_victim_index || index == placed_early_index);
      target = placed_fill + line_addr_t'(index);
    end else target = placed_victim;

    placed_send_fill(clean);
    placed_send_trigger(clean, trigger);
    if (t_snoop + gap <= t_trig)
      tb_fail($sformatf("op after the snoop planned for cycle %0d, before the trigger miss in cycle %0d",
                        t_snoop + gap, t_trig));
    line_before = shadow_line(target);
    again = random_op(target, 60);
    send(again, t_snoop + gap);
    line_after = shadow_line(target);
    env.home.snoop_at(target, t_snoop, SNP_ANY);
    wait_quiet();
    while (env.cycle < placed_base + placed_giveback_rel + 16) @(env.tick);
    wait_home_idle();

    if (trigger.arrival != t_trig)
      tb_fail($sformatf("trigger miss sent in cycle %0d, planned %0d", trigger.arrival, t_trig));
    if (again.arrival != t_snoop + gap)
      tb_fail($sformatf("%s sent in cycle %0d, planned %0d", again.describe(), again.arrival,
                        t_snoop + gap));
    if (env.home.snp_sent_cycle[target] != t_snoop)
      tb_fail($sformatf("snoop of line 0x%011h sent in cycle %0d, planned %0d", target,
                        env.home.snp_sent_cycle[target], t_snoop));
    for (int unsigned k = 0; k < t_snoop - placed_base; k++)
    if (placed_trace[k] != placed_cal_trace[k]) same = 1'b0;

    found = env.home.snp_sent_state[target];
    answer = env.home.snp_answer[target];
    answer_cycle = env.home.snp_answer_cycle[target];
    latency = answer_cycle - t_snoop - env.home.snp_answer_waited[target];
    regrant = (env.home.grant_cycle[target] > t_snoop) ? env.home.grant_cycle[target] : 0;

    // give-backs of the ownership from the fill, up to the refetch
    foreach (placed_wb[i]) begin
      if (placed_wb[i].line == placed_victim) victim_out = 1'b1;
      if (placed_wb[i].line != target || (regrant != 0 && placed_wb[i].cycle >= regrant)) continue;
      if (given == 0) beat = placed_wb[i];
      given++;
    end
    if (given > 1)
      tb_fail($sformatf("line 0x%011h given back %0d times in one ownership", target, given));

    // exactly one of the give-back and the snoop answer carries the line
    carried_by_wb = given == 1 && (found != HL_HELD || beat.cycle <= answer_cycle);
    carried_by_snoop = found == HL_HELD && (given == 0 || answer_cycle < beat.cycle);
    if (carried_by_wb == carried_by_snoop)
      tb_fail($sformatf(
              "line 0x%011h: %0d give-backs (first in cycle %0d), snoop in cycle %0d with the home state %s, answered %s in cycle %0d",
              target,
              given,
              beat.cycle,
              t_snoop,
              found.name(),
              srsp_name(
                  answer
              ),
              answer_cycle
              ));
    carrier_cycle = carried_by_wb ? beat.cycle : answer_cycle;

    // The later op is in the line given back unless the line was granted
    // again before its answer.
    again_kept = regrant == 0 || regrant > again.rsp_cycle;
    again_wrote = again.performed && again.exp_status == ST_OK;
    dirty = !clean || (again_kept && again_wrote);
    expect_data = again_kept ? line_after : line_before;

    // answer kind and data
    if (found == HL_FREE && answer != SRSP_SNP_RESP)
      tb_fail($sformatf("snoop of line 0x%011h after its WbAck answered SnpRespData", target));
    if (found != HL_FREE && (answer == SRSP_SNP_RESP_DATA) != dirty)
      tb_fail($sformatf(
              "snoop of %s line 0x%011h (home state %s) answered %s",
              dirty ? "dirty" : "clean",
              target,
              found.name(),
              srsp_name(
                  answer
              )
              ));
    if (answer == SRSP_SNP_RESP_DATA && env.home.snp_answer_data[target] != expect_data)
      tb_fail($sformatf(
              "SnpRespData of line 0x%011h differs from the reference model in word %0d",
              target,
              env.model.first_diff(
                  env.home.snp_answer_data[target], expect_data
              )
              ));
    if (given == 1 && beat.kind != (dirty ? WB_WRITEBACK : WB_EVICT))
      tb_fail($sformatf("%s line 0x%011h given back with %s", dirty ? "dirty" : "clean", target,
                        beat.kind == WB_EVICT ? "Evict" : "WriteBack"));
    if (given == 1 && beat.kind == WB_WRITEBACK && beat.data != expect_data)
      tb_fail($sformatf(
              "WriteBack of line 0x%011h differs from the reference model in word %0d",
              target,
              env.model.first_diff(
                  beat.data, expect_data
              )
              ));
    if (latency > cfg.snoop_bound)
      tb_fail($sformatf(
              "snoop of line 0x%011h in cycle %0d answered after %0d cycles, less those without an SRSP credit, bound %0d",
              target,
              t_snoop,
              latency,
              cfg.snoop_bound
              ));

    // the refetch follows the snoop answer and the WbAck of any give-back
    if (regrant != 0) begin
      int unsigned ru = env.home.ru_cycle[target];
      int unsigned wback = (given == 1) ? placed_wbacked(beat) : 0;
      if (ru <= answer_cycle || (given == 1 && (wback == 0 || ru <= wback)))
        tb_fail($sformatf(
                "line 0x%011h fetched again in cycle %0d, snoop answered in cycle %0d, give-back acknowledged in cycle %0d",
                target,
                ru,
                answer_cycle,
                wback
                ));
    end

    // read back, so the reference model checks the whole line from the refetch
    for (int w = 0; w < WORDS_PER_LINE; w++) send(mk(OP_OR, SIZE_8B, addr_of(target, 8 * w), 64'd0));
    wait_quiet();
    if (env.home.grant_cycle[target] <= carrier_cycle)
      tb_fail($sformatf("line 0x%011h read back with no Grant after it was given back in cycle %0d",
                        target, carrier_cycle));

    if (given == 0) what = "held, snoop data";
    else if (found == HL_WB) what = "given back, WB before the snoop";
    else if (beat.cycle <= answer_cycle) what = "given back, WB while the snoop was open";
    else what = "given back, WB after the snoop answer";
    op_when = again_kept ? "before the release" : "after the refetch";
    $display(
        "INFO %s fill, snoop of the %s %0d cycles from the give-back, op %0d after it: %s, answered %s in %0d cycles, op %s%s",
        placed_group_name[group], target_name, offset, gap, what, srsp_name(answer), latency,
        op_when, same ? "" : ", ports differed before the snoop");

    if (!same) begin
      placed_stats[group][to_held][slot][PLACED_DIVERGED]++;
      return;
    end
    placed_stats[group][to_held][slot][PLACED_REACHED]++;
    if (given == 0) placed_stats[group][to_held][slot][PLACED_HELD]++;
    else if (found == HL_WB) placed_stats[group][to_held][slot][PLACED_GAVE_BACK_FIRST]++;
    else if (beat.cycle <= answer_cycle) placed_stats[group][to_held][slot][PLACED_CROSSED]++;
    else placed_stats[group][to_held][slot][PLACED_STALE]++;
    if (!again_kept) placed_stats[group][to_held][slot][PLACED_REFETCHED]++;
    if (to_held && victim_out) placed_stats[group][to_held][slot][PLACED_VICTIM_OUT]++;
    if (latency > placed_worst[group][to_held]) placed_worst[group][to_held] = latency;
  endtask

  // SUMMARY
  function void placed_report(int group, bit to_held, int offset, ref int unsigned missing);
    int slot = PLACED_ZERO + offset;
    int unsigned held = placed_stats[group][to_held][slot][PLACED_HELD];
    int unsigned first = placed_stats[group][to_held][slot][PLACED_GAVE_BACK_FIRST];
    int unsigned crossed = placed_stats[group][to_held][slot][PLACED_CROSSED];
    int unsigned stale = placed_stats[group][to_held][slot][PLACED_STALE];
    int unsigned reached = placed_stats[group][to_held][slot][PLACED_REACHED];
    string target_name = to_held ? "held line" : "victim";
    string extra = "";
    if (to_held)
      extra = $sformatf(", victim still given back %0d",
                        placed_stats[group][to_held][slot][PLACED_VICTIM_OUT]);
    $display(
        "INFO %s fill, snoop of the %s at %0d: reached %0d, held %0d, given back %0d (WB before the snoop %0d, while it was open %0d, after its answer %0d), op after a refetch %0d, ports differed %0d%s",
        placed_group_name[group], target_name, offset, reached, held, first + crossed + stale,
        first, crossed, stale, placed_stats[group][to_held][slot][PLACED_REFETCHED],
        placed_stats[group][to_held][slot][PLACED_DIVERGED], extra);
    if (reached == 0) missing++;
  endfunction

  task automatic test_snoop_meets_eviction_placed();
    int unsigned repeats = knob("REPEATS", 2);
    int unsigned missing = 0;
    int unsigned one_sided = 0;
    start();
    need_snoop_credits();
    if (!placed_watch_running) begin
      placed_watch_running = 1'b1;
      fork
        placed_watch();
      join_none
    end
    cfg.grant_latency_min = 20;
    cfg.grant_latency_max = 20;
    cfg.wback_latency_min = 40;
    cfg.wback_latency_max = 40;
    placed_fill_count = cfg.lines - cfg.evict_low_water;
    placed_fill = fresh_block(placed_fill_count + 1);
    placed_trigger = fresh_line();

    for (int group = 0; group < PLACED_GROUPS; group++) begin
      int unsigned victim_held = 0;
      int unsigned victim_given = 0;
      placed_extra = (group == 2) ? 1 : 0;
      if (group == 2) begin
        env.home.rx_wb.entries  = 1;
        env.home.rx_wb.hold_min = PLACED_WB_HOLD;
        env.home.rx_wb.hold_max = PLACED_WB_HOLD;
      end
      placed_trigger_rel = 0;
      placed_calibrate(group);
      placed_calibrate(group);
      for (int r = 0; r < int'(repeats); r++) begin
        foreach (placed_victim_sweep[i]) placed_round(group, 1'b0, placed_victim_sweep[i]);
        for (int offset = -PLACED_NEAR; offset <= PLACED_NEAR; offset++)
        placed_round(group, 1'b1, offset);
      end

      foreach (placed_victim_sweep[i]) begin
        int slot = PLACED_ZERO + placed_victim_sweep[i];
        placed_report(group, 1'b0, placed_victim_sweep[i], missing);
        victim_held += placed_stats[group][0][slot][PLACED_HELD];
        victim_given += placed_stats[group][0][slot][PLACED_REACHED] -
            placed_stats[group][0][slot][PLACED_HELD];
      end
      for (int offset = -PLACED_NEAR; offset <= PLACED_NEAR; offset++)
      placed_report(group, 1'b1, offset, missing);
      $display("INFO %s fill: worst %0d cycles from a snoop of the victim to its answer, %0d for a held line",
               placed_group_name[group], placed_worst[group][0], placed_worst[group][1]);
      if (victim_held == 0 || victim_given == 0) one_sided++;
      if (group == 2) begin
        env.home.rx_wb.entries  = cfg.home_wb_entries;
        env.home.rx_wb.hold_min = 0;
        env.home.rx_wb.hold_max = 0;
      end
    end

    snoop_summary();
    tb_measure("placed_offsets_not_reached", $sformatf("%0d", missing));
    if (missing != 0)
      tb_fail($sformatf("%0d offsets of the sweep never reached with the ports as in the calibration",
                        missing));
    if (one_sided != 0)
      tb_fail($sformatf(
              "in %0d fill groups the snoops of the victim did not fall on both sides of the pick",
              one_sided));
    finish(1'b0);
  endtask
