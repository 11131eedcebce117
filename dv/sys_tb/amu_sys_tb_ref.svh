// AMU ATOMIC AS SENT ON THE FABRIC
class sys_amu_op;
  int unsigned                   index;  // arrival order on its line
  amu_pkg::amu_req_flit_t        flit;
  line_addr_t                    line;
  int unsigned                   send_cycle;
  bit                            answered;
  amu_pkg::amu_status_e          status;
  logic                   [63:0] rsp_data;
  int unsigned                   rsp_cycle;

  function string describe();
    return $sformatf(
        "src %0d txn %0d %s size %0d addr %h data %h compare %h",
        flit.src,
        flit.txn,
        flit.opcode.name(),
        1 << flit.size,
        flit.addr,
        flit.data,
        flit.compare
    );
  endfunction

  // Performs the op on a line copy and says whether its response agrees.
  function bit perform(ref line_data_t value);
    int unsigned                 offset = int'(flit.addr[5:0]);
    bit                          wide = flit.size == amu_pkg::SIZE_8B;
    logic                 [63:0] old;
    logic                 [63:0] operand;
    logic                 [63:0] compare;
    logic                 [63:0] result;
    bit                          write;
    amu_pkg::amu_status_e        expected;
    old = wide ? value[offset*8+:64] : {32'b0, value[offset*8+:32]};
    operand = wide ? flit.data : {32'b0, flit.data[31:0]};
    compare = wide ? flit.compare : {32'b0, flit.compare[31:0]};
    expected = amu_pkg::ST_OK;
    write = 1'b1;
    case (flit.opcode)
      amu_pkg::OP_SWAP: result = operand;
      amu_pkg::OP_CAS: begin
        result = operand;
        if (old != compare) begin
          write = 1'b0;
          expected = amu_pkg::ST_CMP_FAIL;
        end
      end
      default: result = old + operand;
    endcase
    if (rsp_data !== old || status !== expected) return 1'b0;
    if (write && wide) value[offset*8+:64] = result;
    else if (write) value[offset*8+:32] = result[31:0];
    return 1'b1;
  endfunction
endclass

// AMU TENURE OF A LINE
// From the home node's Grant to the AMU until the AMU gives the line back.
class sys_epoch;
  line_data_t  grant_data;
  int unsigned grant_cycle;
  bit          closed;
  bit          dirty;
  line_data_t  end_data;
  int unsigned end_cycle;
  string       how;
endclass

class sys_wu;
  node_t      node;
  id_t        id;
  line_addr_t line;
  byte_mask_t mask;
  line_data_t data;
  bit         committed;
endclass

class sys_line;
  line_addr_t line;
  line_data_t value;
  int         owner      = -1;
  sys_amu_op  ops   [$];
  sys_epoch   epochs[$];
  sys_wu      wus   [$];
endclass

// REFERENCE MODEL OF LINE VALUES
// The value of a line changes only under its owner, so a Grant must carry the
// value left by the last owner, and a node may be granted only while no node
// owns the line.
class sys_ref;
  sys_line lines[line_addr_t];
  int unsigned grants;
  int unsigned amu_epochs;
  int unsigned wu_commits;

  function sys_line get(line_addr_t line);
    if (!lines.exists(line)) begin
      sys_line entry = new();
      entry.line  = line;
      entry.value = initial_line(line);
      lines[line] = entry;
    end
    return lines[line];
  endfunction

  function string owner_name(int owner);
    if (owner < 0) return "none";
    if (owner == int'(AMU_NODE)) return "the AMU";
    return $sformatf("core node %0d", owner);
  endfunction

  function void on_grant(int unsigned cycle, node_t node, line_addr_t line, hn_gnt_state_e state,
                         line_data_t data);
    sys_line entry = get(line);
    grants++;
    if (entry.owner >= 0)
      tb_fail($sformatf(
              "cycle %0d: Grant %s of line %h to node %0d while %s owns it",
              cycle,
              state.name(),
              line,
              node,
              owner_name(
                  entry.owner
              )
              ));
    if (data !== entry.value)
      tb_fail($sformatf(
              "cycle %0d: Grant %s of line %h to node %0d carries stale data, %s",
              cycle,
              state.name(),
              line,
              node,
              line_diff(
                  data, entry.value
              )
              ));
    if (node == AMU_NODE && state != GNT_UNIQUE)
      tb_fail($sformatf(
              "cycle %0d: the AMU's ReadUnique of line %h granted %s", cycle, line, state.name()));
    if (state == GNT_UNIQUE) entry.owner = int'(node);
    if (node == AMU_NODE) begin
      sys_epoch epoch = new();
      epoch.grant_data  = data;
      epoch.grant_cycle = cycle;
      entry.epochs.push_back(epoch);
      amu_epochs++;
    end
  endfunction

  function void on_core_write(int unsigned cycle, node_t node, line_addr_t line, line_data_t data);
    sys_line entry = get(line);
    if (entry.owner != int'(node))
      tb_fail($sformatf(
              "cycle %0d: core node %0d writes line %h owned by %s",
              cycle,
              node,
              line,
              owner_name(
                  entry.owner
              )
              ));
    entry.value = data;
  endfunction

  function void check_read(int unsigned cycle, node_t node, line_addr_t line, line_data_t data,
                           string how);
    sys_line entry = get(line);
    if (data !== entry.value)
      tb_fail($sformatf(
              "cycle %0d: core node %0d reads line %h (%s), %s",
              cycle,
              node,
              line,
              how,
              line_diff(
                  data, entry.value
              )
              ));
  endfunction

  // The owner gives the line up, with its data or clean. Returns 0 when the
  // node is not the owner, which the caller judges.
  function bit on_give_back(int unsigned cycle, node_t node, line_addr_t line, bit with_data,
                            line_data_t data, string how);
    sys_line entry = get(line);
    if (entry.owner != int'(node)) return 1'b0;
    entry.owner = -1;
    if (node == AMU_NODE) begin
      sys_epoch epoch = entry.epochs[$];
      epoch.closed = 1'b1;
      epoch.dirty = with_data;
      epoch.end_data = data;
      epoch.end_cycle = cycle;
      epoch.how = how;
    end else if (with_data && data !== entry.value) begin
      tb_fail($sformatf(
              "cycle %0d: core node %0d gives back line %h with data other than its own",
              cycle,
              node,
              line
              ));
    end
    if (with_data) entry.value = data;
    return 1'b1;
  endfunction

  function void wu_send(sys_wu wu);
    sys_line entry = get(wu.line);
    entry.wus.push_back(wu);
  endfunction

  // A WriteUnique takes effect with its memory write: its own bytes as a
  // masked write, or merged over the holder's data as a whole line.
  function void on_mwr(int unsigned cycle, line_addr_t line, byte_mask_t mask, line_data_t data);
    sys_line entry;
    if (!lines.exists(line)) return;
    entry = lines[line];
    foreach (entry.wus[i]) begin
      sys_wu wu = entry.wus[i];
      bit own_bytes = masked_equal(data, wu.data, wu.mask);
      bit merged = mask == '1 && own_bytes && masked_equal(data, entry.value, ~wu.mask);
      if (wu.committed) continue;
      if (!((mask == wu.mask && own_bytes) || merged)) continue;
      if (entry.owner >= 0)
        tb_fail($sformatf(
                "cycle %0d: WriteUnique of line %h from node %0d written while %s owns it",
                cycle,
                line,
                wu.node,
                owner_name(
                    entry.owner
                )
                ));
      entry.value  = merge_bytes(entry.value, wu.mask, wu.data);
      wu.committed = 1'b1;
      wu_commits++;
      tb_trace(cycle, $sformatf("WriteUnique of line %h from node %0d takes effect", line, wu.node
               ));
      return;
    end
  endfunction

  function void on_comp(int unsigned cycle, node_t node, id_t id);
    foreach (lines[line]) begin
      sys_line entry = lines[line];
      foreach (entry.wus[i]) begin
        if (entry.wus[i].node != node || entry.wus[i].id != id) continue;
        if (!entry.wus[i].committed)
          tb_fail($sformatf(
                  "cycle %0d: Comp of WriteUnique id %0d from node %0d to line %h before a memory write with its bytes",
                  cycle,
                  id,
                  node,
                  line
                  ));
        entry.wus.delete(i);
        return;
      end
    end
    tb_fail($sformatf(
            "cycle %0d: Comp for node %0d id %0d with no WriteUnique outstanding", cycle, node, id
            ));
  endfunction

  // The AMU's ops to a line, in arrival order, are split into runs, one for
  // each tenure. A run starts from the Grant's data, every op's old value is
  // the value left by the op before it in the run, and the run leaves the
  // data the AMU gave back, or the Grant's data when the line went back clean.
  // The check passes when some split of the ops does all of this.
  function string check_amu_line(sys_line entry);
    int unsigned n = entry.ops.size();
    int unsigned m = entry.epochs.size();
    bit reach[];
    int unsigned furthest = 0;
    string note = "";
    if (n == 0 && m == 0) return "";
    foreach (entry.ops[k])
    if (!entry.ops[k].answered)
      return $sformatf("op %0d (%s) never answered", k, entry.ops[k].describe());
    reach = new[(m + 1) * (n + 1)];
    reach[0] = 1'b1;
    for (int e = 0; e < int'(m); e++) begin
      sys_epoch epoch = entry.epochs[e];
      if (!epoch.closed)
        return $sformatf("the AMU still holds the tenure granted in cycle %0d", epoch.grant_cycle);
      for (int s = 0; s <= int'(n); s++) begin
        line_data_t value;
        int f;
        if (!reach[e*(n+1)+s]) continue;
        value = epoch.grant_data;
        f = s;
        forever begin
          if (epoch.dirty ? value == epoch.end_data : value == epoch.grant_data)
            reach[(e+1)*(n+1)+f] = 1'b1;
          if (f == int'(n)) break;
          begin
            line_data_t prior = value;
            if (!entry.ops[f].perform(value)) begin
              if (f >= int'(furthest)) begin
                int unsigned offset = int'(entry.ops[f].flit.addr[5:0]);
                furthest = f;
                note = $sformatf(
                    "op %0d (%s, sent in cycle %0d) answered %s %h in cycle %0d, tenure %0d (granted in cycle %0d, %s in cycle %0d) had %h in its word",
                    f,
                    entry.ops[f].describe(),
                    entry.ops[f].send_cycle,
                    entry.ops[f].status.name(),
                    entry.ops[f].rsp_data,
                    entry.ops[f].rsp_cycle,
                    e,
                    epoch.grant_cycle,
                    epoch.how,
                    epoch.end_cycle,
                    prior[(offset/8)*64+:64]
                );
              end
              break;
            end
          end
          f++;
        end
      end
    end
    if (reach[m*(n+1)+n]) return "";
    if (note == "") note = "the data given back matches no run of the ops";
    return $sformatf("%0d ops in %0d tenures, no consistent order: %s", n, m, note);
  endfunction
endclass
