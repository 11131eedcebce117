// RECEIVE CHANNEL OF THE HOME
class amu_home_rx;
  string       name;
  int unsigned entries;
  int unsigned hold_min;  // 0 takes the common hold time of the home
  int unsigned hold_max;
  int unsigned owed;
  int          dut_credits;
  int unsigned free_at                                               [$];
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

typedef struct {
  int unsigned     cycle;
  bit [LINE_W-1:0] data;  // the memory's line after the write
} amu_comp_write_t;

// SNOOPS TO US
typedef enum int {
  SNP_HELD,     // only while the line is held and acknowledged
  SNP_ANY,      // in any state the home rules allow
  SNP_INJECTED  // against the home rules, for protocol error tests
} amu_snp_mode_e;

typedef struct {
  line_addr_t    line;
  int unsigned   cycle;
  amu_snp_mode_e mode;
  bit            exact;  // a later send counts as a slip
} amu_snp_plan_t;

typedef struct {
  int unsigned     cycle;
  longint unsigned starved;   // SRSP credit-starved cycles before it
  amu_home_line_e  state;
  bit              injected;
  bit              progress;
} amu_snp_out_t;

// what a WriteBack or Evict still on its way after our snoop answer must carry
typedef struct {
  amu_srsp_kind_e  kind;
  bit [LINE_W-1:0] data;
} amu_stale_t;

