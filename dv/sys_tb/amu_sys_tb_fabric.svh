// FABRIC MODEL ON THE AMU REQUEST PORT
class sys_fabric;
  sys_ref ref_model;
  sys_amu_op queue[$];
  sys_amu_op outstanding[bit [15:0]];
  logic [63:0] last_known[amu_pkg::addr_t];
  bit [7:0] next_txn[4];
  bit link_seen;
  int unsigned credits;
  int unsigned send_percent = 100;
  bit return_credits;  // drain: give every request credit back

  int unsigned rsp_owed;
  int unsigned rsp_lent;

  int unsigned sent;
  int unsigned answered;
  int unsigned cmp_fails;
  int unsigned credit_returns;
  int unsigned rsp_cycles[$];

  logic req_valid;
  amu_pkg::amu_req_flit_t req_flit;
  logic rsp_credit;

  function new(sys_ref ref_model);
    this.ref_model = ref_model;
    req_valid = 1'b0;
    req_flit = '0;
    rsp_credit = 1'b0;
  endfunction

  function sys_amu_op make_op(line_addr_t line);
    sys_amu_op op = new();
    int unsigned pick = urange(0, 99);
    bit wide = chance(70);
    amu_pkg::addr_t addr;
    addr = {line, 3'(urange(0, 7)), wide ? 1'b0 : 1'(urange(0, 1)), 2'b00};
    op.line = line;
    op.flit.src = 8'(urange(1, 4));
    op.flit.size = wide ? amu_pkg::SIZE_8B : amu_pkg::SIZE_4B;
    op.flit.addr = addr;
    op.flit.data = chance(50) ? 64'(urange(1, 1000)) : random64();
    op.flit.compare = random64();
    if (pick < 40) op.flit.opcode = amu_pkg::OP_ADD;
    else if (pick < 70) op.flit.opcode = amu_pkg::OP_SWAP;
    else begin
      op.flit.opcode = amu_pkg::OP_CAS;
      if (last_known.exists(addr) && chance(70)) op.flit.compare = last_known[addr];
    end
    return op;
  endfunction

  function void push(sys_amu_op op);
    queue.push_back(op);
  endfunction

  function bit idle();
    return queue.size() == 0 && outstanding.size() == 0;
  endfunction

  function void drive(int unsigned cycle);
    req_valid  = 1'b0;
    rsp_credit = 1'b0;
    if (!link_seen) return;
    if (rsp_owed > 0) begin
      rsp_owed--;
      rsp_credit = 1'b1;
    end
    if (credits == 0) return;
    if (return_credits && queue.size() == 0) begin
      req_flit = '0;
      req_flit.opcode = amu_pkg::OP_CREDIT_RETURN;
      req_valid = 1'b1;
      credits--;
      credit_returns++;
      return;
    end
    if (queue.size() > 0 && chance(send_percent)) begin
      sys_amu_op op = queue[0];
      sys_line entry;
      int unsigned src = int'(op.flit.src) - 1;
      while (outstanding.exists({op.flit.src, next_txn[src]})) next_txn[src]++;
      op.flit.txn = next_txn[src]++;
      void'(queue.pop_front());
      credits--;
      req_valid = 1'b1;
      req_flit = op.flit;
      op.send_cycle = cycle;
      entry = ref_model.get(op.line);
      op.index = entry.ops.size();
      entry.ops.push_back(op);
      outstanding[{op.flit.src, op.flit.txn}] = op;
      sent++;
      tb_trace(cycle, $sformatf("fab op %s", op.describe()));
    end
  endfunction

  function void sample (int unsigned cycle, logic link_up, logic req_credit, logic rsp_valid,
                        amu_pkg::amu_rsp_flit_t rsp_flit);
    if (link_up && !link_seen) begin
      link_seen = 1'b1;
      rsp_owed  = FAB_RSP_ENTRIES;
    end
    if (req_credit) begin
      credits++;
      if (credits > amu_pkg::REQ_CREDITS)
        tb_fail($sformatf("cycle %0d: the fabric holds %0d request credits", cycle, credits));
    end
    if (rsp_valid) begin
      sys_amu_op op;
      bit [15:0] key = {rsp_flit.src, rsp_flit.txn};
      if (rsp_lent == 0) tb_fail($sformatf("cycle %0d: AMU response without a credit", cycle));
      rsp_lent--;
      rsp_owed++;
      if (!outstanding.exists(key))
        tb_fail($sformatf(
                "cycle %0d: AMU response for src %0d txn %0d with no request",
                cycle,
                rsp_flit.src,
                rsp_flit.txn
                ));
      op = outstanding[key];
      outstanding.delete(key);
      op.answered = 1'b1;
      op.status = rsp_flit.status;
      op.rsp_data = rsp_flit.data;
      op.rsp_cycle = cycle;
      answered++;
      rsp_cycles.push_back(cycle);
      if (rsp_flit.status == amu_pkg::ST_CMP_FAIL) cmp_fails++;
      if (!(rsp_flit.status == amu_pkg::ST_OK ||
            (rsp_flit.status == amu_pkg::ST_CMP_FAIL && op.flit.opcode == amu_pkg::OP_CAS)))
        tb_fail($sformatf(
                "cycle %0d: AMU answers %s to %s", cycle, rsp_flit.status.name(), op.describe()));
      case (op.flit.opcode)
        amu_pkg::OP_ADD: last_known[op.flit.addr] = rsp_flit.data + op.flit.data;
        amu_pkg::OP_SWAP: last_known[op.flit.addr] = op.flit.data;
        default:
        last_known[op.flit.addr] = rsp_flit.status == amu_pkg::ST_OK ? op.flit.data : rsp_flit.data;
      endcase
      if (op.flit.size == amu_pkg::SIZE_4B) last_known[op.flit.addr] &= 64'hFFFF_FFFF;
      tb_trace(cycle, $sformatf(
               "fab rsp %s: %s %h", op.describe(), rsp_flit.status.name(), rsp_flit.data));
    end
    if (rsp_credit) rsp_lent++;
  endfunction
endclass
