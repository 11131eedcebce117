// REQUEST RECORD
class amu_op;
  int unsigned          seq;
  amu_req_flit_t        flit;
  int unsigned          not_before;
  bit                   auto_txn    = 1'b1;

  int unsigned          arrival;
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
} amu_hist_t;

typedef struct {
  int unsigned cycle;
  bit [LINE_W-1:0] data;
  string what;
} amu_release_t;

typedef struct {
  int unsigned start;
  int unsigned beat;
} amu_err_window_t;

class amu_line_rec;
  line_addr_t                   line;
  bit              [LINE_W-1:0] value;  // after every resolved op
  amu_op                        pending                                                        [$];
  amu_hist_t                    hist                                                           [$];
  bit              [LINE_W-1:0] hist_base;
  amu_release_t                 releases                                                       [$];
  amu_err_window_t              err_windows                                                    [$];
  int unsigned                  window_start;
  bit                           written;  // a write since the last release, older than hist
  bit                           maybe_written;  // a write that may fall after the last release
endclass

// REFERENCE MODEL AND SCOREBOARD
class amu_ref_model;
  amu_tb_cfg   cfg;
  amu_mem      mem;
  amu_line_rec lines          [line_addr_t];
  amu_op       outstanding[bit               [15:0]];
  int unsigned reserved[bit                  [15:0]];  // keys of CREDIT_RETURN flits, until cycle
  int unsigned seq;
  int unsigned sent;
  int unsigned answered;
  int unsigned last_progress;
  int unsigned status_count   [         16];
  int unsigned wb_checks;

  function new(amu_tb_cfg cfg, amu_mem mem);
    this.cfg = cfg;
    this.mem = mem;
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
      if (!int_op) tb_fail($sformatf("reference model has no expectation for %s", op.describe()));
      op.line_op = 1'b1;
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
    op.sent = 1'b1;
    decode(op);
    outstanding[key] = op;
    sent++;
    last_progress = cycle;
    if (op.line_op) begin
      amu_line_rec rec = line_rec(line_of(op.flit.addr));
      rec.pending.push_back(op);
    end
  endfunction

  function bit key_busy(bit [15:0] key, int unsigned cycle);
    if (outstanding.exists(key)) return 1'b1;
    if (reserved.exists(key)) begin
      if (reserved[key] > cycle) return 1'b1;
      reserved.delete(key);
    end
    return 1'b0;
  endfunction

  function void on_credit_return(amu_req_flit_t flit, int unsigned cycle);
    reserved[{flit.src, flit.txn}] = cycle + 400;
  endfunction

  // RESPONSES
  function void on_response(amu_rsp_flit_t rsp, int unsigned cycle);
    bit [15:0] key = {rsp.src, rsp.txn};
    amu_op op;
    if (!outstanding.exists(key)) begin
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
    while (rec.pending.size() > 0 && (rec.pending[0].have_rsp || force_all)) begin
      amu_op op = rec.pending.pop_front();
      amu_status_e st;
      bit [63:0] old;
      bit wrote;
      int unsigned beat;
      op.resolved = 1'b1;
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
                         op.performed && op.exp_status == ST_OK});
    end
    check_releases(rec);
  endfunction

  // RELEASES
  // A line given back in cycle c must carry the state after a prefix of its
  // ops in arrival order: every op answered by c and at most every op that
  // arrived before c.
  function void on_release(line_addr_t line, int unsigned cycle, bit [LINE_W-1:0] data,
                           string what);
    amu_line_rec rec = line_rec(line);
    rec.releases.push_back('{cycle, data, what});
    rec.window_start = cycle;
    check_releases(rec);
  endfunction

  function void on_grant_error(line_addr_t line, int unsigned cycle);
    amu_line_rec rec = line_rec(line);
    rec.err_windows.push_back('{rec.window_start, cycle});
    rec.window_start = cycle + 1;
  endfunction

  function void check_releases(amu_line_rec rec);
    while (rec.releases.size() > 0) begin
      amu_release_t rel = rec.releases[0];
      bit dirty_kind = rel.what inside {"WriteBack", "SnpRespData"};
      bit surely_dirty = rec.written;
      bit maybe_dirty;
      int last_answered = -1;
      int arrived = 0;
      int match = -1;
      if (rec.pending.size() > 0 && rec.pending[0].arrival < rel.cycle) return;
      foreach (rec.hist[i]) begin
        if (rec.hist[i].arrival < rel.cycle) arrived = i + 1;
        if (rec.hist[i].rsp_cycle <= rel.cycle) last_answered = i;
      end

      // a dirty release takes the longest prefix that matches, a clean one the shortest
      for (int j = last_answered + 1; j <= arrived && match < 0; j++) begin
        int k = dirty_kind ? arrived + last_answered + 1 - j : j;
        if ((k == 0 ? rec.hist_base : rec.hist[k-1].value) == rel.data) match = k;
      end
      if (match < 0) begin
        bit [LINE_W-1:0] expect_value = (arrived == 0) ? rec.hist_base : rec.hist[arrived-1].value;
        int word = first_diff(rel.data, expect_value);
        tb_fail($sformatf(
                "%s of line 0x%011h in cycle %0d: word %0d is 0x%016h, expected 0x%016h after %0d ops",
                rel.what,
                rec.line,
                rel.cycle,
                word,
                rel.data[64*word+:64],
                expect_value[64*word+:64],
                arrived
                ));
      end

      // a write answered by the release is in it, a later one may be
      for (int k = 0; k <= last_answered; k++) surely_dirty |= rec.hist[k].wrote;
      maybe_dirty = surely_dirty | rec.maybe_written;
      rec.maybe_written = 1'b0;
      for (int k = last_answered + 1; k < arrived; k++) begin
        maybe_dirty |= rec.hist[k].wrote;
        rec.maybe_written |= rec.hist[k].wrote;
      end
      if (dirty_kind && !maybe_dirty)
        tb_fail($sformatf(
                "%s of line 0x%011h in cycle %0d with no write since it was fetched",
                rel.what,
                rec.line,
                rel.cycle
                ));
      if (!dirty_kind && surely_dirty)
        tb_fail($sformatf(
                "%s of line 0x%011h in cycle %0d after a write", rel.what, rec.line, rel.cycle));

      for (int k = 0; k < match; k++) void'(rec.hist.pop_front());
      rec.written   = 1'b0;
      rec.hist_base = rel.data;
      void'(rec.releases.pop_front());
      wb_checks++;
    end

    // nothing older than the current value can be asked for again
    if (rec.releases.size() == 0) begin
      foreach (rec.hist[i]) rec.written |= rec.hist[i].wrote;
      rec.hist.delete();
      rec.hist_base = rec.value;
    end
  endfunction

  function int first_diff(bit [LINE_W-1:0] a, bit [LINE_W-1:0] b);
    for (int w = 0; w < WORDS_PER_LINE; w++) if (a[64*w+:64] != b[64*w+:64]) return w;
    return 0;
  endfunction

  // RESET OF THE UNIT
  // Requests in flight are lost and so is every line we held, so the model
  // restarts from the home memory.
  function void on_unit_reset(int unsigned cycle);
    foreach (lines[l]) resolve(lines[l], 1'b1);
    foreach (lines[l]) begin
      amu_line_rec rec = lines[l];
      rec.value   = mem.get(l);
      rec.written = 1'b0;
      rec.hist.delete();
      rec.hist_base = rec.value;
      rec.err_windows.delete();
      rec.window_start = cycle;
    end
    outstanding.delete();
  endfunction

  // END OF TEST
  function void final_check(bit held[line_addr_t]);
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
        tb_fail($sformatf("line 0x%011h has an unchecked release", l));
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
