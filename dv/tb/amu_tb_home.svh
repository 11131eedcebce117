// RECEIVE CHANNEL OF THE HOME
class amu_home_rx;
  string       name;
  int unsigned entries;
  int unsigned owed;
  int          dut_credits;
  int unsigned free_at     [$];
  bit          credit_now;
  logic        credit;

  function new(string name, int unsigned entries);
    this.name = name;
    this.entries = entries;
    credit = 1'b0;
  endfunction

  function void link_rise();
    free_at.delete();
    owed = entries;
    dut_credits = 0;
  endfunction

  function void link_fall();
    free_at.delete();
    owed = 0;
    dut_credits = 0;
  endfunction

  function void drive(int unsigned cycle, bit link_seen);
    credit = 1'b0;
    while (free_at.size() > 0 && free_at[0] <= cycle) begin
      void'(free_at.pop_front());
      owed++;
    end
    if (link_seen && owed > 0) begin
      owed--;
      credit = 1'b1;
      credit_now = 1'b1;
    end
  endfunction

  function void receive(int unsigned cycle, int unsigned hold);
    int idx;
    if (dut_credits <= 0)
      tb_fail($sformatf("%s flit sent without a credit in cycle %0d", name, cycle));
    dut_credits--;
    // keep free_at sorted
    idx = free_at.size();
    while (idx > 0 && free_at[idx-1] > cycle + hold) idx--;
    free_at.insert(idx, cycle + hold);
  endfunction

  function void post_sample();
    if (credit_now) dut_credits++;
    credit_now = 1'b0;
  endfunction
endclass

// HOME NODE AND MEMORY
typedef enum int {
  HL_FREE,
  HL_FETCH,
  HL_HELD,
  HL_WB
} amu_home_line_e;

typedef enum int {
  HF_FREE,
  HF_WAIT_GRANT,
  HF_WAIT_RETRY,
  HF_RETRIED
} amu_home_fetch_e;

typedef struct {
  int unsigned ready;
  int unsigned id;
  bit error;
  line_addr_t line;
  bit injected;  // protocol error on purpose, no state change
} amu_gnt_msg_t;

typedef struct {
  int unsigned ready;
  amu_home_rsp_kind_e kind;
  int unsigned id;
  line_addr_t line;
  bit injected;
} amu_hrsp_msg_t;

typedef struct {
  int unsigned id;
  line_addr_t  line;
  int unsigned cycle;
} amu_ack_wait_t;

typedef struct {
  int unsigned  cycle;
  amu_wb_kind_e kind;
} amu_wb_log_t;

