// CORE MODEL
typedef enum int {
  CORE_INVALID,
  CORE_SHARED,
  CORE_UNIQUE_CLEAN,
  CORE_UNIQUE_DIRTY
} core_state_e;

class sys_core_line;
  core_state_e       state                                                        = CORE_INVALID;
  line_data_t        data;
  bit                req_out;
  id_t               req_id;
  logic        [1:0] req_op;
  bit                retry_wait;
  int unsigned       retry_at;
  bit                wb_out;
  logic        [1:0] wb_kind;
  id_t               wb_id;
  line_data_t        wb_data;
  bit                wb_data_given;  // a snoop already took the WriteBack's data

  function bit busy();
    return req_out || wb_out;
  endfunction
endclass

class sys_core;
  node_t         node;
  sys_ref        ref_model;
  line_addr_t    pool           [          $];
  sys_core_line  lines          [line_addr_t];
  bit            id_used        [        256];
  line_addr_t    id_line        [        256];
  id_t           next_id;
  bit            traffic;
  int unsigned   activity                      = 10;  // percent of cycles that start an action
  int unsigned   capacity                      = 2;  // lines held at once
  int unsigned   max_outstanding               = 3;

  hn_req_flit_t  req_q          [          $];
  hn_wb_flit_t   wb_q           [          $];
  hn_srsp_flit_t srsp_q         [          $];

  int unsigned   reads;
  int unsigned   writes;
  int unsigned   requests;
  int unsigned   retries;
  int unsigned   snoops;
  int unsigned   write_uniques;
  int unsigned   give_backs;

  function new(node_t node, sys_ref ref_model);
    this.node = node;
    this.ref_model = ref_model;
  endfunction

  function void add_line(line_addr_t line);
    sys_core_line entry = new();
    pool.push_back(line);
    lines[line] = entry;
  endfunction

  function sys_core_line get(line_addr_t line);
    if (!lines.exists(line)) begin
      sys_core_line entry = new();
      lines[line] = entry;
    end
    return lines[line];
  endfunction

  function int unsigned held();
    int unsigned count = 0;
    foreach (lines[line]) if (lines[line].state != CORE_INVALID) count++;
    return count;
  endfunction

  function int unsigned outstanding();
    int unsigned count = 0;
    foreach (id_used[id]) if (id_used[id]) count++;
    return count;
  endfunction

  function bit quiet();
    return outstanding() == 0 && req_q.size() == 0 && wb_q.size() == 0 && srsp_q.size() == 0;
  endfunction

  function id_t take_id(line_addr_t line);
    while (id_used[next_id]) next_id++;
    id_used[next_id] = 1'b1;
    id_line[next_id] = line;
    return next_id++;
  endfunction

  // REQUESTS
  function void send_req(int unsigned cycle, line_addr_t line, logic [1:0] opcode);
    sys_core_line entry = lines[line];
    hn_req_flit_t flit;
    entry.req_out = 1'b1;
    entry.req_op = opcode;
    entry.req_id = take_id(line);
    entry.retry_wait = 1'b0;
    flit.node = node;
    flit.opcode = opcode;
    flit.id = entry.req_id;
    flit.line_addr = line;
    req_q.push_back(flit);
    requests++;
    tb_trace(cycle, $sformatf(
             "core %0d %s line %h id %0d", node, hn_req_opcode_e'(opcode), line, entry.req_id));
  endfunction

  function void send_wb(int unsigned cycle, line_addr_t line, hn_wb_kind_e kind);
    sys_core_line entry = lines[line];
    hn_wb_flit_t  flit = '0;
    entry.wb_out = 1'b1;
    entry.wb_kind = kind;
    entry.wb_id = take_id(line);
    entry.wb_data = entry.data;
    entry.wb_data_given = 1'b0;
    flit.node = node;
    flit.kind = kind;
    flit.id = entry.wb_id;
    flit.line_addr = line;
    flit.data = entry.data;
    if (entry.state inside {CORE_UNIQUE_CLEAN, CORE_UNIQUE_DIRTY}) begin
      if (!ref_model.on_give_back(
              cycle, node, line, kind == WB_WRITE_BACK, entry.data, kind.name()
          ))
        tb_fail($sformatf(
                "cycle %0d: core node %0d holds line %h Unique without owning it", cycle, node, line
                ));
    end
    entry.state = CORE_INVALID;
    wb_q.push_back(flit);
    give_backs++;
    tb_trace(cycle, $sformatf("core %0d %s line %h id %0d", node, kind.name(), line, entry.wb_id));
  endfunction

  function void send_write_unique(int unsigned cycle, line_addr_t line);
    sys_core_line entry = lines[line];
    hn_wb_flit_t flit = '0;
    sys_wu wu = new();
    entry.wb_out = 1'b1;
    entry.wb_kind = WB_WRITE_UNIQUE;
    entry.wb_id = take_id(line);
    wu.node = node;
    wu.id = entry.wb_id;
    wu.line = line;
    wu.mask = chance(20) ? '1 : byte_mask_t'(random64()) | byte_mask_t'(1);
    wu.data = random_line();
    ref_model.wu_send(wu);
    flit.node = node;
    flit.kind = WB_WRITE_UNIQUE;
    flit.id = entry.wb_id;
    flit.line_addr = line;
    flit.mask = wu.mask;
    flit.data = wu.data;
    wb_q.push_back(flit);
    write_uniques++;
    tb_trace(cycle, $sformatf(
             "core %0d WriteUnique line %h id %0d mask %h", node, line, entry.wb_id, wu.mask));
  endfunction

  // ACTIONS
  function void act(int unsigned cycle);
    line_addr_t line = pool[urange(0, pool.size()-1)];
    line_addr_t owned[$];
    sys_core_line entry;
    int unsigned pick = urange(0, 99);

    // Work mostly on lines held, before a snoop takes them away
    foreach (lines[held_line])
    if (lines[held_line].state != CORE_INVALID) owned.push_back(held_line);
    if (owned.size() > 0 && chance(70)) line = owned[urange(0, owned.size()-1)];
    entry = lines[line];
    if (entry.busy()) return;
    case (entry.state)
      CORE_INVALID: begin
        if (held() < capacity && pick < 25) send_req(cycle, line, REQ_READ_SHARED);
        else if (held() < capacity && pick < 50) send_req(cycle, line, REQ_READ_UNIQUE);
        else if (pick < 75) send_req(cycle, line, REQ_READ_ONCE);
        else send_write_unique(cycle, line);
      end
      CORE_SHARED: begin
        if (pick < 40) read(cycle, line);
        else if (pick < 60) send_req(cycle, line, REQ_READ_UNIQUE);
        else if (pick < 80) send_wb(cycle, line, WB_EVICT);
        else entry.state = CORE_INVALID;
      end
      default: begin
        if (pick < 30) read(cycle, line);
        else if (pick < 75) write(cycle, line);
        else if (pick < 90)
          send_wb(cycle, line, entry.state == CORE_UNIQUE_DIRTY ? WB_WRITE_BACK : WB_EVICT);
        else if (entry.state == CORE_UNIQUE_CLEAN) drop(cycle, line);
        else write(cycle, line);
      end
    endcase
  endfunction

  function void read(int unsigned cycle, line_addr_t line);
    ref_model.check_read(cycle, node, line, lines[line].data, "from its cache");
    reads++;
  endfunction

  function void write(int unsigned cycle, line_addr_t line);
    sys_core_line entry = lines[line];
    int unsigned  word = urange(0, 7);
    entry.data[word*64+:64] = random64();
    entry.state = CORE_UNIQUE_DIRTY;
    ref_model.on_core_write(cycle, node, line, entry.data);
    writes++;
  endfunction

  // A clean Unique line is dropped without telling the home node.
  function void drop(int unsigned cycle, line_addr_t line);
    void'(ref_model.on_give_back(cycle, node, line, 1'b0, '0, "silent drop"));
    lines[line].state = CORE_INVALID;
  endfunction

  function void flush(int unsigned cycle);
    foreach (lines[line]) begin
      sys_core_line entry = lines[line];
      if (entry.busy()) continue;
      case (entry.state)
        CORE_UNIQUE_DIRTY: send_wb(cycle, line, WB_WRITE_BACK);
        CORE_UNIQUE_CLEAN: begin
          if (chance(50)) send_wb(cycle, line, WB_EVICT);
          else drop(cycle, line);
        end
        CORE_SHARED: begin
          if (chance(50)) send_wb(cycle, line, WB_EVICT);
          else entry.state = CORE_INVALID;
        end
        default: ;
      endcase
    end
  endfunction

  function void drive(int unsigned cycle);
    foreach (lines[line]) begin
      sys_core_line entry = lines[line];
      if (entry.req_out && entry.retry_wait && entry.retry_at <= cycle) begin
        hn_req_flit_t flit;
        entry.retry_wait = 1'b0;
        flit.node = node;
        flit.opcode = entry.req_op;
        flit.id = entry.req_id;
        flit.line_addr = line;
        req_q.push_back(flit);
      end
    end
    if (traffic && pool.size() > 0 && outstanding() < max_outstanding && chance(activity))
      act(cycle);
  endfunction

  // INBOUND FLITS
  function void receive_gnt(int unsigned cycle, hn_gnt_flit_t flit);
    line_addr_t line;
    sys_core_line entry;
    hn_srsp_flit_t ack = '0;
    if (!id_used[flit.id] || !get(
            id_line[flit.id]
        ).req_out || get(
            id_line[flit.id]
        ).req_id != flit.id)
      tb_fail($sformatf(
              "cycle %0d: Grant to core node %0d for id %0d with no request", cycle, node, flit.id
              ));
    line  = id_line[flit.id];
    entry = lines[line];
    if (flit.error)
      tb_fail($sformatf("cycle %0d: Grant with error to core node %0d line %h", cycle, node, line));
    case (entry.req_op)
      REQ_READ_UNIQUE:
      if (flit.state != GNT_UNIQUE)
        tb_fail($sformatf(
                "cycle %0d: ReadUnique of core node %0d granted %s", cycle, node, flit.state.name()
                ));
      REQ_READ_SHARED:
      if (flit.state == GNT_INVALID)
        tb_fail($sformatf("cycle %0d: ReadShared of core node %0d granted Invalid", cycle, node));
      default:
      if (flit.state != GNT_INVALID)
        tb_fail($sformatf(
                "cycle %0d: ReadOnce of core node %0d granted %s", cycle, node, flit.state.name()));
    endcase
    entry.req_out = 1'b0;
    id_used[flit.id] = 1'b0;
    reads++;
    if (flit.state == GNT_INVALID) return;
    entry.state = flit.state == GNT_UNIQUE ? CORE_UNIQUE_CLEAN : CORE_SHARED;
    entry.data  = flit.data;
    ref_model.check_read(cycle, node, line, flit.data, "from its Grant");
    ack.node = node;
    ack.kind = SRSP_GRANT_ACK;
    ack.id = flit.id;
    ack.line_addr = line;
    srsp_q.push_back(ack);
  endfunction

  function void receive_rsp(int unsigned cycle, hn_rsp_flit_t flit);
    sys_core_line entry;
    if (!id_used[flit.id])
      tb_fail($sformatf(
              "cycle %0d: %s to core node %0d for id %0d with nothing outstanding",
              cycle,
              flit.kind.name(),
              node,
              flit.id
              ));
    entry = lines[id_line[flit.id]];
    case (flit.kind)
      RSP_RETRY: begin
        if (!entry.req_out || entry.req_id != flit.id || entry.retry_wait)
          tb_fail(
              $sformatf(
              "cycle %0d: Retry to core node %0d id %0d is not for a request", cycle, node, flit.id
              ));
        entry.retry_wait = 1'b1;
        entry.retry_at   = cycle + urange(1, 24);
        retries++;
      end
      RSP_WB_ACK, RSP_COMP: begin
        if (!entry.wb_out || entry.wb_id != flit.id)
          tb_fail($sformatf(
                  "cycle %0d: %s to core node %0d id %0d is not for a WB flit",
                  cycle,
                  flit.kind.name(),
                  node,
                  flit.id
                  ));
        if ((flit.kind == RSP_COMP) != (entry.wb_kind == WB_WRITE_UNIQUE))
          tb_fail($sformatf(
                  "cycle %0d: %s answers a %s of core node %0d",
                  cycle,
                  flit.kind.name(),
                  hn_wb_kind_e'(entry.wb_kind),
                  node
                  ));
        if (flit.kind == RSP_COMP) ref_model.on_comp(cycle, node, flit.id);
        entry.wb_out = 1'b0;
        id_used[flit.id] = 1'b0;
      end
      default:
      tb_fail($sformatf("cycle %0d: RSP kind %0d to core node %0d", cycle, flit.kind, node));
    endcase
  endfunction

  function void receive_snp(int unsigned cycle, hn_snp_flit_t flit);
    sys_core_line entry = get(flit.line_addr);
    hn_srsp_flit_t answer = '0;
    bit keep = flit.kind == SNP_SHARED && chance(50);
    answer.node = node;
    answer.kind = SRSP_SNP_RESP;
    answer.state = SNP_LEFT_INVALID;
    answer.line_addr = flit.line_addr;
    snoops++;
    // After the first snoop the node is no longer the owner, so a later snoop
    // before the WbAck is answered without data.
    if (entry.wb_out && entry.wb_kind == WB_WRITE_BACK) begin
      if (!entry.wb_data_given) begin
        answer.kind = SRSP_SNP_RESP_DATA;
        answer.data = entry.wb_data;
        entry.wb_data_given = 1'b1;
      end
    end else begin
      case (entry.state)
        CORE_UNIQUE_DIRTY, CORE_UNIQUE_CLEAN: begin
          bit with_data = entry.state == CORE_UNIQUE_DIRTY || chance(50);
          if (with_data) begin
            answer.kind = SRSP_SNP_RESP_DATA;
            answer.data = entry.data;
          end
          if (!ref_model.on_give_back(cycle, node, flit.line_addr, with_data, entry.data, "snoop"))
            tb_fail($sformatf(
                    "cycle %0d: core node %0d holds line %h Unique without owning it",
                    cycle,
                    node,
                    flit.line_addr
                    ));
          entry.state = keep ? CORE_SHARED : CORE_INVALID;
        end
        CORE_SHARED: entry.state = keep ? CORE_SHARED : CORE_INVALID;
        default: keep = 1'b0;
      endcase
    end
    if (entry.state == CORE_INVALID) keep = 1'b0;
    answer.state = keep ? SNP_LEFT_SHARED : SNP_LEFT_INVALID;
    srsp_q.push_back(answer);
    tb_trace(cycle, $sformatf(
             "core %0d snooped %s line %h answers %s",
             node,
             flit.kind.name(),
             flit.line_addr,
             hn_srsp_kind_e'(answer.kind)
             ));
  endfunction
endclass
