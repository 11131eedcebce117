// REFERENCE MODEL
class hn_line_ref;
  line_addr_t  line;
  line_data_t  value;
  node_vec_t   named = '0;        // nodes a precise field may hold
  node_vec_t   recent = '0;       // removed while a request of the line was in flight
  node_vec_t   leaving = '0;      // WriteBack or Evict sent and not yet answered
  node_vec_t   maybe_owner = '0;  // may be recorded as the Unique owner
  bit          coarse = 1'b0;       // the field may have turned coarse
  group_vec_t  groups = '0;
  int unsigned reqs;         // REQ flits of the line not yet answered
  int unsigned read_errors;  // memory read errors injected and not yet seen in a Grant
  node_vec_t   cache_shared = '0;
  node_vec_t   cache_unique = '0;
  bit          wu_pending;
  bit          wu_applied;
  byte_mask_t  wu_mask;
  line_data_t  wu_data;
endclass

class hn_ref;
  hn_line_ref lines[line_addr_t];
  node_vec_t  node_mask = '1;
  hn_mem      mem;

  function new(hn_mem mem);
    this.mem = mem;
  endfunction

  function hn_line_ref get(line_addr_t line);
    if (!lines.exists(line)) begin
      hn_line_ref rec = new();
      rec.line = line;
      rec.value = mem.read(line);
      lines[line] = rec;
    end
    return lines[line];
  endfunction

  function void removed(hn_line_ref rec, node_t node);
    if (rec.named[node] && rec.reqs > 0) rec.recent[node] = 1'b1;
    rec.named[node] = 1'b0;
  endfunction

  // REQUESTS
  function void on_req_queued(line_addr_t line);
    hn_line_ref rec = get(line);
    rec.reqs++;
  endfunction

  function void on_req_done(line_addr_t line);
    hn_line_ref rec = get(line);
    rec.reqs--;
    if (rec.reqs == 0) rec.recent = '0;
  endfunction

  function void check_grant(int unsigned cycle, node_t node, logic [1:0] opcode, line_addr_t line,
                            hn_gnt_flit_t flit);
    hn_line_ref rec = get(line);
    string where = $sformatf("Grant to node %0d id %0d (%s line %0h) in cycle %0d", node, flit.id,
                             req_name(opcode), line, cycle);
    bit expect_error;

    // errors
    expect_error = opcode == 2'd3 || (opcode != 2'(REQ_READ_ONCE) && !node_mask[node]);
    if (flit.error) begin
      if (flit.state != GNT_INVALID) tb_fail({where, ": Grant with error in a state other than Invalid"});
      if (!expect_error) begin
        node_vec_t possible = rec.named | rec.recent | rec.leaving | node_bit(node);
        if (rec.read_errors == 0) tb_fail({where, ": Grant with error and no error to report"});
        rec.read_errors--;
        // The lookup may have turned the field coarse before the read failed, and
        // removing the requester leaves a coarse field as it is.
        if (opcode == 2'(REQ_READ_SHARED) && count_nodes(possible) > PRECISE_PTRS) rec.coarse = 1'b1;
        if (rec.coarse) rec.groups |= groups_of(possible);
      end
      removed(rec, node);
      rec.maybe_owner[node] = 1'b0;
      return;
    end
    if (expect_error) tb_fail({where, ": Grant without error for a request that must fail"});

    // state
    case (opcode)
      2'(REQ_READ_ONCE):
      if (flit.state != GNT_INVALID) tb_fail({where, $sformatf(": state %0d, expected Invalid", flit.state)});
      2'(REQ_READ_UNIQUE):
      if (flit.state != GNT_UNIQUE) tb_fail({where, $sformatf(": state %0d, expected Unique", flit.state)});
      default: begin
        node_vec_t others = rec.named & ~node_bit(node) & ~rec.leaving;
        if (flit.state == GNT_UNIQUE && others != '0)
          tb_fail({where, ": Unique while the filter names ", nodes_text(others)});
        // a field left Shared with the requester alone still grants Shared
        if (flit.state == GNT_SHARED && (rec.named | rec.recent | rec.leaving) == '0 && !rec.coarse)
          tb_fail({where, ": Shared although no node can be a holder"});
        if (flit.state == GNT_INVALID) tb_fail({where, ": state Invalid for a ReadShared"});
      end
    endcase

    // data
    if (flit.data != rec.value) begin
      if (rec.wu_pending && !rec.wu_applied &&
          flit.data == merge_bytes(rec.value, rec.wu_mask, rec.wu_data)) begin
        rec.value = flit.data;
        rec.wu_applied = 1'b1;
      end else begin
        tb_fail({where, $sformatf(": data %0h, expected %0h", flit.data[127:0], rec.value[127:0]),
                 " (low 128 bits shown)"});
      end
    end

    // holders
    if (flit.state == GNT_UNIQUE) begin
      rec.named = node_bit(node);
      rec.maybe_owner = node_bit(node);
      rec.coarse = 1'b0;
      rec.groups = '0;
    end else if (flit.state == GNT_SHARED) begin
      node_vec_t possible = rec.named | rec.recent | rec.leaving | node_bit(node);
      rec.named[node] = 1'b1;
      if (count_nodes(possible) > PRECISE_PTRS) rec.coarse = 1'b1;
      if (rec.coarse) rec.groups |= groups_of(possible);
    end
  endfunction

  // SNOOPS
  function void check_snoop(int unsigned cycle, hn_snp_flit_t flit);
    hn_line_ref rec = get(flit.line_addr);
    string where = $sformatf("%s to node %0d line %0h in cycle %0d",
                             flit.kind == SNP_SHARED ? "SnpShared" : "SnpUnique", flit.node,
                             flit.line_addr, cycle);
    if (flit.kind == SNP_SHARED) begin
      if (!rec.maybe_owner[flit.node])
        tb_fail({where, ": the node cannot be the line's owner, may be owner ", nodes_text(rec.maybe_owner)});
    end else begin
      bit legal = rec.named[flit.node] || rec.recent[flit.node] || rec.leaving[flit.node];
      if (rec.coarse && rec.groups[flit.node/GROUP_NODES] && node_mask[flit.node]) legal = 1'b1;
      if (!legal)
        tb_fail({where, ": the filter cannot name the node, it may name ", nodes_text(rec.named | rec.recent),
                 rec.coarse ? " and groups of a coarse field" : ""});
    end
  endfunction

  function void on_snoop_answer(node_t node, hn_snp_kind_e kind, line_addr_t line);
    hn_line_ref rec = get(line);
    rec.maybe_owner[node] = 1'b0;
    if (kind == SNP_UNIQUE) removed(rec, node);
  endfunction

  // WB CHANNEL
  function void on_leave(node_t node, line_addr_t line);
    hn_line_ref rec = get(line);
    rec.leaving[node] = 1'b1;
  endfunction

  // A WriteBack leaves the field as it is once a snoop has taken the ownership away
  function void on_wb_ack(node_t node, line_addr_t line, logic [1:0] kind);
    hn_line_ref rec = get(line);
    if (kind == 2'(WB_EVICT) || (kind == 2'(WB_WRITE_BACK) && rec.maybe_owner[node])) removed(rec, node);
    rec.maybe_owner[node] = 1'b0;
    rec.leaving[node] = 1'b0;
    if (rec.reqs > 0) rec.recent[node] = 1'b1;
  endfunction

  function void on_wu_sent(line_addr_t line, byte_mask_t mask, line_data_t data);
    hn_line_ref rec = get(line);
    rec.wu_pending = 1'b1;
    rec.wu_applied = 1'b0;
    rec.wu_mask = mask;
    rec.wu_data = data;
  endfunction

  function void on_wu_comp(line_addr_t line);
    hn_line_ref rec = get(line);
    if (!rec.wu_applied) rec.value = merge_bytes(rec.value, rec.wu_mask, rec.wu_data);
    rec.wu_pending = 1'b0;
    rec.wu_applied = 1'b0;
    if (rec.reqs == 0) begin
      rec.named = '0;
      rec.maybe_owner = '0;
      rec.coarse = 1'b0;
      rec.groups = '0;
    end
  endfunction

  // CACHES OF THE REQUESTER MODELS
  function void cache_set(int unsigned cycle, node_t node, line_addr_t line, hn_gnt_state_e state);
    hn_line_ref rec = get(line);
    rec.cache_shared[node] = state == GNT_SHARED;
    rec.cache_unique[node] = state == GNT_UNIQUE;
    if (count_nodes(rec.cache_unique) > 1)
      tb_fail($sformatf("line %0h has two Unique holders %s in cycle %0d", line,
                        nodes_text(rec.cache_unique), cycle));
    if (rec.cache_unique != '0 && rec.cache_shared != '0)
      tb_fail($sformatf("line %0h is Unique at %s and Shared at %s in cycle %0d", line,
                        nodes_text(rec.cache_unique), nodes_text(rec.cache_shared), cycle));
  endfunction

  function void owner_write(node_t node, line_addr_t line, line_data_t value);
    hn_line_ref rec = get(line);
    if (!rec.cache_unique[node]) tb_fail($sformatf("node %0d writes line %0h it does not own", node, line));
    rec.value = value;
  endfunction

  // A reset of the home node and every requester leaves what memory holds
  function void reset();
    foreach (lines[line]) begin
      hn_line_ref rec = lines[line];
      rec.value = mem.read(line);
      rec.named = '0;
      rec.recent = '0;
      rec.leaving = '0;
      rec.maybe_owner = '0;
      rec.coarse = 1'b0;
      rec.groups = '0;
      rec.reqs = 0;
      rec.read_errors = 0;
      rec.cache_shared = '0;
      rec.cache_unique = '0;
      rec.wu_pending = 1'b0;
    end
  endfunction
endclass