// COMPETING REQUESTER
typedef enum int {
  CR_OFF,
  CR_WAIT,
  CR_WANT,
  CR_HOLD
} amu_comp_e;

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
  int snp_credit_from[$];  // per SNP credit held, the answer that freed it, -1 from link-up
  int unsigned snp_answered_at[$];  // answers whose credit has not come back
  int unsigned max_snp_credits;
  bit link_seen;
  int unsigned link_rise_cycle;

  // line and id state
  amu_home_line_e line_state[line_addr_t];
  int unsigned line_free_cycle[line_addr_t];
  amu_home_fetch_e fetch_state[32];
  line_addr_t fetch_line[32];
  int unsigned retry_cycle[32];
  bit wb_busy[64];
  bit wb_stale[64];
  line_addr_t wb_line[64];
  amu_wb_kind_e wb_kind_of[line_addr_t];
  bit [LINE_W-1:0] wb_data_of[line_addr_t];
  amu_ack_wait_t ack_wait[$];

  // RETRY_BACKOFF as written, with the old value for Retries close to a write
  int unsigned retry_backoff;
  int unsigned retry_backoff_old;
  int unsigned backoff_write_cycle;

  // outgoing
  amu_gnt_msg_t gnt_q[$];
  amu_hrsp_msg_t rsp_q[$];

  // snoops
  amu_snp_out_t snp_out[line_addr_t];
  amu_snp_plan_t snp_plan[$];
  line_addr_t snp_q[$];  // sent once the line is held and acknowledged
  int unsigned snoop_on_ack[line_addr_t];  // one snoop this many cycles after the next GrantAck
  int unsigned snoop_on_grant[line_addr_t];  // one snoop this many cycles after the next Grant
  amu_stale_t stale[line_addr_t];
  line_addr_t unused_base;  // lines no test uses, for snoops of lines never fetched
  bit unused_valid;
  longint unsigned srsp_starved;

  // competing requester
  amu_comp_e comp_state[line_addr_t];
  int unsigned comp_until[line_addr_t];
  bit comp_stopping[line_addr_t];
  bit [LINE_W-1:0] comp_mask;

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
  int unsigned ack_cycle[line_addr_t];
  int unsigned error_cycle[line_addr_t];
  amu_wb_log_t wb_log[line_addr_t][$];
  int unsigned max_fetch_outstanding;
  int unsigned last_grant_id;
  longint unsigned gnt_credit_wait;  // cycles grants waited past their ready cycle
  int unsigned fetch_outstanding;
  int unsigned snoop_count;
  int unsigned snoop_by_state[4];
  int unsigned snoop_slips;
  int unsigned snoop_answers[3];
  int unsigned snoop_worst;  // Snoop to answer, less the cycles without an SRSP credit
  int unsigned snoop_worst_raw;
  int unsigned snoop_reuse_least;  // fewest cycles seen from an answer to a Snoop on its credit
  int unsigned snp_sent_cycle[line_addr_t];
  amu_home_line_e snp_sent_state[line_addr_t];
  amu_srsp_kind_e snp_answer[line_addr_t];
  int unsigned snp_answer_cycle[line_addr_t];
  int unsigned snp_answer_waited[line_addr_t];  // cycles without an SRSP credit before it
  bit [LINE_W-1:0] snp_answer_data[line_addr_t];
  int unsigned stale_count;  // WriteBack or Evict dropped after our snoop answer
  int unsigned wb_during_snoop;  // WriteBack or Evict taken while its snoop was unanswered
  int unsigned wback_held;  // cycles a ready WbAck waited for a snoop answer
  int unsigned comp_takes;
  int unsigned comp_retries;
  amu_comp_write_t comp_writes[line_addr_t][$];

  // Beats sent without a credit while the home holds none on the channel,
  // each in a cycle in which the unit returns a credit on it, or with
  // stray_on_credit clear in one in which it returns none. A GNT beat
  // carries a fetch id with no ReadUnique outstanding, an RSP beat a WbAck
  // of a writeback id that is free, and neither changes any state.
  logic early_gnt_credit;  // credit outputs before this cycle's inputs
  logic early_rsp_credit;
  logic early_snp_credit;
  line_addr_t stray_snp_q[$];
  int unsigned stray_gnt_q[$];
  int unsigned stray_rsp_q[$];
  int unsigned stray_from;
  int unsigned stray_until;
  bit stray_on_credit = 1'b1;
  int unsigned stray_snp_cycles[$];
  int unsigned stray_gnt_cycles[$];
  int unsigned stray_rsp_cycles[$];
  int unsigned stray_snp_line[line_addr_t];  // the cycle it went out
  bit stray_gnt_now;
  bit stray_rsp_now;
  bit stray_snp_now;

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
    retry_backoff_old = RETRY_BACKOFF_RESET;
    max_snp_credits = SNP_CREDITS;
    snoop_reuse_least = '1;
    comp_mask = '0;
    comp_mask[LINE_W-1-:64] = '1;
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

  function int unsigned hold_time(amu_home_rx rx);
    if (rx.hold_min != 0) return urange(rx.hold_min, rx.hold_max);
    return urange(cfg.home_entry_hold_min, cfg.home_entry_hold_max);
  endfunction

  function void held_lines(ref bit held[line_addr_t]);
    foreach (line_state[l]) if (line_state[l] != HL_FREE) held[l] = 1'b1;
  endfunction

  function bit busy();
    bit comp = 1'b0;
    foreach (comp_state[l]) comp |= comp_state[l] != CR_OFF;
    return gnt_q.size() != 0 || rsp_q.size() != 0 || ack_wait.size() != 0 || snp_q.size() != 0 ||
        snp_plan.size() != 0 || snp_out.size() != 0 || fetch_outstanding != 0 || comp;
  endfunction

  function string busy_text();
    string text = $sformatf(
        "%0d Grants, %0d RSP messages, %0d GrantAcks, %0d fetches, %0d snoops open, %0d planned",
        gnt_q.size(),
        rsp_q.size(),
        ack_wait.size(),
        fetch_outstanding,
        snp_out.size(),
        snp_plan.size() + snp_q.size()
    );
    foreach (snp_plan[i])
    text = {
      text, $sformatf(", snoop of 0x%011h planned for %0d", snp_plan[i].line, snp_plan[i].cycle)
    };
    return text;
  endfunction

  function bit acked(line_addr_t line);
    foreach (ack_wait[j]) if (ack_wait[j].line == line) return 1'b0;
    return 1'b1;
  endfunction

  // RETRY BACKOFF
  // A Retry sent 4 or more cycles after the APB access cycle of a write uses
  // the new value, and one closer to it either value. Tests write the
  // register with no Retry pending, so one older value is enough.
  function void set_retry_backoff(int unsigned value, int unsigned access_cycle);
    retry_backoff_old = retry_backoff;
    retry_backoff = (value == 0) ? 1 : value;
    backoff_write_cycle = access_cycle;
  endfunction

  function int unsigned backoff_for(int unsigned retry_cycle);
    if (retry_cycle >= backoff_write_cycle + 4) return retry_backoff;
    if (retry_cycle + 4 <= backoff_write_cycle) return retry_backoff_old;
    return (retry_backoff_old < retry_backoff) ? retry_backoff_old : retry_backoff;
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

  function void snoop_at(line_addr_t line, int unsigned cycle, amu_snp_mode_e mode,
                         bit exact = 1'b1);
    snp_plan.push_back('{line, cycle, mode, exact});
  endfunction

  // The competing requester takes the line whenever we do not hold it, keeps
  // it a while, writes its own word and gives it back.
  function void compete(line_addr_t line);
    comp_state[line] = CR_WANT;
    comp_stopping[line] = 1'b0;
  endfunction

  function void stop_competing(line_addr_t line);
    if (comp_state.exists(line) && comp_state[line] != CR_OFF) comp_stopping[line] = 1'b1;
  endfunction

  function bit comp_holds(line_addr_t line);
    return comp_state.exists(line) && comp_state[line] == CR_HOLD;
  endfunction

  // DRIVE
  function void drive(int unsigned cycle);
    gnt_valid = 1'b0;
    rsp_valid = 1'b0;
    snp_valid = 1'b0;
    stray_gnt_now = 1'b0;
    stray_rsp_now = 1'b0;
    stray_snp_now = 1'b0;
    rx_req.drive(cycle, link_seen);
    rx_wb.drive(cycle, link_seen);
    rx_srsp.drive(cycle, link_seen);
    if (!link_seen) begin
      drive_strays(cycle);
      return;
    end
    drive_competitor(cycle);

    // snoop first, so a WbAck ready in the same cycle waits for its answer
    if (snp_credits > 0 && snoop_credit_ready(cycle)) drive_snoop(cycle);

    // grant, never for a line the competing requester holds
    if (gnt_credits > 0) begin
      int pick = -1;
      foreach (gnt_q[i]) begin
        if (gnt_q[i].ready > cycle) break;
        if (!gnt_q[i].injected && comp_holds(gnt_q[i].line)) continue;
        pick = i;
        break;
      end
      if (pick >= 0) begin
        amu_gnt_msg_t msg = gnt_q[pick];
        gnt_q.delete(pick);
        gnt_credits--;
        gnt_valid = 1'b1;
        gnt_flit.id = fetch_id_t'(msg.id);
        gnt_flit.error = msg.error;
        gnt_flit.data = (msg.error || msg.injected) ? {8{rand64()}} : mem.get(msg.line);
        if (msg.injected) tb_trace(cycle, $sformatf("home injected Grant id %0d", msg.id));
        else begin
          gnt_credit_wait += cycle - msg.ready;
          last_grant_id = msg.id;
          fetch_state[msg.id] = HF_FREE;
          fetch_outstanding--;
          line_state[msg.line] = msg.error ? HL_FREE : HL_HELD;
          line_free_cycle[msg.line] = cycle;
          ack_wait.push_back('{msg.id, msg.line, cycle});
          grant_cycle[msg.line] = cycle;
          grant_count++;
          tb_trace(
              cycle, $sformatf(
              "home Grant%s id %0d line 0x%011h", msg.error ? " with error" : "", msg.id, msg.line
              ));
          if (msg.error) begin
            error_cycle[msg.line] = cycle;
            grant_error_count++;
            model.on_grant_error(msg.line, cycle);
          end else begin
            model.on_grant(msg.line, cycle);
            // Planned from the Grant, and sent no earlier than the cycle after our GrantAck.
            if (snoop_on_grant.exists(msg.line)) begin
              snoop_at(msg.line, cycle + snoop_on_grant[msg.line], SNP_HELD, 1'b0);
              snoop_on_grant.delete(msg.line);
            end
          end
        end
      end
    end

    // retry and writeback acknowledge, no WbAck while a snoop of the line is unanswered
    if (rsp_credits > 0) begin
      foreach (rsp_q[i]) begin
        if (rsp_q[i].ready > cycle) break;
        if (rsp_q[i].kind == HRSP_WB_ACK && !rsp_q[i].injected && snp_out.exists(
                rsp_q[i].line
            )) begin
          wback_held++;
          continue;
        end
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
    drive_strays(cycle);
  endfunction

  function void drive_strays(int unsigned cycle);
    if (cycle < stray_from || cycle > stray_until) return;
    if (stray_snp_q.size() != 0 && !snp_valid && snp_credits == 0 &&
        early_snp_credit === stray_on_credit) begin
      line_addr_t line = stray_snp_q.pop_front();
      snp_valid = 1'b1;
      snp_flit.line_addr = line;
      stray_snp_line[line] = cycle;
      stray_snp_cycles.push_back(cycle);
      stray_snp_now = 1'b1;
      tb_trace(cycle, $sformatf("home Snoop line 0x%011h without a credit", line));
    end
    if (stray_gnt_q.size() != 0 && !gnt_valid && gnt_credits == 0 &&
        early_gnt_credit === stray_on_credit) begin
      int unsigned id = stray_gnt_q.pop_front();
      if (fetch_state[id] != HF_FREE)
        violation($sformatf("Grant without a credit planned for outstanding fetch id %0d", id), cycle);
      gnt_valid = 1'b1;
      gnt_flit.id = fetch_id_t'(id);
      gnt_flit.error = 1'b0;
      gnt_flit.data = {8{rand64()}};
      stray_gnt_cycles.push_back(cycle);
      stray_gnt_now = 1'b1;
      tb_trace(cycle, $sformatf("home Grant id %0d without a credit", id));
    end
    if (stray_rsp_q.size() != 0 && !rsp_valid && rsp_credits == 0 &&
        early_rsp_credit === stray_on_credit) begin
      int unsigned id = stray_rsp_q.pop_front();
      if (wb_busy[id])
        violation($sformatf("WbAck without a credit planned for outstanding writeback id %0d", id),
                  cycle);
      rsp_valid = 1'b1;
      rsp_flit.kind = HRSP_WB_ACK;
      rsp_flit.id = home_id_t'(id);
      stray_rsp_cycles.push_back(cycle);
      stray_rsp_now = 1'b1;
      tb_trace(cycle, $sformatf("home WbAck id %0d without a credit", id));
    end
  endfunction

  // SNOOP SELECTION
  function bit snoop_allowed(line_addr_t line, amu_snp_mode_e mode);
    if (snp_out.exists(line)) return 1'b0;
    if (mode == SNP_INJECTED) return 1'b1;
    if (!acked(line)) return 1'b0;
    if (mode == SNP_HELD) return state_of(line) == HL_HELD;
    return state_of(line) != HL_FETCH;
  endfunction

  // TRACKER REUSE
  // A credit freed by an answer carries a Snoop no earlier than snoop_reuse
  // cycles after that answer. At 0 every credit held can be spent at once.
  function bit snoop_credit_ready(int unsigned cycle);
    foreach (snp_credit_from[i])
    if (snp_credit_from[i] < 0 || snp_credit_from[i] + cfg.snoop_reuse <= cycle) return 1'b1;
    return 1'b0;
  endfunction

  function void spend_snoop_credit(int unsigned cycle);
    foreach (snp_credit_from[i]) begin
      int from = snp_credit_from[i];
      if (from >= 0 && from + cfg.snoop_reuse > cycle) continue;
      if (from >= 0 && cycle - from < snoop_reuse_least) snoop_reuse_least = cycle - from;
      snp_credit_from.delete(i);
      return;
    end
  endfunction

  function void send_snoop(int unsigned cycle, line_addr_t line, bit injected);
    amu_home_line_e state = state_of(line);
    spend_snoop_credit(cycle);
    snp_credits--;
    snp_valid = 1'b1;
    snp_flit.line_addr = line;
    snp_out[line] = '{cycle, srsp_starved, state, injected, state == HL_HELD && !injected};
    snp_sent_cycle[line] = cycle;
    snp_sent_state[line] = state;
    model.on_snoop_sent(line);
    snoop_count++;
    snoop_by_state[state]++;
    tb_trace(cycle, $sformatf(
             "home Snoop line 0x%011h (home state %s%s)",
             line,
             state.name(),
             injected ? ", injected" : ""
             ));
  endfunction

  function void drive_snoop(int unsigned cycle);
    // a loose plan for a line given back meanwhile is dropped
    for (int i = snp_plan.size() - 1; i >= 0; i--)
    if (!snp_plan[i].exact && snp_plan[i].cycle <= cycle && snp_plan[i].mode == SNP_HELD &&
          state_of(
            snp_plan[i].line
        ) != HL_HELD)
      snp_plan.delete(i);
    foreach (snp_plan[i]) begin
      if (snp_plan[i].cycle > cycle || !snoop_allowed(snp_plan[i].line, snp_plan[i].mode)) continue;
      if (snp_plan[i].cycle < cycle && snp_plan[i].exact) snoop_slips++;
      send_snoop(cycle, snp_plan[i].line, snp_plan[i].mode == SNP_INJECTED);
      snp_plan.delete(i);
      return;
    end
    foreach (snp_q[i]) begin
      if (!snoop_allowed(snp_q[i], SNP_HELD)) continue;
      send_snoop(cycle, snp_q[i], 1'b0);
      snp_q.delete(i);
      return;
    end
    foreach (comp_state[l]) begin
      if (comp_state[l] == CR_WANT && snoop_allowed(l, SNP_HELD)) begin
        send_snoop(cycle, l, 1'b0);
        return;
      end
    end
    if (cfg.snoop_permille != 0 && $urandom_range(999) < cfg.snoop_permille) random_snoop(cycle);
  endfunction

  // Lines that are not held are picked only when no stale giveback can
  // still follow, so an answer with data always belongs to a known state.
  function void random_snoop(int unsigned cycle);
    line_addr_t candidates[$];
    int unsigned kind = $urandom_range(99);
    if (kind < cfg.snoop_free_percent) begin
      if (unused_valid && chance(50)) begin
        line_addr_t line = unused_base + $urandom_range(4095);
        if (snoop_allowed(line, SNP_ANY)) send_snoop(cycle, line, 1'b0);
        return;
      end
      foreach (line_state[l])
      if (line_state[l] == HL_FREE && !stale.exists(l) && snoop_allowed(l, SNP_ANY))
        candidates.push_back(l);
    end else if (kind < cfg.snoop_free_percent + cfg.snoop_wb_percent) begin
      foreach (line_state[l])
      if (line_state[l] == HL_WB && !wb_stale_line(l) && snoop_allowed(l, SNP_ANY))
        candidates.push_back(l);
    end else begin
      bit idle_only = chance(cfg.snoop_idle_percent);
      foreach (line_state[l]) begin
        if (line_state[l] != HL_HELD || !snoop_allowed(l, SNP_HELD)) continue;
        if (idle_only && model.lines.exists(l) && model.lines[l].pending.size() != 0) continue;
        candidates.push_back(l);
      end
    end
    if (candidates.size() == 0) return;
    send_snoop(cycle, candidates[$urandom_range(candidates.size()-1)], 1'b0);
  endfunction

  function bit wb_stale_line(line_addr_t line);
    for (int i = 0; i < 64; i++) if (wb_busy[i] && wb_stale[i] && wb_line[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // COMPETING REQUESTER
  function void drive_competitor(int unsigned cycle);
    foreach (comp_state[l]) begin
      case (comp_state[l])
        CR_WAIT: if (cycle >= comp_until[l]) comp_state[l] = comp_stopping[l] ? CR_OFF : CR_WANT;
        CR_WANT:
        if (state_of(l) == HL_FREE && !snp_out.exists(l)) begin
          comp_state[l] = CR_HOLD;
          comp_until[l] = cycle + urange(cfg.comp_hold_min, cfg.comp_hold_max);
          comp_takes++;
          tb_trace(cycle, $sformatf("competing requester takes line 0x%011h", l));
        end
        CR_HOLD:
        if (cycle >= comp_until[l]) begin
          bit [LINE_W-1:0] data = mem.get(l);
          data = (data & ~comp_mask) | ({8{rand64()}} & comp_mask);
          mem.set(l, data);
          model.on_foreign_write(l, data, comp_mask);
          comp_writes[l].push_back('{cycle, data});
          comp_state[l] = CR_WAIT;
          comp_until[l] = cycle + urange(cfg.comp_gap_min, cfg.comp_gap_max);
          tb_trace(cycle, $sformatf("competing requester gives back line 0x%011h", l));
        end
        default: ;
      endcase
    end
  endfunction

  // SAMPLE
  function void sample (int unsigned cycle, logic link_up, logic req_valid, amu_home_req_flit_t req,
                        logic wb_valid, amu_home_wb_flit_t wb, logic srsp_valid,
                        amu_home_srsp_flit_t srsp, logic gnt_credit, logic rsp_credit,
                        logic snp_credit);
    if (link_seen && rx_srsp.dut_credits <= 0) srsp_starved++;

    // The two channels have no order within a cycle, so a refetch must come
    // after the snoop answer that releases the line, never with it.
    if (req_valid && srsp_valid && srsp.kind != SRSP_GRANT_ACK && srsp.line_addr == req.line_addr &&
        state_of(
            req.line_addr
        ) == HL_HELD)
      violation($sformatf(
                "ReadUnique for line 0x%011h in the cycle of its snoop answer", req.line_addr),
                cycle);
    if (req_valid) receive_req(cycle, req);
    if (wb_valid) receive_wb(cycle, wb);
    if (srsp_valid) receive_srsp(cycle, srsp);

    // snoop bound, one more cycle for each cycle without an SRSP credit
    foreach (snp_out[l]) begin
      longint unsigned limit = cfg.snoop_bound + (srsp_starved - snp_out[l].starved);
      if (cycle - snp_out[l].cycle > limit)
        violation($sformatf(
                  "snoop of line 0x%011h sent in cycle %0d unanswered after %0d cycles (%0d without an SRSP credit)",
                  l,
                  snp_out[l].cycle,
                  cycle - snp_out[l].cycle,
                  srsp_starved - snp_out[l].starved
                  ), cycle);
    end
    rx_req.post_sample();
    rx_wb.post_sample();
    rx_srsp.post_sample();

    if ((stray_gnt_now && gnt_credit !== stray_on_credit) ||
        (stray_rsp_now && rsp_credit !== stray_on_credit) ||
        (stray_snp_now && snp_credit !== stray_on_credit))
      violation({"credit output changed within the cycle of a beat sent without a credit, ",
                 "so the cycle cannot be classified"}, cycle);
    if ((gnt_credit || rsp_credit || snp_credit) && (!link_up || !link_seen))
      violation("credit returned before the cycle after link-up rose", cycle);
    if (gnt_credit && ++gnt_credits > int'(cfg.gnt_credits))
      violation($sformatf("GNT credits above %0d", cfg.gnt_credits), cycle);
    if (rsp_credit && ++rsp_credits > HRSP_CREDITS)
      violation($sformatf("RSP credits above %0d", HRSP_CREDITS), cycle);
    if (snp_credit && ++snp_credits > int'(max_snp_credits))
      violation($sformatf("SNP credits above %0d", max_snp_credits), cycle);
    if (snp_credit) snp_credit_from.push_back(snp_answered_at.size() != 0 ?
                                              int'(snp_answered_at.pop_front()) : -1);

    if (link_up && !link_seen) begin
      link_seen = 1'b1;
      link_rise_cycle = cycle;
      rx_req.link_rise();
      rx_wb.link_rise();
      rx_srsp.link_rise();
    end else if (!link_up && link_seen) link_fall();
  endfunction

  // LINK DOWN
  // Every transaction with us is cancelled, our ownership is dropped and
  // pending snoops end as misses.
  function void link_fall();
    link_seen = 1'b0;
    rx_req.link_fall();
    rx_wb.link_fall();
    rx_srsp.link_fall();
    gnt_credits = 0;
    rsp_credits = 0;
    snp_credits = 0;
    snp_credit_from.delete();
    snp_answered_at.delete();
    gnt_q.delete();
    rsp_q.delete();
    snp_q.delete();
    snp_plan.delete();
    foreach (snp_out[l]) model.on_snoop_answered(l);
    snp_out.delete();
    snoop_on_ack.delete();
    snoop_on_grant.delete();
    stale.delete();
    ack_wait.delete();
    line_state.delete();
    line_free_cycle.delete();
    foreach (fetch_state[i]) fetch_state[i] = HF_FREE;
    foreach (wb_busy[i]) wb_busy[i] = 1'b0;
    foreach (wb_stale[i]) wb_stale[i] = 1'b0;
    fetch_outstanding = 0;
    retry_backoff = RETRY_BACKOFF_RESET;
    retry_backoff_old = RETRY_BACKOFF_RESET;
    backoff_write_cycle = 0;
  endfunction

  // READ UNIQUE
  function void receive_req(int unsigned cycle, amu_home_req_flit_t req);
    int unsigned id = req.id;
    line_addr_t line = req.line_addr;
    bit resend = 1'b0;
    rx_req.receive(cycle, hold_time(rx_req));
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
        if (cycle < retry_cycle[id] + backoff_for(retry_cycle[id]))
          violation($sformatf(
                    "ReadUnique id %0d resent %0d cycles after Retry, backoff %0d",
                    id,
                    cycle - retry_cycle[id],
                    backoff_for(
                        retry_cycle[id]
                    )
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
      stale.delete(line);
      fetch_outstanding++;
      if (fetch_outstanding > max_fetch_outstanding) max_fetch_outstanding = fetch_outstanding;
    end
    line_state[line] = HL_FETCH;
    fetch_line[id]   = line;
    ru_cycle[line]   = cycle;
    if ((retry_lines.exists(
            line
        ) && retry_lines[line] > 0) || chance(
            cfg.retry_percent
        ) || (comp_holds(
            line
        ) && chance(
            cfg.comp_retry_percent
        ))) begin
      if (retry_lines.exists(line) && retry_lines[line] > 0) retry_lines[line]--;
      if (comp_holds(line)) comp_retries++;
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
  // One that follows our snoop answer for the line is stale: it is dropped
  // and still acknowledged.
  function void receive_wb(int unsigned cycle, amu_home_wb_flit_t wb);
    int unsigned id = wb.id;
    line_addr_t line = wb.line_addr;
    string what = (wb.kind == WB_WRITEBACK) ? "WriteBack" : "Evict";
    bit is_stale = 1'b0;
    rx_wb.receive(cycle, hold_time(rx_wb));
    tb_trace(cycle, $sformatf("home %s id %0d line 0x%011h", what, id, line));
    if (id >= cfg.wb_ids) violation($sformatf("%s id %0d out of range", what, id), cycle);
    if (wb_busy[id]) violation($sformatf("%s reuses writeback id %0d", what, id), cycle);
    if (state_of(line) == HL_HELD) begin
      if (wb.kind == WB_WRITEBACK) mem.set(line, wb.data);
      model.on_release(line, cycle, mem.get(line), what);
      if (snp_out.exists(line)) wb_during_snoop++;
    end else if (state_of(line) == HL_FREE && stale.exists(line)) begin
      amu_srsp_kind_e answer = stale[line].kind;
      if ((wb.kind == WB_WRITEBACK) != (answer == SRSP_SNP_RESP_DATA))
        violation($sformatf(
                  "%s of line 0x%011h after our snoop answer %s",
                  what,
                  line,
                  answer == SRSP_SNP_RESP_DATA ? "SnpRespData" : "SnpResp"
                  ), cycle);
      if (wb.kind == WB_WRITEBACK && wb.data != stale[line].data)
        violation($sformatf(
                  "stale WriteBack of line 0x%011h differs from the SnpRespData before it (word %0d)",
                  line,
                  model.first_diff(
                      wb.data, stale[line].data
                  )
                  ), cycle);
      stale.delete(line);
      model.on_stale_giveback(line);
      stale_count++;
      is_stale = 1'b1;
      tb_trace(cycle, $sformatf("home drops stale %s of line 0x%011h", what, line));
    end else violation($sformatf("%s for line 0x%011h that we do not hold", what, line), cycle);
    if (wb.kind == WB_WRITEBACK) writeback_count++;
    else evict_count++;
    wb_log[line].push_back('{cycle, wb.kind});
    line_state[line] = HL_WB;
    wb_busy[id] = 1'b1;
    wb_stale[id] = is_stale;
    wb_line[id] = line;
    wb_kind_of[line] = wb.kind;
    wb_data_of[line] = (wb.kind == WB_WRITEBACK) ? wb.data : mem.get(line);
    if (!is_stale && cfg.snoop_on_wb_percent != 0 && chance(cfg.snoop_on_wb_percent))
      snoop_at(line, cycle + 1, SNP_ANY, 1'b0);
    push_rsp('{cycle + urange(cfg.wback_latency_min, cfg.wback_latency_max), HRSP_WB_ACK, id, line,
             1'b0});
  endfunction

  // GRANT ACK AND SNOOP ANSWERS
  function void receive_srsp(int unsigned cycle, amu_home_srsp_flit_t srsp);
    line_addr_t line = srsp.line_addr;
    rx_srsp.receive(cycle, hold_time(rx_srsp));
    tb_trace(cycle, $sformatf("home SRSP kind %0d id %0d line 0x%011h", srsp.kind, srsp.id, line));
    if (srsp.kind != SRSP_SNP_RESP_DATA && srsp.data != '0)
      violation($sformatf("SRSP kind %0d for line 0x%011h with nonzero data", srsp.kind, line),
                cycle);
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
        ack_cycle[line] = cycle;
        if (snoop_on_ack.exists(line)) begin
          snoop_at(line, cycle + 1 + snoop_on_ack[line], SNP_HELD);
          snoop_on_ack.delete(line);
        end else if (cfg.snoop_on_ack_permille != 0 && $urandom_range(
                999
            ) < cfg.snoop_on_ack_permille)
          snoop_at(line, cycle + 1 + $urandom_range(3), SNP_HELD, 1'b0);
      end
      SRSP_SNP_RESP, SRSP_SNP_RESP_DATA: receive_snoop_answer(cycle, srsp);
      default: violation($sformatf("SRSP kind %0d", srsp.kind), cycle);
    endcase
  endfunction

  function void receive_snoop_answer(int unsigned cycle, amu_home_srsp_flit_t srsp);
    line_addr_t line = srsp.line_addr;
    bit data = srsp.kind == SRSP_SNP_RESP_DATA;
    string what = data ? "SnpRespData" : "SnpResp";
    amu_snp_out_t snp;
    int unsigned latency;
    int unsigned waited;
    if (!snp_out.exists(line) && stray_snp_line.exists(line))
      violation($sformatf(
                "%s for line 0x%011h, whose Snoop was sent without a credit in cycle %0d",
                what,
                line,
                stray_snp_line[line]
                ), cycle);
    if (!snp_out.exists(line))
      violation($sformatf("%s for line 0x%011h never snooped", what, line), cycle);
    snp = snp_out[line];
    snp_out.delete(line);
    snp_answered_at.push_back(cycle);
    model.on_snoop_answered(line);
    if (srsp.id != 0) violation($sformatf("%s with id %0d", what, srsp.id), cycle);
    latency = cycle - snp.cycle;
    waited  = int'(srsp_starved - snp.starved);
    if (latency > snoop_worst_raw) snoop_worst_raw = latency;
    if (latency > waited && latency - waited > snoop_worst) snoop_worst = latency - waited;
    snoop_answers[srsp.kind]++;
    snp_answer[line] = srsp.kind;
    snp_answer_cycle[line] = cycle;
    snp_answer_waited[line] = waited;
    snp_answer_data[line] = srsp.data;
    case (state_of(
        line
    ))
      HL_HELD: begin
        if (data) mem.set(line, srsp.data);
        model.on_release(line, cycle, mem.get(line), what, snp.cycle, snp.progress);
        line_state[line] = HL_FREE;
        line_free_cycle[line] = cycle;
        stale[line] = '{srsp.kind, mem.get(line)};
      end
      HL_WB: begin
        // our WriteBack or Evict came first, so the answer repeats it
        if (data != (wb_kind_of[line] == WB_WRITEBACK))
          violation($sformatf(
                    "%s for line 0x%011h being given back with %s",
                    what,
                    line,
                    wb_kind_of[line] == WB_WRITEBACK ? "WriteBack" : "Evict"
                    ), cycle);
        if (data && srsp.data != wb_data_of[line])
          violation($sformatf(
                    "SnpRespData of line 0x%011h differs from its WriteBack (word %0d)",
                    line,
                    model.first_diff(
                        srsp.data, wb_data_of[line]
                    )
                    ), cycle);
      end
      HL_FETCH: begin
        if (data)
          violation($sformatf("SnpRespData for line 0x%011h that we are fetching", line), cycle);
      end
      default: begin
        if (data && !(stale.exists(
                line
            ) && stale[line].kind == SRSP_SNP_RESP_DATA && stale[line].data == srsp.data))
          violation($sformatf("SnpRespData for line 0x%011h that we do not hold", line), cycle);
      end
    endcase
  endfunction

  function void end_check(int unsigned cycle);
    if (ack_wait.size() != 0)
      violation($sformatf(
                "Grant id %0d for line 0x%011h never acknowledged", ack_wait[0].id, ack_wait[0].line
                ), cycle);
    if (snoop_slips != 0)
      violation($sformatf("%0d planned snoops could not be sent in their cycle", snoop_slips),
                cycle);
  endfunction
endclass
