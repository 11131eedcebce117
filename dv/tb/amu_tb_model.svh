`include "amu_tb_fp.svh"

// REQUEST RECORD
class amu_op;
  int unsigned          seq;
  amu_req_flit_t        flit;
  int unsigned          not_before;
  bit                   auto_txn                                         = 1'b1;

  int unsigned          arrival;
  int unsigned          ahead;  // requests outstanding when it arrived
  int unsigned          link_index;  // requests before it since link-up
  bit                   sent;
  amu_status_e          dec_status;
  bit                   line_op;

  bit                   have_rsp;
  amu_rsp_flit_t        rsp;
  int unsigned          rsp_cycle;
  bit                   resolved;
  bit                   performed;
  amu_status_e          exp_status;
  bit            [63:0] exp_data;
  amu_sync_rec          sync;

  function string describe();
    return $sformatf(
        "%s %0dB addr 0x%012h data 0x%016h cmp 0x%016h src %0d txn %0d arrived %0d",
        op_name(
            flit.opcode
        ),
        size_bytes(
            flit.size
        ),
        flit.addr,
        flit.data,
        flit.compare,
        flit.src,
        flit.txn,
        arrival
    );
  endfunction
endclass

// MEMORY IMAGE OF THE HOME
class amu_mem;
  bit [LINE_W-1:0] lines[line_addr_t];
  bit [63:0] salt;

  function new(int unsigned seed);
    salt = mix64(64'(seed) ^ 64'h414D_5500_0000_0000);
  endfunction

  function bit [LINE_W-1:0] initial_value(line_addr_t line);
    bit [LINE_W-1:0] value;
    bit [63:0] h;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      h = mix64(salt ^ {line, 3'(w)});
      // keep some words small so compares and sign tests meet real values
      case (h[63:61])
        3'd0: h = {60'd0, h[3:0]};
        3'd1: h = {32'd0, h[31:0]};
        3'd2: h = {{32{h[31]}}, h[31:0]};
        default: ;
      endcase
      value[64*w+:64] = h;
    end
    return value;
  endfunction

  function bit [LINE_W-1:0] get(line_addr_t line);
    if (!lines.exists(line)) lines[line] = initial_value(line);
    return lines[line];
  endfunction

  function void set(line_addr_t line, bit [LINE_W-1:0] value);
    lines[line] = value;
  endfunction
endclass

// PER-LINE MODEL STATE
typedef struct {
  int unsigned arrival;
  int unsigned rsp_cycle;
  bit [LINE_W-1:0] value;
  bit wrote;
  bit performed;
  bit answered;
  bit carried;  // may belong to the ownership before the last release
  int unsigned ahead;
  logic [3:0] op;
  int unsigned link_index;
} amu_hist_t;

typedef struct {
  int unsigned cycle;
  bit [LINE_W-1:0] data;
  string what;
  int unsigned snoop_cycle;  // cycle the Snoop was valid, for snoop answers
  bit progress;  // the forward-progress rule applies to this answer
  bit waived;  // the line was being given back when the snoop found it
} amu_release_t;

typedef struct {
  int unsigned start;
  int unsigned beat;
} amu_err_window_t;

class amu_line_rec;
  line_addr_t line;
  bit [LINE_W-1:0] value;  // after every resolved op
  amu_op pending[$];
  amu_hist_t hist[$];
  bit [LINE_W-1:0] hist_base;
  amu_release_t releases[$];
  amu_err_window_t err_windows[$];
  int unsigned grants[$];
  int unsigned window_start;
  bit written;  // a write since the last release, older than hist
  bit maybe_written;  // a write that may fall before the last release
  int unsigned snoops_open;  // ops keep their history while a snoop may need it
  bit [LINE_W-1:0] foreign_mask;  // bytes the competing requester writes
  bit foreign_active;
endclass

// REFERENCE MODEL AND SCOREBOARD
class amu_ref_model;
  amu_tb_cfg cfg;
  amu_mem mem;
  amu_line_rec lines[line_addr_t];
  amu_op outstanding[bit [15:0]];
  int unsigned reserved[bit [15:0]];  // keys of CREDIT_RETURN flits, until cycle
  int unsigned stray[bit [15:0]];  // keys of flits sent without a credit, and their cycle
  int unsigned seq;
  int unsigned sent;
  int unsigned answered;
  int unsigned last_progress;
  int unsigned status_count[16];
  int unsigned wb_checks;
  int unsigned progress_checks;  // snoop answers that had to carry a waiting op
  int unsigned progress_waived;
  int unsigned progress_judged;  // snoop answers the forward-progress rule was applied to
  int unsigned snoop_checks;
  bit progress_rule = 1'b1;
  amu_sync_model sync;

  function new(amu_tb_cfg cfg, amu_mem mem);
    this.cfg = cfg;
    this.mem = mem;
    sync = new(cfg, this);
  endfunction

  function amu_line_rec line_rec(line_addr_t line);
    if (!lines.exists(line)) begin
      amu_line_rec rec = new();
      rec.line = line;
      rec.value = mem.get(line);
      rec.hist_base = rec.value;
      lines[line] = rec;
    end
    return lines[line];
  endfunction

  // DECODE
  function void decode(amu_op op);
    amu_req_flit_t f = op.flit;
    bit int_op = is_int_op(f.opcode);
    bit sync_op = f.opcode inside {OP_BARRIER_ARRIVE, OP_WAIT_ADDR, OP_WAIT_BARRIER};
    bit addr_op = int_op || f.opcode inside {OP_FADD, OP_WAIT_ADDR};
    op.line_op = 1'b0;
    if (f.opcode == 4'hE) op.dec_status = ST_ERR_OPCODE;
    else if ((f.opcode == OP_FADD && !cfg.fp_en) || (sync_op && !cfg.sync_en))
      op.dec_status = ST_ERR_UNSUPPORTED;
    else if ((int_op || f.opcode == OP_WAIT_ADDR) && f.size inside {SIZE_1B, SIZE_2B})
      op.dec_status = ST_ERR_SIZE;
    else if (f.opcode == OP_FADD && f.size inside {SIZE_1B, SIZE_8B}) op.dec_status = ST_ERR_SIZE;
    else if (addr_op && (f.addr % size_bytes(f.size)) != 0) op.dec_status = ST_ERR_ALIGN;
    else begin
      op.dec_status = ST_OK;
      if (sync_op) sync.decode(op);
      else begin
        if (!int_op && f.opcode != OP_FADD)
          tb_fail($sformatf("reference model has no expectation for %s", op.describe()));
        op.line_op = 1'b1;
      end
    end
  endfunction

  // EXECUTE
  // Returns the status, the old value and the updated line.
  function void execute(amu_op op, input bit [LINE_W-1:0] line_in, output bit [LINE_W-1:0] line,
                        output amu_status_e status, output bit [63:0] old, output bit wrote);
    int unsigned nbytes = size_bytes(op.flit.size);
    int unsigned offset = op.flit.addr[LINE_OFFSET_W-1:0];
    bit [63:0] mask = size_mask(op.flit.size);
    bit [63:0] d = op.flit.data & mask;
    bit [63:0] c = op.flit.compare & mask;
    bit [63:0] result;
    bit signed [63:0] so, sd;
    line = line_in;
    old  = '0;
    for (int b = 0; b < nbytes; b++) old[8*b+:8] = line[8*(offset+b)+:8];
    if (op.flit.size == SIZE_4B) begin
      so = {{32{old[31]}}, old[31:0]};
      sd = {{32{d[31]}}, d[31:0]};
    end else begin
      so = old;
      sd = d;
    end
    status = ST_OK;
    wrote  = 1'b1;
    case (op.flit.opcode)
      OP_SWAP: result = d;
      OP_CAS: begin
        result = d;
        if (old != c) begin
          status = ST_CMP_FAIL;
          wrote  = 1'b0;
        end
      end
      OP_ADD:  result = old + d;
      OP_AND:  result = old & d;
      OP_OR:   result = old | d;
      OP_XOR:  result = old ^ d;
      OP_SMIN: result = (sd < so) ? d : old;
      OP_SMAX: result = (sd > so) ? d : old;
      OP_UMIN: result = (d < old) ? d : old;
      OP_UMAX: result = (d > old) ? d : old;
      OP_FADD: result = 64'(amu_ref_fadd(op.flit.size == SIZE_2B, old[31:0], d[31:0]));
      default: tb_fail($sformatf("execute called for %s", op.describe()));
    endcase
    result &= mask;
    if (wrote) for (int b = 0; b < nbytes; b++) line[8*(offset+b)+:8] = result[8*b+:8];
  endfunction

  // REQUESTS
  function void on_request(amu_op op, int unsigned cycle);
    bit [15:0] key = {op.flit.src, op.flit.txn};
    if (outstanding.exists(key))
      tb_fail($sformatf("testbench reused src %0d txn %0d", op.flit.src, op.flit.txn));
    op.seq = seq++;
    op.arrival = cycle;
    op.ahead = outstanding.size();
    op.link_index = link_requests++;
    op.sent = 1'b1;
    decode(op);
    sync.on_request(op, cycle);
    outstanding[key] = op;
    sent++;
    last_progress = cycle;
    if (op.line_op) begin
      amu_line_rec rec = line_rec(line_of(op.flit.addr));
      if (rec.foreign_active && (op_bytes(op) & rec.foreign_mask) != 0)
        tb_fail($sformatf("testbench sent %s to bytes the competing requester writes", op.describe()
                ));
      rec.pending.push_back(op);
    end
  endfunction

  function bit [LINE_W-1:0] op_bytes(amu_op op);
    bit [LINE_W-1:0] mask = '0;
    int unsigned offset = op.flit.addr[LINE_OFFSET_W-1:0];
    for (int b = 0; b < size_bytes(op.flit.size); b++) mask[8*(offset+b)+:8] = 8'hFF;
    return mask;
  endfunction

  function bit key_busy(bit [15:0] key, int unsigned cycle);
    if (outstanding.exists(key)) return 1'b1;
    if (reserved.exists(key)) begin
      if (reserved[key] > cycle) return 1'b1;
      reserved.delete(key);
    end
    return 1'b0;
  endfunction

  // REQUESTS TAKEN FROM THE PORT
  // For a snoop valid in cycle s, the request credits returned since link-up
  // up to s+2, less the initial ones and less the CREDIT_RETURN flits sent up
  // to s+1, count the oldest requests the unit had taken in by s. The count is
  // known once cycle s+2 has been sampled.
  int unsigned link_requests;
  int unsigned link_credit_returns;
  int unsigned link_credits;
  int unsigned returns_before;  // CREDIT_RETURN flits up to the previous cycle
  bit          link_was_up;
  int unsigned counted_at[int unsigned];  // by snoop cycle
  bit          count_waits[line_addr_t];  // lines with a release waiting for its count

  function void on_req_credit(int unsigned cycle, logic credit, logic link_up);
    int counted;
    bit waiting[line_addr_t];
    if (draining && credit && cycle > drain_access + DRAIN_CREDIT_STOP)
      tb_fail($sformatf(
              "request credit returned in cycle %0d, the drain started with the CTRL write in cycle %0d",
              cycle,
              drain_access
              ));
    if (link_up && !link_was_up) begin
      link_requests = 0;
      link_credit_returns = 0;
      link_credits = 0;
      returns_before = 0;
    end
    link_was_up = link_up;
    if (credit) link_credits++;
    if (cycle >= 2) begin
      counted = int'(link_credits) - int'(REQ_CREDITS) - int'(returns_before);
      counted_at[cycle-2] = (counted > 0) ? counted : 0;
    end
    returns_before = link_credit_returns;
    sync.tick(cycle);

    // releases that waited for this count
    waiting = count_waits;
    count_waits.delete();
    foreach (waiting[l]) check_releases(line_rec(l));
  endfunction

  function bit count_known(int unsigned snoop_cycle);
    return counted_at.exists(snoop_cycle);
  endfunction

  function int unsigned requests_counted(int unsigned snoop_cycle);
    if (!counted_at.exists(snoop_cycle))
      tb_fail($sformatf(
              "request count for the snoop in cycle %0d asked for before cycle %0d was sampled",
              snoop_cycle,
              snoop_cycle + 2
              ));
    return counted_at[snoop_cycle];
  endfunction

  // DRAIN
  // From the APB access cycle of the CTRL write that starts the drain, the
  // unit returns no request credit. One already on its way may still appear
  // in the two cycles after it.
  localparam int unsigned DRAIN_CREDIT_STOP = 2;
  bit          draining;
  int unsigned drain_access;

  function void on_drain_start(int unsigned cycle);
    draining = 1'b1;
    drain_access = cycle;
  endfunction

  // A flit sent while the fabric holds no request credit is dropped and
  // gets no response, whatever room the ingress FIFO has.
  function void on_stray_flit(amu_req_flit_t flit, int unsigned cycle);
    stray[{flit.src, flit.txn}] = cycle;
    reserved[{flit.src, flit.txn}] = cycle + 400;
  endfunction

  function void on_credit_return(amu_req_flit_t flit, int unsigned cycle);
    link_credit_returns++;
    reserved[{flit.src, flit.txn}] = cycle + 400;
  endfunction

  // RESPONSES
  function void on_response(amu_rsp_flit_t rsp, int unsigned cycle);
    bit [15:0] key = {rsp.src, rsp.txn};
    amu_op op;
    if (!outstanding.exists(key)) begin
      if (stray.exists(key))
        tb_fail($sformatf(
                "response in cycle %0d to src %0d txn %0d, a flit sent without a request credit in cycle %0d",
                cycle,
                rsp.src,
                rsp.txn,
                stray[key]
                ));
      if (reserved.exists(key))
        tb_fail($sformatf(
                "response to a CREDIT_RETURN flit (src %0d txn %0d) in cycle %0d",
                rsp.src,
                rsp.txn,
                cycle
                ));
      tb_fail($sformatf(
              "response for src %0d txn %0d with no request outstanding in cycle %0d",
              rsp.src,
              rsp.txn,
              cycle
              ));
    end
    op = outstanding[key];
    outstanding.delete(key);
    op.have_rsp = 1'b1;
    op.rsp = rsp;
    op.rsp_cycle = cycle;
    answered++;
    status_count[rsp.status]++;
    last_progress = cycle;
    if (sync.on_response(op, cycle)) return;
    if (!op.line_op) begin
      op.resolved   = 1'b1;
      op.exp_status = op.dec_status;
      op.exp_data   = '0;
      if (rsp.status != op.dec_status || rsp.data != 64'd0)
        tb_fail($sformatf(
                "%s: expected %s data 0, seen %s data 0x%016h in cycle %0d",
                op.describe(),
                status_name(
                    op.dec_status
                ),
                status_name(
                    rsp.status
                ),
                rsp.data,
                cycle
                ));
      return;
    end
    resolve(line_rec(line_of(op.flit.addr)), 1'b0);
  endfunction

  // FETCH ERROR WINDOWS
  function bit fetch_error_allowed(amu_line_rec rec, amu_op op);
    foreach (rec.err_windows[i])
    if (rec.err_windows[i].beat + 4 >= op.arrival && rec.err_windows[i].beat < op.rsp_cycle)
      return 1'b1;
    return 1'b0;
  endfunction

  function bit fetch_error_required(amu_line_rec rec, amu_op op, output int unsigned beat);
    foreach (rec.err_windows[i])
    if (rec.err_windows[i].start <= op.arrival && op.arrival < rec.err_windows[i].beat &&
          op.rsp_cycle > rec.err_windows[i].beat) begin
      beat = rec.err_windows[i].beat;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // RESOLVE IN ARRIVAL ORDER
  // Ops to one line are checked in arrival order, so an answer that overtakes
  // an earlier op of its line waits here until that op is answered.
  function void resolve(amu_line_rec rec, bit force_all);
    while (rec.pending.size() > 0 && (rec.pending[0].have_rsp || force_all ||
                                      rec.pending[0].flit.opcode == OP_WAIT_ADDR)) begin
      amu_op op = rec.pending.pop_front();
      amu_status_e st;
      bit [63:0] old;
      bit wrote;
      int unsigned beat;
      op.resolved = 1'b1;
      if (op.flit.opcode == OP_WAIT_ADDR) begin
        sync.resolve_wait(rec, op);
        continue;
      end
      if (op.have_rsp && op.rsp.status == ST_ERR_FETCH) begin
        op.exp_status = ST_ERR_FETCH;
        op.exp_data   = '0;
        if (!fetch_error_allowed(rec, op))
          tb_fail($sformatf(
                  "%s: ERR_FETCH in cycle %0d without a Grant with error for line 0x%011h in reach",
                  op.describe(),
                  op.rsp_cycle,
                  rec.line
                  ));
        if (op.rsp.data != 64'd0)
          tb_fail($sformatf("%s: ERR_FETCH with data 0x%016h", op.describe(), op.rsp.data));
      end else begin
        if (op.have_rsp && fetch_error_required(rec, op, beat))
          tb_fail($sformatf(
                  "%s: expected ERR_FETCH (Grant with error in cycle %0d), seen %s in cycle %0d",
                  op.describe(),
                  beat,
                  status_name(
                      op.rsp.status
                  ),
                  op.rsp_cycle
                  ));
        execute(op, rec.value, rec.value, st, old, wrote);
        if (wrote && op.have_rsp) sync.on_line_write(rec, op);
        op.performed  = 1'b1;
        op.exp_status = st;
        op.exp_data   = old;
        if (op.have_rsp && (op.rsp.status != st || op.rsp.data != old))
          tb_fail($sformatf(
                  "%s: expected %s data 0x%016h, seen %s data 0x%016h in cycle %0d",
                  op.describe(),
                  status_name(
                      st
                  ),
                  old,
                  status_name(
                      op.rsp.status
                  ),
                  op.rsp.data,
                  op.rsp_cycle
                  ));
      end
      rec.hist.push_back('{op.arrival, op.have_rsp ? op.rsp_cycle : 32'hFFFF_FFFF, rec.value,
                         op.performed && op.exp_status == ST_OK, op.performed, op.have_rsp, 1'b0,
                         op.ahead, op.flit.opcode, op.link_index});
    end
    check_releases(rec);
  endfunction

  // RELEASES
  // A line given back in cycle c carries the state after a prefix of its ops
  // in arrival order. The prefix holds every op answered by c or before the
  // line was granted again, and no op that arrived at c or later. A snoop
  // answer also holds the oldest op that was waiting 2 cycles before the
  // snoop, unless the snoop found the line being given back.
  function void on_release(line_addr_t line, int unsigned cycle, bit [LINE_W-1:0] data, string what,
                           int unsigned snoop_cycle = 0, bit progress = 1'b0);
    amu_line_rec rec = line_rec(line);
    if (((data ^ rec.value) & rec.foreign_mask) != 0)
      tb_fail($sformatf(
              "%s of line 0x%011h in cycle %0d changed bytes written by the competing requester",
              what,
              line,
              cycle
              ));
    rec.releases.push_back('{cycle, data, what, snoop_cycle, progress, 1'b0});
    rec.window_start = cycle;
    check_releases(rec);
  endfunction

  // A stale WriteBack or Evict that follows a snoop answer shows that the
  // snoop found the line being given back, so no op had to wait for it.
  function void on_stale_giveback(line_addr_t line);
    amu_line_rec rec = line_rec(line);
    for (int i = rec.releases.size() - 1; i >= 0; i--) begin
      if (rec.releases[i].snoop_cycle != 0) begin
        rec.releases[i].waived = 1'b1;
        return;
      end
    end
  endfunction

  function void on_snoop_sent(line_addr_t line);
    amu_line_rec rec = line_rec(line);
    rec.snoops_open++;
  endfunction

  function void on_snoop_answered(line_addr_t line);
    amu_line_rec rec = line_rec(line);
    if (rec.snoops_open > 0) rec.snoops_open--;
  endfunction

  function void on_grant(line_addr_t line, int unsigned cycle);
    amu_line_rec rec = line_rec(line);
    rec.grants.push_back(cycle);
  endfunction

  function void on_grant_error(line_addr_t line, int unsigned cycle);
    amu_line_rec rec = line_rec(line);
    rec.err_windows.push_back('{rec.window_start, cycle});
    rec.window_start = cycle + 1;
  endfunction

  // COMPETING REQUESTER
  // Its writes land between our ownerships and only on bytes our ops leave
  // alone, so every state the model keeps takes them at once.
  function void on_foreign_write(line_addr_t line, bit [LINE_W-1:0] data, bit [LINE_W-1:0] mask);
    amu_line_rec rec = line_rec(line);
    rec.foreign_mask |= mask;
    rec.foreign_active = 1'b1;
    rec.value = (rec.value & ~mask) | (data & mask);
    rec.hist_base = (rec.hist_base & ~mask) | (data & mask);
    foreach (rec.hist[i]) rec.hist[i].value = (rec.hist[i].value & ~mask) | (data & mask);
  endfunction

  function void end_foreign(line_addr_t line);
    amu_line_rec rec = line_rec(line);
    rec.foreign_active = 1'b0;
    if (rec.releases.size() == 0) rec.foreign_mask = '0;
  endfunction

  function bit [LINE_W-1:0] state_at(amu_line_rec rec, int k);
    return (k == 0) ? rec.hist_base : rec.hist[k-1].value;
  endfunction

  // The prefix is found from the data. Where ops left the data unchanged
  // several prefixes fit, so the shortest is taken and the ops up to the
  // longest are carried as belonging to either ownership.
  function void check_releases(amu_line_rec rec);
    while (rec.releases.size() > 0) begin
      amu_release_t rel = rec.releases[0];
      bit dirty_kind = rel.what inside {"WriteBack", "SnpRespData"};
      int unsigned next_grant = 32'hFFFF_FFFF;
      int arrived = 0;
      int lo = 0;
      int progress_op = -1;
      int lo_before_progress = -1;
      int match = -1;
      int last_fit = -1;
      bit data_seen = 1'b0;
      bit surely_dirty = rec.written;
      bit maybe_dirty = rec.written | rec.maybe_written;
      if (rec.pending.size() > 0 && rec.pending[0].arrival < rel.cycle) return;
      if (rel.progress && progress_rule && !count_known(rel.snoop_cycle)) begin
        count_waits[rec.line] = 1'b1;
        return;
      end
      foreach (rec.grants[i]) begin
        if (rec.grants[i] > rel.cycle) begin
          next_grant = rec.grants[i];
          break;
        end
      end

      // every op answered by the release or before the line came back is in it
      foreach (rec.hist[i]) begin
        if (rec.hist[i].arrival < rel.cycle) arrived = i + 1;
        if (rec.hist[i].arrival < rel.cycle && rec.hist[i].performed && rec.hist[i].answered &&
            (rec.hist[i].rsp_cycle <= rel.cycle || rec.hist[i].rsp_cycle <= next_grant))
          lo = i + 1;
      end

      // forward progress
      if (rel.progress && progress_rule) begin
        progress_judged++;
        foreach (rec.hist[i]) begin
          if (i < arrived && rec.hist[i].performed && rec.hist[i].arrival + 2 <= rel.snoop_cycle &&
              rec.hist[i].rsp_cycle >= rel.snoop_cycle &&
              rec.hist[i].link_index < requests_counted(
                  rel.snoop_cycle
              )) begin
            progress_op = i;
            break;
          end
        end
        // a wait ahead of it that had no answer is the oldest op, and it was performed
        if (progress_op >= 0 && sync.wait_ahead(rec, rel, rec.hist[progress_op].link_index))
          progress_op = -1;
        if (progress_op >= 0 && rel.waived) progress_waived++;
        else if (progress_op >= 0) begin
          progress_checks++;
          if (progress_op + 1 > lo) begin
            lo_before_progress = lo;
            lo = progress_op + 1;
          end
        end
      end

      // a dirty answer needs a write in a fitting prefix, a clean one a fitting prefix without one
      for (int k = 0; k <= arrived; k++) begin
        if (k >= lo && ((state_at(rec, k) ^ rel.data) & ~rec.foreign_mask) == 0) begin
          data_seen = 1'b1;
          last_fit  = k;
          if (match < 0 && (dirty_kind ? maybe_dirty : !surely_dirty)) match = k;
        end
        if (k < arrived && rec.hist[k].wrote) begin
          maybe_dirty = 1'b1;
          if (!rec.hist[k].carried) surely_dirty = 1'b1;
        end
      end
      if (match < 0) begin
        bit [LINE_W-1:0] expect_value = state_at(rec, arrived);
        int word = first_diff(rel.data & ~rec.foreign_mask, expect_value & ~rec.foreign_mask);
        dump_history(rec, rel, word);
        if (progress_op >= 0 && !rel.waived)
          $display(
              "INFO %s of line 0x%011h: op arrived in cycle %0d (%0d requests ahead of it) waited at the snoop in cycle %0d and must be in it",
              rel.what,
              rec.line,
              rec.hist[progress_op].arrival,
              rec.hist[progress_op].ahead,
              rel.snoop_cycle
          );
        if (!data_seen && lo_before_progress >= 0) begin
          for (int k = lo_before_progress; k < lo; k++)
          if (((state_at(rec, k) ^ rel.data) & ~rec.foreign_mask) == 0)
            tb_fail($sformatf(
                    "%s of line 0x%011h in cycle %0d leaves out %s, which arrived in cycle %0d and had no response when the snoop arrived in cycle %0d",
                    rel.what,
                    rec.line,
                    rel.cycle,
                    op_name(
                        rec.hist[progress_op].op
                    ),
                    rec.hist[progress_op].arrival,
                    rel.snoop_cycle
                    ));
        end
        if (!data_seen)
          tb_fail($sformatf(
                  "%s of line 0x%011h in cycle %0d: word %0d is 0x%016h, expected 0x%016h after %0d ops (at least %0d)",
                  rel.what,
                  rec.line,
                  rel.cycle,
                  word,
                  rel.data[64*word+:64],
                  expect_value[64*word+:64],
                  arrived,
                  lo
                  ));
        if (dirty_kind)
          tb_fail($sformatf(
                  "%s of line 0x%011h in cycle %0d with no write since it was fetched",
                  rel.what,
                  rec.line,
                  rel.cycle
                  ));
        tb_fail($sformatf(
                "%s of line 0x%011h in cycle %0d after a write", rel.what, rec.line, rel.cycle));
      end

      sync.on_release(rec, rel, lo);
      for (int k = 0; k < match; k++) void'(rec.hist.pop_front());
      for (int k = 0; k < last_fit - match; k++) rec.hist[k].carried = 1'b1;
      rec.written = 1'b0;
      rec.maybe_written = 1'b0;
      rec.hist_base = rel.data;
      void'(rec.releases.pop_front());
      wb_checks++;
      if (rel.snoop_cycle != 0) snoop_checks++;
    end

    // nothing older than the current value can be asked for again
    if (rec.releases.size() == 0 && rec.snoops_open == 0) begin
      foreach (rec.hist[i]) begin
        if (rec.hist[i].carried) rec.maybe_written |= rec.hist[i].wrote;
        else rec.written |= rec.hist[i].wrote;
      end
      rec.hist.delete();
      rec.hist_base = rec.value;
      rec.grants.delete();
      if (!rec.foreign_active) rec.foreign_mask = '0;
    end
  endfunction

  function void dump_history(amu_line_rec rec, amu_release_t rel, int word);
    $display("INFO line 0x%011h before the ops below: word %0d 0x%016h", rec.line, word,
             rec.hist_base[64*word+:64]);
    foreach (rec.hist[i])
    $display(
        "INFO   op %0d arrived %0d answered %0d wrote %0d carried %0d, then word %0d 0x%016h",
        i,
        rec.hist[i].arrival,
        rec.hist[i].rsp_cycle,
        rec.hist[i].wrote,
        rec.hist[i].carried,
        word,
        rec.hist[i].value[64*word+:64]
    );
    foreach (rec.releases[i])
    $display(
        "INFO   %s in cycle %0d, word %0d 0x%016h",
        rec.releases[i].what,
        rec.releases[i].cycle,
        word,
        rec.releases[i].data[64*word+:64]
    );
  endfunction

  function int first_diff(bit [LINE_W-1:0] a, bit [LINE_W-1:0] b);
    for (int w = 0; w < WORDS_PER_LINE; w++) if (a[64*w+:64] != b[64*w+:64]) return w;
    return 0;
  endfunction

  // RESET OF THE UNIT
  // Requests in flight are lost and so is every line we held, so the model
  // restarts from the home memory.
  function void on_unit_reset(int unsigned cycle);
    int counted = int'(link_credits) - int'(REQ_CREDITS) - int'(link_credit_returns);
    draining = 1'b0;

    // No request credit comes back in reset and no flit is sent, so the count
    // of a snoop just before the reset is complete now. Its release is then
    // checked below with the rest.
    foreach (count_waits[l])
    foreach (lines[l].releases[i]) begin
      amu_release_t rel = lines[l].releases[i];
      if (rel.progress && !count_known(rel.snoop_cycle))
        counted_at[rel.snoop_cycle] = (counted > 0) ? counted : 0;
    end
    count_waits.delete();
    foreach (lines[l]) resolve(lines[l], 1'b1);
    foreach (lines[l]) begin
      amu_line_rec rec = lines[l];
      rec.value   = mem.get(l);
      rec.written = 1'b0;
      rec.hist.delete();
      rec.hist_base = rec.value;
      rec.err_windows.delete();
      rec.releases.delete();
      rec.grants.delete();
      rec.snoops_open   = 0;
      rec.maybe_written = 1'b0;
      rec.window_start  = cycle;
    end
    outstanding.delete();
    sync.on_unit_reset();
  endfunction

  // END OF TEST
  function void final_check(bit held[line_addr_t]);
    $display("INFO forward-progress rule applied to %0d snoop answers, %0d had to carry a waiting op, %0d waived",
             progress_judged, progress_checks, progress_waived);
    sync.final_check();
    if (outstanding.size() != 0) begin
      foreach (outstanding[k]) begin
        tb_fail(
            $sformatf(
            "%0d requests never answered, first: %s", outstanding.size(), outstanding[k].describe()
            ));
      end
    end
    foreach (lines[l]) begin
      if (lines[l].pending.size() != 0) tb_fail($sformatf("line 0x%011h has unresolved ops", l));
      if (lines[l].releases.size() != 0)
        tb_fail($sformatf(
                "line 0x%011h has an unchecked %s from cycle %0d%s",
                l,
                lines[l].releases[0].what,
                lines[l].releases[0].cycle,
                count_waits.exists(l) ? ", its snoop's request count still unknown" : ""
                ));
      if (!held.exists(l) && mem.get(l) != lines[l].value)
        tb_fail($sformatf(
                "home memory of line 0x%011h differs from the model (word %0d)",
                l,
                first_diff(
                    mem.get(l), lines[l].value
                )
                ));
    end
  endfunction
endclass
