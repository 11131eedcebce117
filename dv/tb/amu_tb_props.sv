// Port properties of the atomic unit, bound into amu_top for every top-level test.
module amu_tb_props
  import amu_pkg::*;
#(
    parameter bit FP_EN = 1'b0,
    // The package defaults are named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned WB_IDS = amu_pkg::WB_IDS,
    parameter int unsigned FETCH_SLOTS = amu_pkg::FETCH_SLOTS,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned AGE_LIMIT = 50_000,  // cycles a request may wait for its response
    parameter int unsigned SNOOP_BOUND = 256
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                fab_req_valid_i,
    input amu_req_flit_t       fab_req_flit_i,
    input logic                fab_req_credit_o,
    input logic                fab_rsp_valid_o,
    input amu_rsp_flit_t       fab_rsp_flit_o,
    input logic                home_req_valid_o,
    input amu_home_req_flit_t  home_req_flit_o,
    input logic                home_wb_valid_o,
    input amu_home_wb_flit_t   home_wb_flit_o,
    input logic                home_srsp_valid_o,
    input amu_home_srsp_flit_t home_srsp_flit_o,
    input logic                home_srsp_credit_i,
    input logic                home_gnt_valid_i,
    input amu_home_gnt_flit_t  home_gnt_flit_i,
    input logic                home_gnt_credit_o,
    input logic                home_rsp_valid_i,
    input amu_home_rsp_flit_t  home_rsp_flit_i,
    input logic                home_rsp_credit_o,
    input logic                home_snp_valid_i,
    input amu_home_snp_flit_t  home_snp_flit_i,
    input logic                home_snp_credit_o,
    input logic                home_link_up_o
);

  `include "amu_assert.svh"

  typedef logic [SRC_W+TXN_W-1:0] req_id_t;
  typedef logic [ADDR_W-2:0] lane_addr_t;  // address of a 16-bit lane

  typedef enum int {
    HOME_FREE,
    HOME_FETCH,
    HOME_HELD,
    HOME_GIVEN
  } home_line_e;

  // One accepted request
  typedef struct {
    req_id_t         id;
    logic [3:0]      opcode;
    logic [1:0]      size;
    addr_t           addr;
    data_t           data;
    data_t           compare;
    bit              int_op;        // integer op that decodes without error
    bit              writer;        // integer op or FADD that decodes without error
    int unsigned     arrive_epoch;  // give-backs of its line before it arrived
    longint          pred;          // A of the pair this request is B of, or -1
    longint          succ;          // B of the pair this request is A of, or -1
    int unsigned     lane_refs;     // lanes whose last op it is
    bit              done;
    logic [3:0]      status;
    data_t           old;
    int unsigned     rsp_epoch;
    longint unsigned arrive_cycle;
  } op_t;

  // One line at the home port
  typedef struct {
    home_line_e state;
    int unsigned snoops;  // Snoops to us not yet answered
    bit stale_ok;  // a WriteBack or Evict may still cross our snoop answer
    bit stale_dirty;  // that answer carried data, so the crossing one may be a WriteBack
    bit given_dirty;  // the give-back in flight was a WriteBack
    bit dirty_seen;  // a write of the current hold has been answered
    int unsigned epoch;  // give-backs so far
    line_data_t grant_data;
    logic [LANES_PER_LINE-1:0] touched;  // lanes a write may have changed in this hold
    longint unsigned snoop_cycle;
    longint unsigned snoop_starved;
  } line_t;

  // REFERENCE ALU
  // Written from the opcode table of the specification.
  function automatic data_t sized(input logic [1:0] size, input data_t value);
    unique case (size)
      2'(SIZE_8B): return value;
      2'(SIZE_4B): return {32'd0, value[31:0]};
      2'(SIZE_2B): return {48'd0, value[15:0]};
      default:     return {56'd0, value[7:0]};
    endcase
  endfunction

  function automatic data_t alu_result(input op_t op, input data_t old);
    data_t a;
    data_t b;
    logic  less_signed;
    logic  less_unsigned;
    a = sized(op.size, old);
    b = sized(op.size, op.data);
    less_unsigned = a < b;
    less_signed = (op.size == 2'(SIZE_8B)) ?
        ($signed(a) < $signed(b)) : ($signed(a[31:0]) < $signed(b[31:0]));
    unique case (op.opcode)
      4'(OP_SWAP): return b;
      4'(OP_CAS):  return (a == sized(op.size, op.compare)) ? b : a;
      4'(OP_ADD):  return sized(op.size, a + b);
      4'(OP_AND):  return a & b;
      4'(OP_OR):   return a | b;
      4'(OP_XOR):  return a ^ b;
      4'(OP_SMIN): return less_signed ? a : b;
      4'(OP_SMAX): return less_signed ? b : a;
      4'(OP_UMIN): return less_unsigned ? a : b;
      4'(OP_UMAX): return less_unsigned ? b : a;
      default:     return a;
    endcase
  endfunction

  function automatic bit aligned(input logic [1:0] size, input addr_t addr);
    unique case (size)
      2'(SIZE_8B): return addr[2:0] == '0;
      2'(SIZE_4B): return addr[1:0] == '0;
      2'(SIZE_2B): return !addr[0];
      default:     return 1'b1;
    endcase
  endfunction

  function automatic int unsigned lane_count(input logic [1:0] size);
    return (size == 2'(SIZE_8B)) ? 4 : (size == 2'(SIZE_4B)) ? 2 : 1;
  endfunction

  function automatic lane_addr_t first_lane(input logic [1:0] size, input addr_t addr);
    addr_t base;
    base = addr;
    if (size == 2'(SIZE_8B)) base[2:0] = '0;
    if (size == 2'(SIZE_4B)) base[1:0] = '0;
    return base[ADDR_W-1:1];
  endfunction

  // Lane of the line, 0 to 31
  function automatic int unsigned line_lane(input lane_addr_t lane);
    return int'(lane[4:0]);
  endfunction

  function automatic line_addr_t line_of(input addr_t addr);
    return addr[ADDR_W-1:LINE_OFFSET_W];
  endfunction

  // BOOKKEEPING
  op_t ops[longint];
  longint open_ops[req_id_t];  // requests without a response, by id
  longint last_op[lane_addr_t];  // the last writer or integer op on each lane
  longint age_q[$];  // requests by arrival, waits left out
  line_t lines[line_addr_t];
  longint next_seq;
  longint unsigned cycle;

  // Checks made, printed at the end of the test
  longint unsigned responses_checked;
  longint unsigned pairs_checked;
  longint unsigned give_backs_checked;
  longint unsigned answers_checked;

  int fab_credits;
  int gnt_credits;
  int hrsp_credits;
  int snp_credits;
  int srsp_credits;
  bit fetch_pending[32];
  bit fetch_retried[32];
  line_addr_t fetch_line[32];
  bit wb_pending[64];
  line_addr_t wb_line[64];

  // Failures found this cycle, each asserted below
  logic rsp_without_request_q;
  logic rsp_late_q;
  logic id_reused_q;
  logic status_wrong_q;
  logic order_wrong_q;
  logic fetch_wrong_q;
  logic give_back_wrong_q;
  logic answer_wrong_q;
  logic data_wrong_q;
  logic snoop_late_q;

  function automatic void complain(input string what);
    $display("%m: cycle %0d: %s", cycle, what);
  endfunction

  function automatic line_t line_get(input line_addr_t line);
    line_t fresh;
    if (lines.exists(line)) return lines[line];
    fresh = '{
        state: HOME_FREE,
        snoops: 0,
        stale_ok: 1'b0,
        stale_dirty: 1'b0,
        given_dirty: 1'b0,
        dirty_seen: 1'b0,
        epoch: 0,
        grant_data: '0,
        touched: '0,
        snoop_cycle: 0,
        snoop_starved: 0
    };
    return fresh;
  endfunction

  // Status and data of an integer op that decodes without error
  function automatic bit status_ok(input op_t op);
    bit cas_fails;
    cas_fails = (op.opcode == 4'(OP_CAS)) && (sized(op.size, op.old) != sized(op.size, op.compare));
    unique case (op.status)
      4'(ST_OK):        return !cas_fails && op.old == sized(op.size, op.old);
      4'(ST_CMP_FAIL):  return cas_fails && op.old == sized(op.size, op.old);
      4'(ST_ERR_FETCH): return op.old == '0;
      default:          return 1'b0;
    endcase
  endfunction

  // Drops a request once nothing refers to it any more.
  function automatic void retire(input longint seq);
    if (!ops.exists(seq)) return;
    if (ops[seq].done && ops[seq].lane_refs == 0 && ops[seq].succ < 0 &&
        (ops[seq].pred < 0 || !ops.exists(
            ops[seq].pred
        ))) begin
      ops.delete(seq);
    end
  endfunction

  // B's old value is A's result when both were performed in one hold.
  function automatic bit pair_ok(input longint a_seq, input longint b_seq);
    op_t   a;
    op_t   b;
    data_t expected;
    a = ops[a_seq];
    b = ops[b_seq];
    if (!(a.status inside {4'(ST_OK), 4'(ST_CMP_FAIL)})) return 1'b1;
    if (!(b.status inside {4'(ST_OK), 4'(ST_CMP_FAIL)})) return 1'b1;
    if (b.rsp_epoch != a.arrive_epoch) return 1'b1;
    pairs_checked++;
    expected = (a.status == 4'(ST_OK)) ? alu_result(a, a.old) : sized(a.size, a.old);
    if (b.old == expected) return 1'b1;
    complain($sformatf(
             "%0h/%0h at 0x%012h old 0x%016h, expected 0x%016h after %0h/%0h (opcode %0d old 0x%016h)",
             b.id[15:8],
             b.id[7:0],
             b.addr,
             b.old,
             expected,
             a.id[15:8],
             a.id[7:0],
             a.opcode,
             a.old
             ));
    return 1'b0;
  endfunction

  // Checks the data of a give-back against the ops of the hold that ends.
  function automatic bit given_data_ok(input line_addr_t line, input line_data_t data);
    line_t l;
    bit    ok;
    l  = line_get(line);
    ok = 1'b1;
    for (int lane = 0; lane < int'(LANES_PER_LINE); lane++) begin
      lane_addr_t key;
      key = {line, 5'(lane)};
      if (!l.touched[lane] && data[16*lane+:16] != l.grant_data[16*lane+:16]) begin
        complain($sformatf("line 0x%011h lane %0d changed with no write to it", line, lane));
        ok = 1'b0;
      end
      if (last_op.exists(key) && ops.exists(last_op[key])) begin
        op_t   p;
        data_t value;
        int    first;
        p = ops[last_op[key]];
        first = line_lane(first_lane(p.size, p.addr));
        if (p.int_op && p.done && (p.status inside {4'(ST_OK), 4'(ST_CMP_FAIL)}) &&
            p.rsp_epoch == l.epoch && p.arrive_epoch == l.epoch) begin
          value = (p.status == 4'(ST_OK)) ? alu_result(p, p.old) : sized(p.size, p.old);
          if (data[16*lane+:16] != value[16*(lane-first)+:16]) begin
            complain($sformatf(
                     "line 0x%011h lane %0d given back without the result of %0h/%0h",
                     line,
                     lane,
                     p.id[15:8],
                     p.id[7:0]
                     ));
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  // A hold ends: the line leaves us by give-back or snoop answer.
  function automatic void hold_ends(input line_addr_t line);
    line_t l;
    l = line_get(line);
    l.epoch++;
    l.dirty_seen = 1'b0;
    lines[line]  = l;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    rsp_without_request_q <= 1'b0;
    rsp_late_q            <= 1'b0;
    id_reused_q           <= 1'b0;
    status_wrong_q        <= 1'b0;
    order_wrong_q         <= 1'b0;
    fetch_wrong_q         <= 1'b0;
    give_back_wrong_q     <= 1'b0;
    answer_wrong_q        <= 1'b0;
    data_wrong_q          <= 1'b0;
    snoop_late_q          <= 1'b0;

    if (!rst_ni) begin
      // Requests in flight get no response and the home drops our lines.
      ops.delete();
      open_ops.delete();
      last_op.delete();
      age_q.delete();
      lines.delete();
      fab_credits  = 0;
      gnt_credits  = 0;
      hrsp_credits = 0;
      snp_credits  = 0;
      srsp_credits = 0;
      for (int i = 0; i < 32; i++) begin
        fetch_pending[i] = 1'b0;
        fetch_retried[i] = 1'b0;
      end
      for (int i = 0; i < 64; i++) begin
        wb_pending[i] = 1'b0;
      end
    end else begin
      cycle++;

      // RESPONSES
      if (fab_rsp_valid_o) begin
        req_id_t id;
        id = {fab_rsp_flit_o.src, fab_rsp_flit_o.txn};
        if (!open_ops.exists(id)) begin
          complain($sformatf(
                   "response to %0h/%0h, which has no request outstanding",
                   fab_rsp_flit_o.src,
                   fab_rsp_flit_o.txn
                   ));
          rsp_without_request_q <= 1'b1;
        end else begin
          longint seq;
          op_t    op;
          line_t  l;
          seq = open_ops[id];
          open_ops.delete(id);
          responses_checked++;
          op = ops[seq];
          l = line_get(line_of(op.addr));
          op.done = 1'b1;
          op.status = fab_rsp_flit_o.status;
          op.old = fab_rsp_flit_o.data;
          op.rsp_epoch = l.epoch;
          ops[seq] = op;

          if (op.int_op) begin
            if (!status_ok(op)) begin
              complain($sformatf(
                       "%0h/%0h opcode %0d answered status %0d data 0x%016h",
                       id[15:8],
                       id[7:0],
                       op.opcode,
                       op.status,
                       op.old
                       ));
              status_wrong_q <= 1'b1;
            end
          end

          // A write answered in the hold it arrived in makes the line dirty.
          if (op.writer && op.status == 4'(ST_OK) && l.state == HOME_HELD &&
              op.arrive_epoch == l.epoch) begin
            l.dirty_seen = 1'b1;
            lines[line_of(op.addr)] = l;
          end

          if (op.pred >= 0 && ops.exists(op.pred) && ops[op.pred].done) begin
            if (!pair_ok(op.pred, seq)) order_wrong_q <= 1'b1;
            ops[op.pred].succ = -1;
            retire(op.pred);
            ops[seq].pred = -1;
          end
          if (op.succ >= 0 && ops.exists(op.succ) && ops[op.succ].done) begin
            if (!pair_ok(seq, op.succ)) order_wrong_q <= 1'b1;
            ops[op.succ].pred = -1;
            ops[seq].succ = -1;
            retire(op.succ);
          end
          retire(seq);
        end
      end

      // Oldest request still waiting
      while (age_q.size() > 0 && !(ops.exists(
          age_q[0]
      ) && !ops[age_q[0]].done)) begin
        void'(age_q.pop_front());
      end
      if (age_q.size() > 0 && cycle - ops[age_q[0]].arrive_cycle > 64'(AGE_LIMIT)) begin
        complain($sformatf(
                 "request %0h/%0h has waited %0d cycles",
                 ops[age_q[0]].id[15:8],
                 ops[age_q[0]].id[7:0],
                 AGE_LIMIT
                 ));
        rsp_late_q <= 1'b1;
        void'(age_q.pop_front());
      end

      // REQUESTS
      // A flit sent without a credit is not accepted and is not tracked.
      if (fab_req_valid_i && fab_credits > 0) begin
        fab_credits--;
        if (fab_req_flit_i.opcode != OP_CREDIT_RETURN) begin
          op_t        op;
          req_id_t    id;
          line_t      l;
          longint     seq;
          bit         same;
          longint     pred;
          lane_addr_t lane;

          id = {fab_req_flit_i.src, fab_req_flit_i.txn};
          if (open_ops.exists(id)) begin
            complain($sformatf("request id %0h/%0h reused while outstanding", id[15:8], id[7:0]));
            id_reused_q <= 1'b1;
          end
          l = line_get(line_of(fab_req_flit_i.addr));
          seq = next_seq++;
          op = '{
              id: id,
              opcode: fab_req_flit_i.opcode,
              size: fab_req_flit_i.size,
              addr: fab_req_flit_i.addr,
              data: fab_req_flit_i.data,
              compare: fab_req_flit_i.compare,
              int_op: 1'b0,
              writer: 1'b0,
              arrive_epoch: l.epoch,
              pred: -1,
              succ: -1,
              lane_refs: 0,
              done: 1'b0,
              status: '0,
              old: '0,
              rsp_epoch: 0,
              arrive_cycle: cycle
          };
          op.int_op = (fab_req_flit_i.opcode <= OP_UMAX) &&
              (fab_req_flit_i.size inside {SIZE_4B, SIZE_8B}) &&
              aligned(fab_req_flit_i.size, fab_req_flit_i.addr);
          op.writer = op.int_op || (FP_EN && fab_req_flit_i.opcode == OP_FADD &&
                                    (fab_req_flit_i.size inside {SIZE_2B, SIZE_4B}) &&
                                    aligned(fab_req_flit_i.size, fab_req_flit_i.addr));

          // A is the last op on every lane of B, with the same address and size.
          if (op.writer) begin
            lane = first_lane(op.size, op.addr);
            pred = last_op.exists(lane) ? last_op[lane] : -1;
            same = pred >= 0 && ops.exists(pred) && ops[pred].int_op && op.int_op &&
                ops[pred].addr == op.addr && ops[pred].size == op.size;
            for (int k = 0; k < int'(lane_count(op.size)); k++) begin
              lane_addr_t key;
              key = lane + lane_addr_t'(k);
              same &= last_op.exists(key) && last_op[key] == pred;
              if (last_op.exists(key) && ops.exists(last_op[key])) begin
                ops[last_op[key]].lane_refs--;
                retire(last_op[key]);
              end
              last_op[key] = seq;
              op.lane_refs++;
              l.touched[line_lane(key)] = 1'b1;
            end
            if (same && ops.exists(pred)) begin
              op.pred = pred;
              ops[pred].succ = seq;
            end
            lines[line_of(op.addr)] = l;
          end

          ops[seq] = op;
          open_ops[id] = seq;
          if (!(fab_req_flit_i.opcode inside {OP_WAIT_ADDR, OP_WAIT_BARRIER})) begin
            age_q.push_back(seq);
          end
        end
      end
      if (fab_req_credit_o) fab_credits++;

      // HOME TO US
      // Beats without a credit, or naming no outstanding id, are dropped by
      // the unit and leave no state.
      if (home_gnt_valid_i && gnt_credits > 0) begin
        int unsigned id;
        gnt_credits--;
        id = int'(home_gnt_flit_i.id);
        if (id < FETCH_SLOTS && fetch_pending[id]) begin
          line_t l;
          fetch_pending[id] = 1'b0;
          l = line_get(fetch_line[id]);
          l.state = home_gnt_flit_i.error ? HOME_FREE : HOME_HELD;
          l.grant_data = home_gnt_flit_i.data;
          l.dirty_seen = 1'b0;
          l.touched = '0;
          // Ops that wait for the fill may write in this hold.
          foreach (open_ops[key]) begin
            op_t op;
            op = ops[open_ops[key]];
            if (op.writer && line_of(op.addr) == fetch_line[id]) begin
              for (int k = 0; k < int'(lane_count(op.size)); k++) begin
                l.touched[line_lane(first_lane(op.size, op.addr)+lane_addr_t'(k))] = 1'b1;
              end
            end
          end
          lines[fetch_line[id]] = l;
        end
      end
      if (home_rsp_valid_i && hrsp_credits > 0) begin
        int unsigned id;
        hrsp_credits--;
        id = int'(home_rsp_flit_i.id);
        if (home_rsp_flit_i.kind == HRSP_RETRY) begin
          if (id < FETCH_SLOTS && fetch_pending[id]) begin
            fetch_pending[id] = 1'b0;
            fetch_retried[id] = 1'b1;
          end
        end else if (id < WB_IDS && wb_pending[id]) begin
          line_t l;
          wb_pending[id] = 1'b0;
          l = line_get(wb_line[id]);
          l.state = HOME_FREE;
          lines[wb_line[id]] = l;
        end
      end
      if (home_snp_valid_i && snp_credits > 0) begin
        line_t l;
        snp_credits--;
        l = line_get(home_snp_flit_i.line_addr);
        if (l.snoops == 0) begin
          l.snoop_cycle   = cycle;
          l.snoop_starved = 0;
        end
        l.snoops++;
        lines[home_snp_flit_i.line_addr] = l;
      end
      if (home_gnt_credit_o) gnt_credits++;
      if (home_rsp_credit_o) hrsp_credits++;
      if (home_snp_credit_o) snp_credits++;

      // US TO HOME
      if (home_req_valid_o) begin
        int unsigned id;
        line_addr_t  line;
        line_t       l;
        id   = int'(home_req_flit_o.id);
        line = home_req_flit_o.line_addr;
        l    = line_get(line);
        if (id >= FETCH_SLOTS || fetch_pending[id] ||
            (fetch_retried[id] ? fetch_line[id] != line : l.state != HOME_FREE)) begin
          complain($sformatf("ReadUnique id %0d for line 0x%011h, which is not free", id, line));
          fetch_wrong_q <= 1'b1;
        end
        if (id < 32) begin
          fetch_pending[id] = 1'b1;
          fetch_retried[id] = 1'b0;
          fetch_line[id] = line;
        end
        l.state = HOME_FETCH;
        l.stale_ok = 1'b0;
        lines[line] = l;
      end

      if (home_wb_valid_o) begin
        int unsigned id;
        line_addr_t  line;
        line_t       l;
        bit          dirty;
        id    = int'(home_wb_flit_o.id);
        line  = home_wb_flit_o.line_addr;
        l     = line_get(line);
        dirty = home_wb_flit_o.kind == WB_WRITEBACK;
        if (id >= WB_IDS || wb_pending[id] ||
            !(l.state == HOME_HELD || (l.stale_ok && (l.stale_dirty || !dirty)))) begin
          complain($sformatf(
                   "%s id %0d for line 0x%011h, which we do not hold",
                   dirty ? "WriteBack" : "Evict",
                   id,
                   line
                   ));
          give_back_wrong_q <= 1'b1;
        end
        if (l.state == HOME_HELD) begin
          give_backs_checked++;
          if (l.dirty_seen && !dirty) begin
            complain($sformatf("Evict of line 0x%011h after a write", line));
            data_wrong_q <= 1'b1;
          end
          if (dirty && !given_data_ok(line, home_wb_flit_o.data)) data_wrong_q <= 1'b1;
          hold_ends(line);
          l = line_get(line);
        end
        if (id < 64) begin
          wb_pending[id] = 1'b1;
          wb_line[id] = line;
        end
        l.state = HOME_GIVEN;
        l.stale_ok = 1'b0;
        l.given_dirty = dirty;
        lines[line] = l;
      end

      if (home_srsp_valid_o && home_srsp_flit_o.kind != SRSP_GRANT_ACK) begin
        line_addr_t line;
        line_t      l;
        bit         dirty;
        line  = home_srsp_flit_o.line_addr;
        l     = line_get(line);
        dirty = home_srsp_flit_o.kind == SRSP_SNP_RESP_DATA;
        if (l.snoops == 0 || home_srsp_flit_o.kind == 2'd3 ||
            (dirty && !(l.state == HOME_HELD || (l.state == HOME_GIVEN && l.given_dirty)))) begin
          complain($sformatf(
                   "snoop answer kind %0d for line 0x%011h in state %s",
                   home_srsp_flit_o.kind,
                   line,
                   l.state.name()
                   ));
          answer_wrong_q <= 1'b1;
        end
        if (l.snoops > 0) answers_checked++;
        if (l.state == HOME_HELD) begin
          give_backs_checked++;
          if (l.dirty_seen && !dirty) begin
            complain($sformatf("SnpResp for line 0x%011h after a write", line));
            data_wrong_q <= 1'b1;
          end
          if (dirty && !given_data_ok(line, home_srsp_flit_o.data)) data_wrong_q <= 1'b1;
          hold_ends(line);
          l = line_get(line);
          l.state = HOME_FREE;
          l.stale_ok = 1'b1;
          l.stale_dirty = dirty;
        end
        if (l.snoops > 0) begin
          l.snoops--;
          l.snoop_cycle   = cycle;
          l.snoop_starved = 0;
        end
        lines[line] = l;
      end

      // Snoop bound, less the cycles after the Snoop in which we held no SRSP credit
      foreach (lines[line]) begin
        if (lines[line].snoops > 0 && cycle > lines[line].snoop_cycle) begin
          longint unsigned elapsed;
          if (srsp_credits == 0) lines[line].snoop_starved++;
          elapsed = cycle - lines[line].snoop_cycle;
          if (elapsed - lines[line].snoop_starved >= 64'(SNOOP_BOUND)) begin
            complain($sformatf(
                     "snoop of line 0x%011h from cycle %0d unanswered after %0d cycles, %0d without an SRSP credit",
                     line,
                     lines[line].snoop_cycle,
                     elapsed,
                     lines[line].snoop_starved
                     ));
            snoop_late_q <= 1'b1;
            lines[line].snoop_cycle   = cycle;
            lines[line].snoop_starved = 0;
          end
        end
      end
      if (home_srsp_valid_o) srsp_credits--;
      if (home_srsp_credit_i && home_link_up_o) srsp_credits++;
    end
  end

  final begin
    $display(
        "INFO port properties: %0d responses, %0d same-address pairs, %0d give-backs, %0d snoop answers checked",
        responses_checked, pairs_checked, give_backs_checked, answers_checked);
  end

  // PROPERTY 1: EVERY REQUEST GETS EXACTLY ONE RESPONSE
  `AMU_ASSERT(RspHasRequest, !rsp_without_request_q)
  `AMU_ASSERT(RspWithinAgeLimit, !rsp_late_q)
  `AMU_ASSERT(ReqIdFree, !id_reused_q)
  `AMU_ASSERT(RspStatusMatchesOp, !status_wrong_q)

  // PROPERTY 2: PER-ADDRESS ORDER
  `AMU_ASSERT(OrderSameAddress, !order_wrong_q)

  // PROPERTY 3: LINES ARE MODIFIED ONLY WHILE HELD
  `AMU_ASSERT(FetchOnlyFreeLine, !fetch_wrong_q)
  `AMU_ASSERT(GiveBackOnlyHeldLine, !give_back_wrong_q)
  `AMU_ASSERT(SnoopAnswerMatchesLine, !answer_wrong_q)
  `AMU_ASSERT(GivenDataMatchesWrites, !data_wrong_q)

  // PROPERTY 4: SNOOP BOUND
  `AMU_ASSERT(SnoopAnsweredInTime, !snoop_late_q)

endmodule

bind amu_top amu_tb_props #(
    .FP_EN      (FP_EN),
    .WB_IDS     (WB_IDS),
    .FETCH_SLOTS(FETCH_SLOTS)
) u_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .fab_req_valid_i   (fab_req_valid_i),
    .fab_req_flit_i    (fab_req_flit_i),
    .fab_req_credit_o  (fab_req_credit_o),
    .fab_rsp_valid_o   (fab_rsp_valid_o),
    .fab_rsp_flit_o    (fab_rsp_flit_o),
    .home_req_valid_o  (home_req_valid_o),
    .home_req_flit_o   (home_req_flit_o),
    .home_wb_valid_o   (home_wb_valid_o),
    .home_wb_flit_o    (home_wb_flit_o),
    .home_srsp_valid_o (home_srsp_valid_o),
    .home_srsp_flit_o  (home_srsp_flit_o),
    .home_srsp_credit_i(home_srsp_credit_i),
    .home_gnt_valid_i  (home_gnt_valid_i),
    .home_gnt_flit_i   (home_gnt_flit_i),
    .home_gnt_credit_o (home_gnt_credit_o),
    .home_rsp_valid_i  (home_rsp_valid_i),
    .home_rsp_flit_i   (home_rsp_flit_i),
    .home_rsp_credit_o (home_rsp_credit_o),
    .home_snp_valid_i  (home_snp_valid_i),
    .home_snp_flit_i   (home_snp_flit_i),
    .home_snp_credit_o (home_snp_credit_o),
    .home_link_up_o    (home_link_up_o)
);
