// ENVIRONMENT
// The top module calls drive() just after each rising edge and sample() at
// the falling edge.
typedef enum int {
  EV_REQ,
  EV_WB,
  EV_SRSP,
  EV_SNP,
  EV_GNT,
  EV_RSP,
  EV_MRD,
  EV_MWR,
  EV_MRSP
} hn_event_e;

typedef struct {
  int unsigned cycle;
  hn_event_e   kind;
  int unsigned node;
  line_addr_t  line;
  int unsigned code;   // opcode, kind or granted state
  int unsigned id;
  bit          error;
  bit          full;   // MWR of a whole line
} hn_event_t;

class hn_env;
  // sizes
  int unsigned  sf_sets;
  int unsigned  sf_ways;
  int unsigned  sf_banks;
  int unsigned  req_trackers;
  int unsigned  wb_trackers;
  int unsigned  bi_trackers;
  int unsigned  write_slots;
  int unsigned  reserve_slots;
  int unsigned  seed;

  int unsigned  cycle;
  event         tick;
  bit           rst_n = 1'b0;
  int unsigned  reset_hold;        // cycles of reset still to drive
  int unsigned  release_cycle;
  bit           released;
  bit           garbage = 1'b1;    // noise on every input while in reset
  int unsigned  max_cycles = 400_000;
  bit           traffic;           // requester models start random traffic
  bit           logging;
  hn_event_t    log[$];
  bit           mesh_link;
  bit           mem_link;
  int unsigned  link_cycle;
  bit           link_seen;
  int unsigned  sweep_cycles;

  hn_tx_credits req_credits;
  hn_tx_credits wb_credits;
  hn_tx_credits srsp_credits;
  hn_rx_credits snp_credits;
  hn_rx_credits gnt_credits;
  hn_rx_credits rsp_credits;
  hn_rx_credits mrd_credits;
  hn_rx_credits mwr_credits;
  hn_rx_credits outbound[$];
  hn_mem        mem;
  hn_ref        ref_model;
  hn_apb_driver apb;
  hn_node       nodes[NODES];
  int unsigned  used[$];
  int unsigned  req_next;
  int unsigned  wb_next;
  int unsigned  srsp_next;
  hn_wb_flit_t  stray_wb[$];       // sent once without a credit
  hn_srsp_flit_t raw_srsp[$];      // sent as they are, with a credit
  int unsigned  strays_sent;

  // port counts
  int unsigned  req_sent;
  int unsigned  wb_sent;
  int unsigned  snp_seen;
  int unsigned  gnt_seen;
  int unsigned  retry_seen;
  int unsigned  wb_ack_seen;
  int unsigned  comp_seen;
  int unsigned  mrd_seen;
  int unsigned  mwr_seen;
  bit           recording;         // keep the cycle of every Grant and WbAck
  int unsigned  grant_cycles[$];
  int unsigned  wb_ack_cycles[$];

  // DUT inputs
  logic          i_req_valid;
  hn_req_flit_t  i_req_flit;
  logic          i_wb_valid;
  hn_wb_flit_t   i_wb_flit;
  logic          i_srsp_valid;
  hn_srsp_flit_t i_srsp_flit;
  logic          i_snp_credit;
  logic          i_gnt_credit;
  logic          i_rsp_credit;
  logic          i_mrd_credit;
  logic          i_mwr_credit;
  logic          i_mrsp_valid;
  hn_mrsp_flit_t i_mrsp_flit;

  // DUT outputs
  logic          o_req_credit;
  logic          o_wb_credit;
  logic          o_srsp_credit;
  logic          o_snp_valid;
  hn_snp_flit_t  o_snp_flit;
  logic          o_gnt_valid;
  hn_gnt_flit_t  o_gnt_flit;
  logic          o_rsp_valid;
  hn_rsp_flit_t  o_rsp_flit;
  logic          o_mesh_link_up;
  logic          o_mrd_valid;
  hn_mrd_flit_t  o_mrd_flit;
  logic          o_mwr_valid;
  hn_mwr_flit_t  o_mwr_flit;
  logic          o_mrsp_credit;
  logic          o_mem_link_up;
  logic [31:0]   o_apb_prdata;
  logic          o_apb_pready;
  logic          o_apb_pslverr;
  logic          o_irq;
  logic          early_wb_credit;  // the WB credit output before this cycle's inputs

  function new(int unsigned sf_sets, int unsigned sf_ways, int unsigned sf_banks,
               int unsigned req_trackers, int unsigned wb_trackers, int unsigned bi_trackers,
               int unsigned write_slots, int unsigned reserve_slots, int unsigned seed);
    this.sf_sets = sf_sets;
    this.sf_ways = sf_ways;
    this.sf_banks = sf_banks;
    this.req_trackers = req_trackers;
    this.wb_trackers = wb_trackers;
    this.bi_trackers = bi_trackers;
    this.write_slots = write_slots;
    this.reserve_slots = reserve_slots;
    this.seed = seed;
    sweep_cycles = sf_sets / sf_banks;
    req_credits = new("REQ", REQ_CREDITS);
    wb_credits = new("WB", WB_CREDITS);
    srsp_credits = new("SRSP", SRSP_CREDITS);
    snp_credits = new("SNP", MAX_PEER_CREDITS);
    gnt_credits = new("GNT", MAX_PEER_CREDITS);
    rsp_credits = new("RSP", MAX_PEER_CREDITS);
    mrd_credits = new("MRD", MAX_PEER_CREDITS);
    mwr_credits = new("MWR", MAX_PEER_CREDITS);
    outbound.push_back(snp_credits);
    outbound.push_back(gnt_credits);
    outbound.push_back(rsp_credits);
    outbound.push_back(mrd_credits);
    outbound.push_back(mwr_credits);
    mem = new(req_trackers + wb_trackers + bi_trackers, write_slots);
    ref_model = new(mem);
    mem.ref_model = ref_model;
    apb = new();
    reset_hold = 12;
    {i_req_valid, i_req_flit, i_wb_valid, i_wb_flit, i_srsp_valid, i_srsp_flit} = '0;
    {i_snp_credit, i_gnt_credit, i_rsp_credit, i_mrd_credit, i_mwr_credit, i_mrsp_valid,
     i_mrsp_flit} = '0;
  endfunction

  // NODES
  function hn_node node(int unsigned id);
    if (nodes[id] == null) begin
      nodes[id] = new(this, ref_model, node_t'(id));
      used.push_back(id);
    end
    return nodes[id];
  endfunction

  function bit line_locked(line_addr_t line);
    return ref_model.lines.exists(line) && ref_model.lines[line].wu_pending;
  endfunction

  function bit line_idle(line_addr_t line);
    if (line_locked(line)) return 1'b0;
    foreach (used[i]) if (nodes[used[i]].line_busy(line)) return 1'b0;
    return 1'b1;
  endfunction

  // Back-pressure on every outbound channel
  function void set_backpressure(int unsigned pool_min, int unsigned pool_max, int unsigned hold_max);
    foreach (outbound[i]) begin
      outbound[i].pool = urange(pool_min, pool_max);
      outbound[i].hold_min = 0;
      outbound[i].hold_max = hold_max;
    end
  endfunction

  // Line address of way k in set s, with the set in the low bits of the line address
  function line_addr_t set_line(int unsigned set, int unsigned k);
    return line_addr_t'(k) * line_addr_t'(sf_sets) + line_addr_t'(set) + (line_addr_t'(seed % 97) << 24);
  endfunction

  function void log_event(hn_event_e kind, int unsigned node_id, line_addr_t line, int unsigned code,
                          int unsigned id, bit error, bit full);
    hn_event_t ev;
    if (!logging) return;
    ev.cycle = cycle;
    ev.kind = kind;
    ev.node = node_id;
    ev.line = line;
    ev.code = code;
    ev.id = id;
    ev.error = error;
    ev.full = full;
    log.push_back(ev);
  endfunction

  // HOOKS FROM THE NODES
  function void on_grant(int unsigned cycle, hn_node from, hn_req_rec rec, hn_gnt_flit_t flit);
    gnt_seen++;
    if (recording) grant_cycles.push_back(cycle);
    log_event(EV_GNT, from.id, rec.line, flit.state, flit.id, flit.error, 1'b0);
    tb_trace(cycle, $sformatf("GNT node %0d id %0d line %0h state %0d error %0d", from.id, flit.id,
                              rec.line, flit.state, flit.error));
  endfunction

  function void on_retry(int unsigned cycle, hn_node from, hn_req_rec rec);
    retry_seen++;
    log_event(EV_RSP, from.id, rec.line, RSP_RETRY, rec.id, 1'b0, 1'b0);
    tb_trace(cycle, $sformatf("Retry node %0d id %0d line %0h", from.id, rec.id, rec.line));
  endfunction

  function void on_wb_done(int unsigned cycle, hn_node from, hn_wb_rec rec);
    if (rec.kind == 2'(WB_WRITE_UNIQUE)) comp_seen++;
    else wb_ack_seen++;
    if (recording && rec.kind == 2'(WB_WRITE_BACK)) wb_ack_cycles.push_back(cycle);
    log_event(EV_RSP, from.id, rec.line, rec.kind == 2'(WB_WRITE_UNIQUE) ? RSP_COMP : RSP_WB_ACK, rec.id,
              1'b0, 1'b0);
    tb_trace(cycle, $sformatf("%s node %0d id %0d line %0h", rec.kind == 2'(WB_WRITE_UNIQUE) ? "Comp" :
                              "WbAck", from.id, rec.id, rec.line));
  endfunction

  // RESET
  function void start_reset(int unsigned hold);
    reset_hold = hold;
  endfunction

  function void on_reset_assert();
    foreach (used[i]) nodes[used[i]].reset();
    mem.reset();
    ref_model.reset();
    apb.abort();
    req_credits.link_fall();
    wb_credits.link_fall();
    srsp_credits.link_fall();
    foreach (outbound[i]) outbound[i].link_fall();
    stray_wb.delete();
    raw_srsp.delete();
    link_seen = 1'b0;
    released = 1'b0;
  endfunction

  // DRIVE
  function void drive();
    if (reset_hold > 0) begin
      if (rst_n) on_reset_assert();
      rst_n = 1'b0;
      reset_hold--;
    end else if (!rst_n) begin
      rst_n = 1'b1;
      release_cycle = cycle;
      released = 1'b1;
    end

    foreach (used[i]) nodes[used[i]].tick(cycle, traffic && link_seen);

    drive_req();
    drive_wb();
    drive_srsp();
    foreach (outbound[i]) outbound[i].drive(cycle, link_seen);
    i_snp_credit = snp_credits.credit;
    i_gnt_credit = gnt_credits.credit;
    i_rsp_credit = rsp_credits.credit;
    i_mrd_credit = mrd_credits.credit;
    i_mwr_credit = mwr_credits.credit;
    mem.drive(cycle, link_seen);
    i_mrsp_valid = mem.mrsp_valid;
    i_mrsp_flit = mem.mrsp_flit;
    if (i_mrsp_valid) begin
      tb_trace(cycle, $sformatf("MRSP kind %0d tag %0d error %0d", i_mrsp_flit.kind, i_mrsp_flit.tag,
                                i_mrsp_flit.error));
      log_event(EV_MRSP, 0, i_mrsp_flit.kind == MRSP_READ_DATA ? mem.read_line[i_mrsp_flit.tag] :
                mem.slot_line[i_mrsp_flit.tag], i_mrsp_flit.kind, i_mrsp_flit.tag, i_mrsp_flit.error, 1'b0);
    end
    if (rst_n) apb.drive(cycle);

    if (!rst_n && garbage) begin
      i_req_valid = chance(50);
      i_req_flit = hn_req_flit_t'({$urandom(), $urandom()});
      i_wb_valid = chance(50);
      i_wb_flit = {$urandom(), $urandom(), $urandom(), random_line()};
      i_srsp_valid = chance(50);
      i_srsp_flit = {$urandom(), $urandom(), random_line()};
      i_mrsp_valid = chance(50);
      i_mrsp_flit = {$urandom(), random_line()};
      {i_snp_credit, i_gnt_credit, i_rsp_credit, i_mrd_credit, i_mwr_credit} = 5'($urandom());
    end
  endfunction

  function void drive_req();
    i_req_valid = 1'b0;
    i_req_flit = hn_req_flit_t'({$urandom(), $urandom()});
    if (!link_seen || req_credits.held == 0) return;
    for (int k = 0; k < used.size(); k++) begin
      hn_node from = nodes[used[(req_next+k)%used.size()]];
      if (from.req_q.size() > 0) begin
        void'(req_credits.take());
        i_req_valid = 1'b1;
        i_req_flit = from.req_q.pop_front();
        req_next = (req_next + k + 1) % used.size();
        req_sent++;
        if (from.reqs.exists(i_req_flit.id)) begin
          if (from.reqs[i_req_flit.id].retries == 0) from.reqs[i_req_flit.id].first_cycle = cycle;
          from.reqs[i_req_flit.id].sent_cycle = cycle;
        end
        log_event(EV_REQ, from.id, i_req_flit.line_addr, i_req_flit.opcode, i_req_flit.id, 1'b0, 1'b0);
        tb_trace(cycle, $sformatf("REQ node %0d %s id %0d line %0h", from.id, req_name(
                 i_req_flit.opcode), i_req_flit.id, i_req_flit.line_addr));
        return;
      end
    end
  endfunction

  function void drive_wb();
    i_wb_valid = 1'b0;
    i_wb_flit = {$urandom(), $urandom(), $urandom(), random_line()};
    if (!link_seen) return;
    // A stray goes out only while we hold no credit and none is returned in this cycle
    if (stray_wb.size() > 0 && wb_credits.held == 0 && early_wb_credit === 1'b0) begin
      i_wb_valid = 1'b1;
      i_wb_flit = stray_wb.pop_front();
      strays_sent++;
      log_event(EV_WB, i_wb_flit.node, i_wb_flit.line_addr, i_wb_flit.kind, i_wb_flit.id, 1'b1, 1'b0);
      tb_trace(cycle, $sformatf("WB without a credit node %0d line %0h", i_wb_flit.node,
                                i_wb_flit.line_addr));
      return;
    end
    if (wb_credits.held == 0) return;
    for (int k = 0; k < used.size(); k++) begin
      hn_node from = nodes[used[(wb_next+k)%used.size()]];
      if (from.wb_q.size() > 0) begin
        void'(wb_credits.take());
        i_wb_valid = 1'b1;
        i_wb_flit = from.wb_q.pop_front();
        wb_next = (wb_next + k + 1) % used.size();
        wb_sent++;
        if (from.wbs.exists(i_wb_flit.id)) from.wbs[i_wb_flit.id].sent_cycle = cycle;
        log_event(EV_WB, from.id, i_wb_flit.line_addr, i_wb_flit.kind, i_wb_flit.id, 1'b0, 1'b0);
        tb_trace(cycle, $sformatf("WB node %0d %s id %0d line %0h", from.id, wb_name(i_wb_flit.kind),
                                  i_wb_flit.id, i_wb_flit.line_addr));
        return;
      end
    end
  endfunction

  function void drive_srsp();
    i_srsp_valid = 1'b0;
    i_srsp_flit = {$urandom(), $urandom(), random_line()};
    if (!link_seen || srsp_credits.held == 0) return;
    if (raw_srsp.size() > 0) begin
      void'(srsp_credits.take());
      i_srsp_valid = 1'b1;
      i_srsp_flit = raw_srsp.pop_front();
      log_event(EV_SRSP, i_srsp_flit.node, i_srsp_flit.line_addr, i_srsp_flit.kind, i_srsp_flit.id, 1'b1,
                1'b0);
      return;
    end
    for (int k = 0; k < used.size(); k++) begin
      hn_node from = nodes[used[(srsp_next+k)%used.size()]];
      if (from.srsp_q.size() > 0) begin
        void'(srsp_credits.take());
        i_srsp_valid = 1'b1;
        i_srsp_flit = from.srsp_q.pop_front();
        srsp_next = (srsp_next + k + 1) % used.size();
        from.on_srsp_sent(i_srsp_flit);
        log_event(EV_SRSP, from.id, i_srsp_flit.line_addr, i_srsp_flit.kind, i_srsp_flit.id, 1'b0, 1'b0);
        tb_trace(cycle, $sformatf("SRSP node %0d kind %0d state %0d line %0h", from.id, i_srsp_flit.kind,
                                  i_srsp_flit.state, i_srsp_flit.line_addr));
        return;
      end
    end
  endfunction

  // SAMPLE
  function void sample();
    if (!rst_n) begin
      if (o_mesh_link_up !== 1'b0 || o_mem_link_up !== 1'b0)
        tb_fail($sformatf("link-up not low in reset, cycle %0d", cycle));
      if (o_apb_pready !== 1'b0) tb_fail($sformatf("PREADY not low in reset, cycle %0d", cycle));
      if (o_snp_valid !== 1'b0 || o_gnt_valid !== 1'b0 || o_rsp_valid !== 1'b0 || o_mrd_valid !== 1'b0 ||
          o_mwr_valid !== 1'b0 || o_req_credit !== 1'b0 || o_wb_credit !== 1'b0 ||
          o_srsp_credit !== 1'b0 || o_mrsp_credit !== 1'b0)
        tb_fail($sformatf("valid or credit output not low in reset, cycle %0d", cycle));
      cycle++;
      return;
    end

    // link-up
    if ($isunknown({o_mesh_link_up, o_mem_link_up}))
      tb_fail($sformatf("link-up unknown in cycle %0d", cycle));
    if (o_mesh_link_up != o_mem_link_up)
      tb_fail($sformatf("mesh and memory link-up differ in cycle %0d", cycle));
    if (!link_seen && o_mesh_link_up) begin
      link_seen = 1'b1;
      link_cycle = cycle;
      req_credits.link_rise(cycle);
      wb_credits.link_rise(cycle);
      srsp_credits.link_rise(cycle);
      mem.mrsp_credits.link_rise(cycle);
      foreach (outbound[i]) outbound[i].link_rise();
      if (cycle - release_cycle < sweep_cycles)
        tb_fail($sformatf("link-up rose %0d cycles after reset, before a sweep of %0d cycles could end",
                          cycle - release_cycle, sweep_cycles));
      tb_trace(cycle, "link-up");
    end else if (link_seen && !o_mesh_link_up) begin
      tb_fail($sformatf("link-up fell without a reset in cycle %0d", cycle));
    end
    if (!link_seen && o_apb_pready === 1'b1)
      tb_fail($sformatf("PREADY high before link-up in cycle %0d", cycle));

    // inbound credits
    req_credits.sample(cycle, o_req_credit);
    wb_credits.sample(cycle, o_wb_credit);
    srsp_credits.sample(cycle, o_srsp_credit);
    mem.mrsp_credits.sample(cycle, o_mrsp_credit);

    if ($isunknown({o_snp_valid, o_gnt_valid, o_rsp_valid, o_mrd_valid, o_mwr_valid, o_irq}))
      tb_fail($sformatf("valid or irq_o output unknown in cycle %0d", cycle));

    if (o_snp_valid) sample_snp();
    if (o_gnt_valid) sample_gnt();
    if (o_rsp_valid) sample_rsp();
    if (o_mrd_valid) begin
      if ($isunknown(o_mrd_flit)) tb_fail($sformatf("MRD flit unknown in cycle %0d", cycle));
      mrd_credits.receive(cycle);
      mrd_seen++;
      mem.on_mrd(cycle, o_mrd_flit);
      log_event(EV_MRD, 0, o_mrd_flit.line_addr, 0, o_mrd_flit.tag, 1'b0, 1'b0);
    end
    if (o_mwr_valid) begin
      if ($isunknown(o_mwr_flit)) tb_fail($sformatf("MWR flit unknown in cycle %0d", cycle));
      if (o_mrd_valid && o_mrd_flit.line_addr == o_mwr_flit.line_addr)
        tb_fail($sformatf("MRD and MWR of line %0h in one cycle %0d", o_mwr_flit.line_addr, cycle));
      mwr_credits.receive(cycle);
      mwr_seen++;
      mem.on_mwr(cycle, o_mwr_flit);
      log_event(EV_MWR, 0, o_mwr_flit.line_addr, 0, o_mwr_flit.tag, 1'b0, o_mwr_flit.mask == '1);
    end
    foreach (outbound[i]) outbound[i].post_sample();
    apb.sample(cycle, o_apb_pready, o_apb_prdata, o_apb_pslverr);
    if (cycle > max_cycles) tb_fail($sformatf("watchdog: still running after %0d cycles, %s", cycle, summary()));
    cycle++;
  endfunction

  function void sample_snp();
    if ($isunknown(o_snp_flit)) tb_fail($sformatf("SNP flit unknown in cycle %0d", cycle));
    snp_credits.receive(cycle);
    snp_seen++;
    log_event(EV_SNP, o_snp_flit.node, o_snp_flit.line_addr, o_snp_flit.kind, 0, 1'b0, 1'b0);
    tb_trace(cycle, $sformatf("SNP node %0d %s line %0h", o_snp_flit.node, o_snp_flit.kind == SNP_SHARED ?
                              "SnpShared" : "SnpUnique", o_snp_flit.line_addr));
    ref_model.check_snoop(cycle, o_snp_flit);
    node(o_snp_flit.node).on_snp(cycle, o_snp_flit);
  endfunction

  function void sample_gnt();
    if ($isunknown({o_gnt_flit.node, o_gnt_flit.id, o_gnt_flit.state, o_gnt_flit.error}))
      tb_fail($sformatf("GNT flit fields unknown in cycle %0d", cycle));
    gnt_credits.receive(cycle);
    if (nodes[o_gnt_flit.node] == null)
      tb_fail($sformatf("Grant to node %0d, which sent nothing, cycle %0d", o_gnt_flit.node, cycle));
    if (!o_gnt_flit.error && $isunknown(o_gnt_flit.data))
      tb_fail($sformatf("GNT data unknown in cycle %0d", cycle));
    nodes[o_gnt_flit.node].on_gnt(cycle, o_gnt_flit);
  endfunction

  function void sample_rsp();
    if ($isunknown(o_rsp_flit)) tb_fail($sformatf("RSP flit unknown in cycle %0d", cycle));
    rsp_credits.receive(cycle);
    if (nodes[o_rsp_flit.node] == null)
      tb_fail($sformatf("RSP to node %0d, which sent nothing, cycle %0d", o_rsp_flit.node, cycle));
    nodes[o_rsp_flit.node].on_rsp(cycle, o_rsp_flit);
  endfunction

  // STATE
  function bit nodes_idle();
    foreach (used[i]) if (!nodes[used[i]].idle()) return 1'b0;
    return 1'b1;
  endfunction

  function bit quiet();
    if (!nodes_idle() || mem.pending() != 0 || stray_wb.size() != 0 || raw_srsp.size() != 0) return 1'b0;
    foreach (outbound[i]) if (!outbound[i].all_back()) return 1'b0;
    return 1'b1;
  endfunction

  function string summary();
    string text = $sformatf("memory answers pending %0d", mem.pending());
    foreach (outbound[i])
      if (!outbound[i].all_back())
        text = {text, $sformatf("; %s credits: home holds %0d, owed %0d, returning %0d of %0d", outbound[i].name,
                                outbound[i].dut_held, outbound[i].owed, outbound[i].free_at.size(), outbound[i].pool)};
    foreach (used[i]) begin
      hn_node n = nodes[used[i]];
      if (!n.idle()) begin
        text = {text, $sformatf("; node %0d: %0d requests, %0d WB, %0d GrantAcks, %0d snoops, queued %0d/%0d/%0d",
                                n.id, n.reqs.size(), n.wbs.size(), n.gack_due.size(), n.snoop_due.size(),
                                n.req_q.size(), n.wb_q.size(), n.srsp_q.size())};
        foreach (n.reqs[r]) begin
          text = {text, $sformatf(" [req id %0d %s line %0h sent %0d]", r, req_name(n.reqs[r].opcode),
                                  n.reqs[r].line, n.reqs[r].sent_cycle)};
          break;
        end
        foreach (n.wbs[w]) begin
          text = {text, $sformatf(" [wb id %0d %s line %0h sent %0d]", w, wb_name(n.wbs[w].kind), n.wbs[w].line,
                                  n.wbs[w].sent_cycle)};
          break;
        end
      end
    end
    return text;
  endfunction

  // Memory must hold the reference value of every line no requester holds dirty
  function void check_memory();
    foreach (ref_model.lines[line]) begin
      hn_line_ref rec = ref_model.lines[line];
      bit dirty = 1'b0;
      foreach (used[i]) begin
        hn_node n = nodes[used[i]];
        if (n.cache.exists(line) && n.cache[line].dirty) dirty = 1'b1;
      end
      if (!dirty && mem.read(line) != rec.value)
        tb_fail($sformatf("memory holds %0h for line %0h, expected %0h (low 64 bits)", mem.read(line)
                          [63:0], line, rec.value[63:0]));
    end
  endfunction
endclass
