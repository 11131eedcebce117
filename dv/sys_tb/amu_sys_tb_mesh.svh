// MESH MODEL
// Source 0 is the AMU and source 1 + k is core k. Every hop is credited: the
// AMU's home channels and the cores' send queues into mesh buffers, the mesh
// buffers into the home node's front FIFOs, the home node's outbound flits
// into mesh buffers, and those into the AMU's receive entries.
typedef struct {
  hn_req_flit_t flit;
  int unsigned  ready;
} mesh_req_t;

typedef struct {
  hn_wb_flit_t flit;
  int unsigned ready;
} mesh_wb_t;

typedef struct {
  hn_srsp_flit_t flit;
  int unsigned   ready;
} mesh_srsp_t;

typedef struct {
  hn_snp_flit_t flit;
  int unsigned  ready;
} mesh_snp_t;

typedef struct {
  hn_gnt_flit_t flit;
  int unsigned  ready;
} mesh_gnt_t;

typedef struct {
  hn_rsp_flit_t flit;
  int unsigned  ready;
} mesh_rsp_t;

localparam int unsigned SOURCES = CORES + 1;

class sys_mesh;
  sys_ref ref_model;
  sys_core cores[CORES];

  // inbound buffers, by source
  mesh_req_t req_in[SOURCES][$];
  mesh_wb_t wb_in[SOURCES][$];
  mesh_srsp_t srsp_in[SOURCES][$];
  int unsigned req_rr;
  int unsigned wb_rr;
  int unsigned srsp_rr;

  // outbound buffers, by destination
  mesh_snp_t snp_out[SOURCES][$];
  mesh_gnt_t gnt_out[SOURCES][$];
  mesh_rsp_t rsp_out[SOURCES][$];

  // credits toward the home node, and lent to it
  bit hn_link;
  int unsigned hn_req_held;
  int unsigned hn_wb_held;
  int unsigned hn_srsp_held;
  int unsigned hn_snp_owed;
  int unsigned hn_gnt_owed;
  int unsigned hn_rsp_owed;
  int unsigned hn_snp_lent;
  int unsigned hn_gnt_lent;
  int unsigned hn_rsp_lent;

  // credits toward the AMU, and lent to it
  bit amu_link;
  int unsigned amu_gnt_held;
  int unsigned amu_rsp_held;
  int unsigned amu_snp_held;
  int unsigned amu_req_owed;
  int unsigned amu_wb_owed;
  int unsigned amu_srsp_owed;
  int unsigned amu_req_lent;
  int unsigned amu_wb_lent;
  int unsigned amu_srsp_lent;

  // AMU transactions seen at its home port
  bit amu_fetch_busy[amu_pkg::FETCH_SLOTS];
  line_addr_t amu_fetch_line[amu_pkg::FETCH_SLOTS];
  bit amu_wb_busy[64];
  line_addr_t amu_wb_line[64];
  bit amu_wb_dirty[64];
  line_data_t amu_wb_data[64];
  bit amu_released[line_addr_t];  // snoop answered from a held line, by its data
  bit amu_released_dirty[line_addr_t];
  line_data_t amu_released_data[line_addr_t];

  // the home node's rules toward requesters
  bit awaiting_ack[bit [49:0]];
  bit snooped[bit [49:0]];

  int unsigned amu_grants;
  int unsigned amu_retries;
  int unsigned amu_snoops;
  int unsigned amu_snoops_fetching;
  int unsigned amu_wb_snoop_data;  // AMU SnpRespData taken from a WriteBack in flight
  int unsigned amu_wb_after_snoop;  // AMU WriteBack or Evict after the snoop that took its line
  int unsigned amu_wb_answers[64];
  int unsigned amu_wb_data_again;  // a later snoop answered with the same WriteBack's data
  string amu_wb_data_again_first;
  int unsigned retries_seen;
  int unsigned snoops_seen;

  // home node inputs
  logic hn_req_valid;
  hn_req_flit_t hn_req_flit;
  logic hn_wb_valid;
  hn_wb_flit_t hn_wb_flit;
  logic hn_srsp_valid;
  hn_srsp_flit_t hn_srsp_flit;
  logic hn_snp_credit;
  logic hn_gnt_credit;
  logic hn_rsp_credit;

  // AMU inputs
  logic amu_gnt_valid;
  amu_pkg::amu_home_gnt_flit_t amu_gnt_flit;
  logic amu_rsp_valid;
  amu_pkg::amu_home_rsp_flit_t amu_rsp_flit;
  logic amu_snp_valid;
  amu_pkg::amu_home_snp_flit_t amu_snp_flit;
  logic amu_req_credit;
  logic amu_wb_credit;
  logic amu_srsp_credit;

  function new(sys_ref ref_model);
    this.ref_model = ref_model;
    clear_outputs();
  endfunction

  function void clear_outputs();
    hn_req_valid = 1'b0;
    hn_wb_valid = 1'b0;
    hn_srsp_valid = 1'b0;
    hn_snp_credit = 1'b0;
    hn_gnt_credit = 1'b0;
    hn_rsp_credit = 1'b0;
    amu_gnt_valid = 1'b0;
    amu_rsp_valid = 1'b0;
    amu_snp_valid = 1'b0;
    amu_req_credit = 1'b0;
    amu_wb_credit = 1'b0;
    amu_srsp_credit = 1'b0;
  endfunction

  function bit empty();
    for (int s = 0; s < SOURCES; s++)
    if (req_in[s].size() > 0 || wb_in[s].size() > 0 || srsp_in[s].size() > 0 ||
          snp_out[s].size() > 0 || gnt_out[s].size() > 0 || rsp_out[s].size() > 0)
      return 1'b0;
    return 1'b1;
  endfunction

  function int source_of(node_t node);
    if (node == AMU_NODE) return 0;
    for (int k = 0; k < CORES; k++) if (CORE_NODE[k] == node) return k + 1;
    return -1;
  endfunction

  function string node_name(node_t node);
    return node == AMU_NODE ? "the AMU" : $sformatf("core node %0d", node);
  endfunction

  // DRIVE
  function void drive(int unsigned cycle);
    clear_outputs();

    // credits handed out
    if (hn_link) begin
      if (hn_snp_owed > 0) begin
        hn_snp_owed--;
        hn_snp_credit = 1'b1;
      end
      if (hn_gnt_owed > 0) begin
        hn_gnt_owed--;
        hn_gnt_credit = 1'b1;
      end
      if (hn_rsp_owed > 0) begin
        hn_rsp_owed--;
        hn_rsp_credit = 1'b1;
      end
    end
    if (amu_link) begin
      if (amu_req_owed > 0) begin
        amu_req_owed--;
        amu_req_credit = 1'b1;
      end
      if (amu_wb_owed > 0) begin
        amu_wb_owed--;
        amu_wb_credit = 1'b1;
      end
      if (amu_srsp_owed > 0) begin
        amu_srsp_owed--;
        amu_srsp_credit = 1'b1;
      end
    end

    // cores into their mesh buffers
    for (int k = 0; k < CORES; k++) begin
      if (cores[k].req_q.size() > 0 && req_in[k+1].size() < CORE_HOP_CREDITS)
        req_in[k+1].push_back('{cores[k].req_q.pop_front(), cycle + MESH_DELAY});
      if (cores[k].wb_q.size() > 0 && wb_in[k+1].size() < CORE_HOP_CREDITS)
        wb_in[k+1].push_back('{cores[k].wb_q.pop_front(), cycle + MESH_DELAY});
      if (cores[k].srsp_q.size() > 0 && srsp_in[k+1].size() < CORE_HOP_CREDITS)
        srsp_in[k+1].push_back('{cores[k].srsp_q.pop_front(), cycle + MESH_DELAY});
    end

    drive_home(cycle);
    deliver(cycle);
  endfunction

  // One flit per inbound channel of the home node, round robin over sources
  function void drive_home(int unsigned cycle);
    if (hn_req_held > 0) begin
      for (int i = 0; i < SOURCES; i++) begin
        int s = (req_rr + i) % SOURCES;
        if (req_in[s].size() == 0 || req_in[s][0].ready > cycle) continue;
        hn_req_valid = 1'b1;
        hn_req_flit  = req_in[s].pop_front().flit;
        hn_req_held--;
        if (s == 0) amu_req_owed++;
        req_rr = s + 1;
        break;
      end
    end
    if (hn_wb_held > 0) begin
      for (int i = 0; i < SOURCES; i++) begin
        int s = (wb_rr + i) % SOURCES;
        if (wb_in[s].size() == 0 || wb_in[s][0].ready > cycle) continue;
        hn_wb_valid = 1'b1;
        hn_wb_flit  = wb_in[s].pop_front().flit;
        hn_wb_held--;
        if (s == 0) amu_wb_owed++;
        wb_rr = s + 1;
        break;
      end
    end
    if (hn_srsp_held > 0) begin
      for (int i = 0; i < SOURCES; i++) begin
        int s = (srsp_rr + i) % SOURCES;
        bit [49:0] key;
        if (srsp_in[s].size() == 0 || srsp_in[s][0].ready > cycle) continue;
        hn_srsp_valid = 1'b1;
        hn_srsp_flit  = srsp_in[s].pop_front().flit;
        hn_srsp_held--;
        if (s == 0) amu_srsp_owed++;
        srsp_rr = s + 1;
        key = node_line(hn_srsp_flit.node, hn_srsp_flit.line_addr);
        if (hn_srsp_flit.kind == SRSP_GRANT_ACK) begin
          if (!awaiting_ack.exists(key))
            tb_fail($sformatf(
                    "cycle %0d: GrantAck of %s for line %h with no Grant",
                    cycle,
                    node_name(
                        hn_srsp_flit.node
                    ),
                    hn_srsp_flit.line_addr
                    ));
          awaiting_ack.delete(key);
        end else begin
          if (!snooped.exists(key))
            tb_fail($sformatf(
                    "cycle %0d: snoop answer of %s for line %h with no snoop",
                    cycle,
                    node_name(
                        hn_srsp_flit.node
                    ),
                    hn_srsp_flit.line_addr
                    ));
          snooped.delete(key);
        end
        break;
      end
    end
  endfunction

  // One flit per outbound channel and destination
  function void deliver(int unsigned cycle);
    for (int s = 0; s < SOURCES; s++) begin
      if (snp_out[s].size() > 0 && snp_out[s][0].ready <= cycle && (s > 0 || amu_snp_held > 0)) begin
        hn_snp_flit_t flit = snp_out[s].pop_front().flit;
        hn_snp_owed++;
        if (s == 0) begin
          amu_snp_held--;
          amu_snp_valid = 1'b1;
          amu_snp_flit.line_addr = flit.line_addr;
        end else cores[s-1].receive_snp(cycle, flit);
      end
      if (gnt_out[s].size() > 0 && gnt_out[s][0].ready <= cycle && (s > 0 || amu_gnt_held > 0)) begin
        hn_gnt_flit_t flit = gnt_out[s].pop_front().flit;
        hn_gnt_owed++;
        if (s == 0) begin
          amu_gnt_held--;
          amu_gnt_valid = 1'b1;
          amu_gnt_flit.id = flit.id[4:0];
          amu_gnt_flit.error = flit.error;
          amu_gnt_flit.data = flit.data;
          amu_fetch_busy[flit.id[4:0]] = 1'b0;
        end else cores[s-1].receive_gnt(cycle, flit);
      end
      if (rsp_out[s].size() > 0 && rsp_out[s][0].ready <= cycle && (s > 0 || amu_rsp_held > 0)) begin
        hn_rsp_flit_t flit = rsp_out[s].pop_front().flit;
        hn_rsp_owed++;
        if (s == 0) begin
          amu_rsp_held--;
          amu_rsp_valid = 1'b1;
          amu_rsp_flit.kind = amu_pkg::amu_home_rsp_kind_e'(flit.kind[0]);
          amu_rsp_flit.id = flit.id[5:0];
          if (flit.kind == RSP_WB_ACK) amu_wb_busy[flit.id[5:0]] = 1'b0;
        end else cores[s-1].receive_rsp(cycle, flit);
      end
    end
  endfunction

  // SAMPLE THE AMU
  function void sample_amu(
      int unsigned cycle, logic link_up, logic req_valid, amu_pkg::amu_home_req_flit_t req,
      logic wb_valid, amu_pkg::amu_home_wb_flit_t wb, logic srsp_valid,
      amu_pkg::amu_home_srsp_flit_t srsp, logic gnt_credit, logic rsp_credit, logic snp_credit);
    if (link_up && !amu_link) begin
      amu_link = 1'b1;
      amu_req_owed = AMU_HOP_CREDITS;
      amu_wb_owed = AMU_HOP_CREDITS;
      amu_srsp_owed = AMU_HOP_CREDITS;
    end
    if (gnt_credit) amu_gnt_held++;
    if (rsp_credit) amu_rsp_held++;
    if (snp_credit) amu_snp_held++;

    if (req_valid) begin
      hn_req_flit_t flit;
      if (amu_req_lent == 0) tb_fail($sformatf("cycle %0d: AMU REQ without a credit", cycle));
      amu_req_lent--;
      if (amu_fetch_busy[req.id] && amu_fetch_line[req.id] != req.line_addr)
        tb_fail($sformatf(
                "cycle %0d: AMU reuses fetch id %0d for line %h", cycle, req.id, req.line_addr));
      amu_fetch_busy[req.id] = 1'b1;
      amu_fetch_line[req.id] = req.line_addr;
      flit.node = AMU_NODE;
      flit.opcode = REQ_READ_UNIQUE;
      flit.id = {3'b0, req.id};
      flit.line_addr = req.line_addr;
      req_in[0].push_back('{flit, cycle + MESH_DELAY});
      tb_trace(cycle, $sformatf("AMU ReadUnique line %h id %0d", req.line_addr, req.id));
    end

    if (wb_valid) begin
      hn_wb_flit_t flit;
      bit dirty = wb.kind == amu_pkg::WB_WRITEBACK;
      bit amu_wb_given = 1'b0;
      if (amu_wb_lent == 0) tb_fail($sformatf("cycle %0d: AMU WB without a credit", cycle));
      amu_wb_lent--;
      if (amu_wb_busy[wb.id])
        tb_fail($sformatf("cycle %0d: AMU reuses writeback id %0d", cycle, wb.id));
      // A line picked for eviction counts as given back, so its snoop may be
      // answered before the WriteBack or Evict is valid on the port.
      if (!ref_model.on_give_back(
              cycle, AMU_NODE, wb.line_addr, dirty, wb.data, wb.kind.name()
          )) begin
        if (!amu_released.exists(wb.line_addr))
          tb_fail($sformatf(
                  "cycle %0d: AMU %s of line %h, which it does not hold",
                  cycle,
                  wb.kind.name(),
                  wb.line_addr
                  ));
        if (dirty && !(amu_released_dirty[wb.line_addr] && amu_released_data[wb.line_addr] === wb.data))
          tb_fail($sformatf(
                  "cycle %0d: AMU WriteBack of line %h differs from its earlier snoop answer",
                  cycle,
                  wb.line_addr
                  ));
        if (!dirty && amu_released_dirty[wb.line_addr])
          tb_fail($sformatf(
                  "cycle %0d: AMU Evict of line %h after answering its snoop with data",
                  cycle,
                  wb.line_addr
                  ));
        amu_wb_after_snoop++;
        amu_wb_given = dirty;
      end
      amu_released.delete(wb.line_addr);
      amu_wb_busy[wb.id] = 1'b1;
      amu_wb_answers[wb.id] = amu_wb_given ? 1 : 0;
      amu_wb_line[wb.id] = wb.line_addr;
      amu_wb_dirty[wb.id] = dirty;
      amu_wb_data[wb.id] = wb.data;
      flit.node = AMU_NODE;
      flit.kind = {1'b0, wb.kind};
      flit.id = {2'b0, wb.id};
      flit.line_addr = wb.line_addr;
      flit.mask = '0;
      flit.data = wb.data;
      wb_in[0].push_back('{flit, cycle + MESH_DELAY});
      tb_trace(cycle, $sformatf("AMU %s line %h id %0d", wb.kind.name(), wb.line_addr, wb.id));
    end

    if (srsp_valid) begin
      hn_srsp_flit_t flit;
      if (amu_srsp_lent == 0) tb_fail($sformatf("cycle %0d: AMU SRSP without a credit", cycle));
      amu_srsp_lent--;
      if (srsp.kind != amu_pkg::SRSP_GRANT_ACK) begin
        bit with_data = srsp.kind == amu_pkg::SRSP_SNP_RESP_DATA;
        string how = with_data ? "SnpRespData" : "SnpResp";
        if (ref_model.on_give_back(
                cycle, AMU_NODE, srsp.line_addr, with_data, srsp.data, how
            )) begin
          amu_released[srsp.line_addr] = 1'b1;
          amu_released_dirty[srsp.line_addr] = with_data;
          amu_released_data[srsp.line_addr] = srsp.data;
        end else if (with_data) begin
          bit found = 1'b0;
          foreach (amu_wb_busy[id])
          if (amu_wb_busy[id] && amu_wb_dirty[id] && amu_wb_line[id] == srsp.line_addr) begin
            found = 1'b1;
            amu_wb_snoop_data++;
            if (amu_wb_answers[id]++ > 0) begin
              if (amu_wb_data_again++ == 0)
                amu_wb_data_again_first = $sformatf("line %h in cycle %0d", srsp.line_addr, cycle);
              tb_trace(cycle, $sformatf(
                       "AMU answers with its WriteBack's data again, line %h", srsp.line_addr));
            end
            if (srsp.data !== amu_wb_data[id])
              tb_fail($sformatf(
                      "cycle %0d: AMU SnpRespData of line %h differs from its WriteBack",
                      cycle,
                      srsp.line_addr
                      ));
          end
          if (!found)
            tb_fail($sformatf(
                    "cycle %0d: AMU SnpRespData of line %h, which it neither holds nor writes back",
                    cycle,
                    srsp.line_addr
                    ));
        end
      end
      flit.node = AMU_NODE;
      flit.kind = srsp.kind;
      flit.state = SNP_LEFT_INVALID;
      flit.id = {3'b0, srsp.id};
      flit.line_addr = srsp.line_addr;
      flit.data = srsp.data;
      srsp_in[0].push_back('{flit, cycle + MESH_DELAY});
      tb_trace(cycle, $sformatf(
               "AMU %s line %h", amu_pkg::amu_srsp_kind_e'(srsp.kind), srsp.line_addr));
    end

    // credits given now count from the next cycle
    if (amu_req_credit) amu_req_lent++;
    if (amu_wb_credit) amu_wb_lent++;
    if (amu_srsp_credit) amu_srsp_lent++;
  endfunction

  // SAMPLE THE HOME NODE
  function void sample_home(int unsigned cycle, logic link_up, logic req_credit, logic wb_credit,
                            logic srsp_credit, logic snp_valid, hn_snp_flit_t snp, logic gnt_valid,
                            hn_gnt_flit_t gnt, logic rsp_valid, hn_rsp_flit_t rsp);
    if (link_up && !hn_link) begin
      hn_link = 1'b1;
      hn_snp_owed = MESH_ENTRIES;
      hn_gnt_owed = MESH_ENTRIES;
      hn_rsp_owed = MESH_ENTRIES;
    end
    if (req_credit) hn_req_held++;
    if (wb_credit) hn_wb_held++;
    if (srsp_credit) hn_srsp_held++;
    if (hn_req_held > REQ_CREDITS || hn_wb_held > WB_CREDITS || hn_srsp_held > SRSP_CREDITS)
      tb_fail($sformatf("cycle %0d: the home node hands out more inbound credits than it has", cycle
              ));

    if (snp_valid) begin
      int s = source_of(snp.node);
      bit [49:0] key = node_line(snp.node, snp.line_addr);
      if (hn_snp_lent == 0) tb_fail($sformatf("cycle %0d: SNP without a credit", cycle));
      hn_snp_lent--;
      if (s < 0)
        tb_fail($sformatf("cycle %0d: snoop to node %0d, which is not on the mesh", cycle, snp.node
                ));
      if (awaiting_ack.exists(key))
        tb_fail($sformatf(
                "cycle %0d: snoop of line %h to %s before its GrantAck",
                cycle,
                snp.line_addr,
                node_name(
                    snp.node
                )
                ));
      if (snooped.exists(key))
        tb_fail($sformatf(
                "cycle %0d: second snoop of line %h to %s while one is unanswered",
                cycle,
                snp.line_addr,
                node_name(
                    snp.node
                )
                ));
      snooped[key] = 1'b1;
      snoops_seen++;
      if (s == 0) begin
        amu_snoops++;
        foreach (amu_fetch_busy[id])
        if (amu_fetch_busy[id] && amu_fetch_line[id] == snp.line_addr) amu_snoops_fetching++;
      end
      snp_out[s].push_back('{snp, cycle + MESH_DELAY});
      tb_trace(cycle, $sformatf(
               "SNP %s line %h to %s", snp.kind.name(), snp.line_addr, node_name(snp.node)));
    end

    if (gnt_valid) begin
      int s = source_of(gnt.node);
      line_addr_t line;
      if (hn_gnt_lent == 0) tb_fail($sformatf("cycle %0d: GNT without a credit", cycle));
      hn_gnt_lent--;
      if (s < 0)
        tb_fail($sformatf("cycle %0d: Grant to node %0d, which is not on the mesh", cycle, gnt.node
                ));
      if (gnt.error)
        tb_fail($sformatf(
                "cycle %0d: Grant with error to %s id %0d", cycle, node_name(gnt.node), gnt.id));
      if (s == 0) begin
        if (gnt.id[7:5] != 0 || !amu_fetch_busy[gnt.id[4:0]])
          tb_fail($sformatf(
                  "cycle %0d: Grant to the AMU for id %0d with no ReadUnique", cycle, gnt.id));
        line = amu_fetch_line[gnt.id[4:0]];
        amu_released.delete(line);
        amu_grants++;
      end else begin
        sys_core core = cores[s-1];
        if (!core.id_used[gnt.id] || !core.lines[core.id_line[gnt.id]].req_out)
          tb_fail($sformatf(
                  "cycle %0d: Grant to %s for id %0d with no request",
                  cycle,
                  node_name(
                      gnt.node
                  ),
                  gnt.id
                  ));
        line = core.id_line[gnt.id];
      end
      if (gnt.state == GNT_UNIQUE)
        for (int k = 0; k < CORES; k++)
        if (CORE_NODE[k] != gnt.node && cores[k].lines.exists(
                line
            ) && cores[k].lines[line].state != CORE_INVALID)
          tb_fail($sformatf(
                  "cycle %0d: Grant Unique of line %h to %s while core node %0d keeps a copy",
                  cycle,
                  line,
                  node_name(
                      gnt.node
                  ),
                  CORE_NODE[k]
                  ));
      ref_model.on_grant(cycle, gnt.node, line, gnt.state, gnt.data);
      if (gnt.state != GNT_INVALID) awaiting_ack[node_line(gnt.node, line)] = 1'b1;
      gnt_out[s].push_back('{gnt, cycle + MESH_DELAY});
      tb_trace(cycle, $sformatf(
               "GNT %s line %h to %s id %0d", gnt.state.name(), line, node_name(gnt.node), gnt.id));
    end

    if (rsp_valid) begin
      int s = source_of(rsp.node);
      if (hn_rsp_lent == 0) tb_fail($sformatf("cycle %0d: RSP without a credit", cycle));
      hn_rsp_lent--;
      if (s < 0)
        tb_fail($sformatf("cycle %0d: RSP to node %0d, which is not on the mesh", cycle, rsp.node));
      if (rsp.kind == RSP_RETRY) retries_seen++;
      if (s == 0) begin
        case (rsp.kind)
          RSP_RETRY: begin
            if (rsp.id[7:5] != 0 || !amu_fetch_busy[rsp.id[4:0]])
              tb_fail($sformatf(
                      "cycle %0d: Retry to the AMU for id %0d with no ReadUnique", cycle, rsp.id));
            amu_retries++;
          end
          RSP_WB_ACK: begin
            if (rsp.id[7:6] != 0 || !amu_wb_busy[rsp.id[5:0]])
              tb_fail($sformatf(
                      "cycle %0d: WbAck to the AMU for id %0d with no WB flit", cycle, rsp.id));
            if (snooped.exists(node_line(AMU_NODE, amu_wb_line[rsp.id[5:0]])))
              tb_fail($sformatf(
                      "cycle %0d: WbAck of line %h to the AMU while its snoop is unanswered",
                      cycle,
                      amu_wb_line[rsp.id[5:0]]
                      ));
          end
          default: tb_fail($sformatf("cycle %0d: %s sent to the AMU", cycle, rsp.kind.name()));
        endcase
      end else if (rsp.kind == RSP_WB_ACK) begin
        sys_core core = cores[s-1];
        if (core.id_used[rsp.id] && snooped.exists(node_line(rsp.node, core.id_line[rsp.id])))
          tb_fail($sformatf(
                  "cycle %0d: WbAck of line %h to %s while its snoop is unanswered",
                  cycle,
                  core.id_line[rsp.id],
                  node_name(
                      rsp.node
                  )
                  ));
      end
      rsp_out[s].push_back('{rsp, cycle + MESH_DELAY});
      tb_trace(cycle, $sformatf("RSP %s to %s id %0d", rsp.kind.name(), node_name(rsp.node), rsp.id
               ));
    end

    if (hn_snp_credit) hn_snp_lent++;
    if (hn_gnt_credit) hn_gnt_lent++;
    if (hn_rsp_credit) hn_rsp_lent++;
  endfunction
endclass