class amu_home_model;
  amu_tb_cfg cfg;
  amu_mem mem;
  amu_ref_model model;

  amu_home_rx rx_req;
  amu_home_rx rx_wb;
  amu_home_rx rx_srsp;
  int gnt_credits;
  int rsp_credits;
  int snp_credits;
  int unsigned max_snp_credits;
  bit link_seen;
  int unsigned link_rise_cycle;

  // line and id state
  amu_home_line_e line_state[line_addr_t];
  int unsigned line_free_cycle[line_addr_t];
  amu_home_fetch_e fetch_state[32];
  line_addr_t fetch_line[32];
  int unsigned retry_cycle[32];
  int unsigned retry_backoff;
  bit wb_busy[64];
  line_addr_t wb_line[64];
  amu_ack_wait_t ack_wait[$];

  // outgoing
  amu_gnt_msg_t gnt_q[$];
  amu_hrsp_msg_t rsp_q[$];
  line_addr_t snp_q[$];
  int unsigned snp_sent_cycle[line_addr_t];

  // injection
  int unsigned error_lines[line_addr_t];
  int unsigned retry_lines[line_addr_t];
  int unsigned line_latency[line_addr_t];

  // logs for tests
  int unsigned ru_count;
  int unsigned retry_count;
  int unsigned resend_count;
  int unsigned grant_count;
  int unsigned grant_error_count;
  int unsigned ack_count;
  int unsigned writeback_count;
  int unsigned evict_count;
  int unsigned ru_cycle[line_addr_t];
  int unsigned grant_cycle[line_addr_t];
  int unsigned error_cycle[line_addr_t];
  amu_wb_log_t wb_log[line_addr_t][$];
  int unsigned max_fetch_outstanding;
  int unsigned last_grant_id;
  longint unsigned gnt_credit_wait;  // cycles grants waited past their ready cycle
  int unsigned fetch_outstanding;

  // pins
  logic gnt_valid;
  amu_home_gnt_flit_t gnt_flit;
  logic rsp_valid;
  amu_home_rsp_flit_t rsp_flit;
  logic snp_valid;
  amu_home_snp_flit_t snp_flit;

  function new(amu_tb_cfg cfg, amu_mem mem, amu_ref_model model);
    this.cfg = cfg;
    this.mem = mem;
    this.model = model;
    rx_req = new("home REQ", cfg.home_req_entries);
    rx_wb = new("home WB", cfg.home_wb_entries);
    rx_srsp = new("home SRSP", cfg.home_srsp_entries);
    retry_backoff = RETRY_BACKOFF_RESET;
    max_snp_credits = SNP_CREDITS;
    gnt_valid = 1'b0;
    rsp_valid = 1'b0;
    snp_valid = 1'b0;
    gnt_flit = '0;
    rsp_flit = '0;
    snp_flit = '0;
  endfunction

  function void violation(string what, int unsigned cycle);
    tb_fail($sformatf("home port: %s in cycle %0d", what, cycle));
  endfunction

  function amu_home_line_e state_of(line_addr_t line);
    return line_state.exists(line) ? line_state[line] : HL_FREE;
  endfunction

  function int unsigned hold_time();
    return urange(cfg.home_entry_hold_min, cfg.home_entry_hold_max);
  endfunction

  function void held_lines(ref bit held[line_addr_t]);
    foreach (line_state[l]) if (line_state[l] != HL_FREE) held[l] = 1'b1;
  endfunction

  function bit busy();
    return gnt_q.size() != 0 || rsp_q.size() != 0 || ack_wait.size() != 0 || snp_q.size() != 0 ||
        snp_sent_cycle.size() != 0 || fetch_outstanding != 0;
  endfunction

  // SCHEDULING
  function void push_gnt(amu_gnt_msg_t msg);
    int idx = gnt_q.size();
    while (idx > 0 && gnt_q[idx-1].ready > msg.ready) idx--;
    gnt_q.insert(idx, msg);
  endfunction

  function void push_rsp(amu_hrsp_msg_t msg);
    int idx = rsp_q.size();
    while (idx > 0 && rsp_q[idx-1].ready > msg.ready) idx--;
    rsp_q.insert(idx, msg);
  endfunction

  function void inject_gnt(int unsigned id, bit error);
    push_gnt('{0, id, error, '0, 1'b1});
  endfunction

  function void inject_rsp(amu_home_rsp_kind_e kind, int unsigned id);
    push_rsp('{0, kind, id, '0, 1'b1});
  endfunction

  function void snoop(line_addr_t line);
    snp_q.push_back(line);
  endfunction

  // DRIVE
  function void drive(int unsigned cycle);
    gnt_valid = 1'b0;
    rsp_valid = 1'b0;
    snp_valid = 1'b0;
    rx_req.drive(cycle, link_seen);
    rx_wb.drive(cycle, link_seen);
    rx_srsp.drive(cycle, link_seen);
    if (!link_seen) return;

    // grant
    if (gnt_credits > 0 && gnt_q.size() > 0 && gnt_q[0].ready <= cycle) begin
      amu_gnt_msg_t msg = gnt_q.pop_front();
      gnt_credits--;
      gnt_valid = 1'b1;
      gnt_flit.id = fetch_id_t'(msg.id);
      gnt_flit.error = msg.error;
      gnt_flit.data = (msg.error || msg.injected) ? {8{rand64()}} : mem.get(msg.line);
      if (msg.injected) begin
        tb_trace(cycle, $sformatf("home injected Grant id %0d", msg.id));
        return;
      end
      gnt_credit_wait += cycle - msg.ready;
      last_grant_id = msg.id;
      fetch_state[msg.id] = HF_FREE;
      fetch_outstanding--;
      line_state[msg.line] = msg.error ? HL_FREE : HL_HELD;
      line_free_cycle[msg.line] = cycle;
      ack_wait.push_back('{msg.id, msg.line, cycle});
      grant_cycle[msg.line] = cycle;
      grant_count++;
      tb_trace(cycle, $sformatf(
               "home Grant%s id %0d line 0x%011h", msg.error ? " with error" : "", msg.id, msg.line
               ));
      if (msg.error) begin
        error_cycle[msg.line] = cycle;
        grant_error_count++;
        model.on_grant_error(msg.line, cycle);
      end
    end

    // retry and writeback acknowledge
    if (rsp_credits > 0) begin
      foreach (rsp_q[i]) begin
        if (rsp_q[i].ready > cycle) break;
        if (rsp_q[i].kind == HRSP_WB_ACK && snp_sent_cycle.exists(rsp_q[i].line)) continue;
        rsp_credits--;
        rsp_valid = 1'b1;
        rsp_flit.kind = rsp_q[i].kind;
        rsp_flit.id = home_id_t'(rsp_q[i].id);
        if (rsp_q[i].injected) begin
          rsp_q.delete(i);
          break;
        end
        tb_trace(cycle, $sformatf(
                 "home %s id %0d line 0x%011h",
                 rsp_q[i].kind == HRSP_RETRY ? "Retry" : "WbAck",
                 rsp_q[i].id,
                 rsp_q[i].line
                 ));
        if (rsp_q[i].kind == HRSP_RETRY) begin
          fetch_state[rsp_q[i].id] = HF_RETRIED;
          retry_cycle[rsp_q[i].id] = cycle;
          retry_count++;
        end else begin
          wb_busy[rsp_q[i].id] = 1'b0;
          line_state[rsp_q[i].line] = HL_FREE;
          line_free_cycle[rsp_q[i].line] = cycle;
        end
        rsp_q.delete(i);
        break;
      end
    end

    // snoop, only for a line held and acknowledged
    if (snp_credits > 0) begin
      foreach (snp_q[i]) begin
        bit acked = 1'b1;
        foreach (ack_wait[j]) if (ack_wait[j].line == snp_q[i]) acked = 1'b0;
        if (state_of(snp_q[i]) != HL_HELD || !acked || snp_sent_cycle.exists(snp_q[i])) continue;
        snp_credits--;
        snp_valid = 1'b1;
        snp_flit.line_addr = snp_q[i];
        snp_sent_cycle[snp_q[i]] = cycle;
        tb_trace(cycle, $sformatf("home Snoop line 0x%011h", snp_q[i]));
        snp_q.delete(i);
        break;
      end
    end
  endfunction

  // SAMPLE
  function void sample (int unsigned cycle, logic link_up, logic req_valid, amu_home_req_flit_t req,
                        logic wb_valid, amu_home_wb_flit_t wb, logic srsp_valid,
                        amu_home_srsp_flit_t srsp, logic gnt_credit, logic rsp_credit,
                        logic snp_credit);
    if (req_valid) receive_req(cycle, req);
    if (wb_valid) receive_wb(cycle, wb);
    if (srsp_valid) receive_srsp(cycle, srsp);
    foreach (snp_sent_cycle[l])
    if (cycle - snp_sent_cycle[l] > cfg.snoop_bound)
      violation($sformatf("snoop of line 0x%011h unanswered after %0d cycles", l, cfg.snoop_bound),
                cycle);
    rx_req.post_sample();
    rx_wb.post_sample();
    rx_srsp.post_sample();

    if ((gnt_credit || rsp_credit || snp_credit) && (!link_up || !link_seen))
      violation("credit returned before the cycle after link-up rose", cycle);
    if (gnt_credit && ++gnt_credits > GNT_CREDITS) violation("GNT credits above 4", cycle);
    if (rsp_credit && ++rsp_credits > HRSP_CREDITS) violation("RSP credits above 4", cycle);
    if (snp_credit && ++snp_credits > int'(max_snp_credits))
      violation("SNP credits above 4", cycle);

    if (link_up && !link_seen) begin
      link_seen = 1'b1;
      link_rise_cycle = cycle;
      rx_req.link_rise();
      rx_wb.link_rise();
      rx_srsp.link_rise();
    end else if (!link_up && link_seen) link_fall();
  endfunction

  // LINK DOWN
  // Every transaction with us is cancelled and our ownership dropped.
  function void link_fall();
    link_seen = 1'b0;
    rx_req.link_fall();
    rx_wb.link_fall();
    rx_srsp.link_fall();
    gnt_credits = 0;
    rsp_credits = 0;
    snp_credits = 0;
    gnt_q.delete();
    rsp_q.delete();
    snp_q.delete();
    snp_sent_cycle.delete();
    ack_wait.delete();
    line_state.delete();
    line_free_cycle.delete();
    foreach (fetch_state[i]) fetch_state[i] = HF_FREE;
    foreach (wb_busy[i]) wb_busy[i] = 1'b0;
    fetch_outstanding = 0;
  endfunction

  // READ UNIQUE
  function void receive_req(int unsigned cycle, amu_home_req_flit_t req);
    int unsigned id = req.id;
    line_addr_t line = req.line_addr;
    bit resend = 1'b0;
    rx_req.receive(cycle, hold_time());
    ru_count++;
    tb_trace(cycle, $sformatf("home ReadUnique id %0d line 0x%011h", id, line));
    if (id >= cfg.fetch_slots) violation($sformatf("ReadUnique id %0d out of range", id), cycle);
    case (fetch_state[id])
      HF_RETRIED: begin
        if (fetch_line[id] != line)
          violation($sformatf(
                    "ReadUnique resent with id %0d for line 0x%011h, was 0x%011h",
                    id,
                    line,
                    fetch_line[id]
                    ), cycle);
        if (cycle < retry_cycle[id] + retry_backoff)
          violation($sformatf(
                    "ReadUnique id %0d resent %0d cycles after Retry, backoff %0d",
                    id,
                    cycle - retry_cycle[id],
                    retry_backoff
                    ), cycle);
        resend = 1'b1;
        resend_count++;
      end
      HF_FREE: ;
      default: violation($sformatf("ReadUnique reuses fetch id %0d while outstanding", id), cycle);
    endcase
    if (!resend) begin
      case (state_of(
          line
      ))
        HL_HELD: violation($sformatf("ReadUnique for line 0x%011h that we hold", line), cycle);
        HL_WB:
        violation($sformatf("ReadUnique for line 0x%011h with its writeback outstanding", line),
                  cycle);
        HL_FETCH: violation($sformatf("second ReadUnique for line 0x%011h", line), cycle);
        default: ;
      endcase
      if (line_free_cycle.exists(line) && line_free_cycle[line] == cycle)
        violation($sformatf("ReadUnique for line 0x%011h in the cycle it was released", line),
                  cycle);
      fetch_outstanding++;
      if (fetch_outstanding > max_fetch_outstanding) max_fetch_outstanding = fetch_outstanding;
    end
    line_state[line] = HL_FETCH;
    fetch_line[id]   = line;
    ru_cycle[line]   = cycle;
    if ((retry_lines.exists(line) && retry_lines[line] > 0) || chance(cfg.retry_percent)) begin
      if (retry_lines.exists(line) && retry_lines[line] > 0) retry_lines[line]--;
      fetch_state[id] = HF_WAIT_RETRY;
      push_rsp('{cycle + cfg.retry_latency, HRSP_RETRY, id, line, 1'b0});
    end else begin
      bit error = 1'b0;
      int unsigned latency = line_latency.exists(
          line
      ) ? line_latency[line] : urange(
          cfg.grant_latency_min, cfg.grant_latency_max
      );
      if (error_lines.exists(line) && error_lines[line] > 0) begin
        error_lines[line]--;
        error = 1'b1;
      end else if (chance(cfg.grant_error_percent)) error = 1'b1;
      fetch_state[id] = HF_WAIT_GRANT;
      push_gnt('{cycle + latency, id, error, line, 1'b0});
    end
  endfunction

  // WRITEBACK AND EVICT
  function void receive_wb(int unsigned cycle, amu_home_wb_flit_t wb);
    int unsigned id = wb.id;
    line_addr_t line = wb.line_addr;
    string what = (wb.kind == WB_WRITEBACK) ? "WriteBack" : "Evict";
    rx_wb.receive(cycle, hold_time());
    tb_trace(cycle, $sformatf("home %s id %0d line 0x%011h", what, id, line));
    if (id >= cfg.wb_ids) violation($sformatf("%s id %0d out of range", what, id), cycle);
    if (wb_busy[id]) violation($sformatf("%s reuses writeback id %0d", what, id), cycle);
    if (state_of(line) != HL_HELD)
      violation($sformatf("%s for line 0x%011h that we do not hold", what, line), cycle);
    if (wb.kind == WB_WRITEBACK) begin
      mem.set(line, wb.data);
      writeback_count++;
    end else evict_count++;
    wb_log[line].push_back('{cycle, wb.kind});
    model.on_release(line, cycle, mem.get(line), what);
    line_state[line] = HL_WB;
    wb_busy[id] = 1'b1;
    wb_line[id] = line;
    push_rsp('{cycle + urange(cfg.wback_latency_min, cfg.wback_latency_max), HRSP_WB_ACK, id, line,
             1'b0});
  endfunction

  // GRANT ACK AND SNOOP RESPONSES
  function void receive_srsp(int unsigned cycle, amu_home_srsp_flit_t srsp);
    line_addr_t line = srsp.line_addr;
    rx_srsp.receive(cycle, hold_time());
    tb_trace(cycle, $sformatf("home SRSP kind %0d id %0d line 0x%011h", srsp.kind, srsp.id, line));
    case (srsp.kind)
      SRSP_GRANT_ACK: begin
        int found = -1;
        foreach (ack_wait[i])
        if (found < 0 && ack_wait[i].id == srsp.id && ack_wait[i].line == line) found = i;
        if (found < 0)
          violation($sformatf("GrantAck id %0d line 0x%011h without a Grant", srsp.id, line),
                    cycle);
        ack_wait.delete(found);
        ack_count++;
      end
      SRSP_SNP_RESP, SRSP_SNP_RESP_DATA: begin
        bit data = srsp.kind == SRSP_SNP_RESP_DATA;
        if (!snp_sent_cycle.exists(line))
          violation($sformatf("snoop response for line 0x%011h never snooped", line), cycle);
        snp_sent_cycle.delete(line);
        if (state_of(line) == HL_HELD) begin
          if (data) mem.set(line, srsp.data);
          model.on_release(line, cycle, mem.get(line), data ? "SnpRespData" : "SnpResp");
          line_state[line] = HL_FREE;
          line_free_cycle[line] = cycle;
        end else if (data && state_of(line) == HL_WB) begin
          // the snoop data is newer than the WriteBack already taken for this line
          mem.set(line, srsp.data);
          model.on_release(line, cycle, srsp.data, "SnpRespData");
        end
      end
      default: violation($sformatf("SRSP kind %0d", srsp.kind), cycle);
    endcase
  endfunction

  function void end_check(int unsigned cycle);
    if (ack_wait.size() != 0)
      violation($sformatf(
                "Grant id %0d for line 0x%011h never acknowledged", ack_wait[0].id, ack_wait[0].line
                ), cycle);
  endfunction
endclass
