// Unit testbench of the snoop filter against a reference model of its contents.
module amu_hn_sf_tb
  import amu_hn_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned SF_SETS = 16,
    parameter int unsigned SF_WAYS = 2,
    parameter int unsigned SF_BANKS = 2,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned SEED = 1,
    parameter int unsigned RANDOM_LOOKUPS = 40_000
);
  localparam int unsigned SET_W = $clog2(SF_SETS);
  localparam int unsigned BANK_DEPTH = SF_SETS / SF_BANKS;
  localparam int unsigned GROUP_W = $clog2(GROUP_NODES);
  localparam int unsigned LATENCY = 3;
  localparam int unsigned TAGS = SF_WAYS + 2;  // lines per set in the random pool
  localparam int unsigned HOT_SETS = (SF_SETS < 16) ? SF_SETS : 16;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam line_addr_t LINE_BASE = 42'h2A5_0000_0000;

  // Nodes spread over several groups, so that fields turn coarse
  localparam int unsigned NODE_POOL = 13;
  localparam node_t NodeList[NODE_POOL] = '{
      8'd0,
      8'd1,
      8'd2,
      8'd3,
      8'd4,
      8'd5,
      8'd9,
      8'd10,
      8'd17,
      8'd33,
      8'd34,
      8'd200,
      8'd255
  };

  // CLOCK AND DUT
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        sweep_done;
  hn_lookup_t                  lookup = '0;
  logic                        lookup_ready;
  hn_sf_result_t               result;
  logic                        bi_avail = 1'b1;
  trk_t                        bi_trk = '0;
  logic                        query_valid;
  line_addr_t                  query_line;
  logic          [SF_WAYS-1:0] ways_busy;
  logic                        line_busy;
  hn_cnt_evt_t                 cnt;

  always #5 clk = ~clk;

  amu_hn_sf #(
      .SF_SETS(SF_SETS),
      .SF_WAYS(SF_WAYS),
      .SF_BANKS(SF_BANKS),
      .BI_TRACKERS(2)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .sweep_done_o        (sweep_done),
      .lookup_i            (lookup),
      .lookup_ready_o      (lookup_ready),
      .result_o            (result),
      .bi_avail_i          (bi_avail),
      .bi_trk_i            (bi_trk),
      .victim_query_valid_o(query_valid),
      .victim_query_line_o (query_line),
      .victim_line_busy_i  (line_busy),
      .cnt_o               (cnt)
  );

  // TRACKER ANSWERS
  // Busy ways per set and busy lines of the pool, redrawn now and then. The
  // answer is combinational on the query, as the tracker gives it.
  logic                      busy_lines       [ TAGS+1] [SF_SETS];
  int unsigned               busy_percent = 0;

  always_comb begin
    int unsigned tag_index;
    tag_index = int'(query_line[SET_W+:8]);
    ways_busy = '0;
    line_busy = 1'b0;
    if (query_line[LINE_ADDR_W-1:SET_W+8] == LINE_BASE[LINE_ADDR_W-1:SET_W+8] && tag_index <= TAGS)
      line_busy = busy_lines[tag_index][query_line[SET_W-1:0]];
  end

  // REFERENCE MODEL
  // Entries as the home node architecture defines them. A free way is the
  // lowest Invalid one and a victim the lowest way whose used bit is clear.
  // A ReadShared or ReadUnique that keeps or takes the line marks it used,
  // and when every way of the set is then used the others are cleared.
  typedef struct {
    hn_sf_state_e    state;
    bit              used;
    line_addr_t      tag;
    bit              coarse;
    bit [NODES-1:0]  nodes;
    bit [GROUPS-1:0] groups;
  } model_entry_t;

  typedef struct {
    bit              coarse;
    bit [NODES-1:0]  nodes;
    bit [GROUPS-1:0] groups;
  } model_holders_t;

  typedef struct {
    hn_sf_result_t  fields;
    model_holders_t targets;
    model_holders_t victim_holders;
    bit             query;
    line_addr_t     query_line;
  } expect_t;

  typedef struct {
    hn_lookup_t  lookup;
    int unsigned cycle;
  } sent_t;

  model_entry_t model    [SF_SETS] [SF_WAYS];
  sent_t        in_flight[      $];

  function automatic model_holders_t holders_of(model_entry_t entry);
    return '{coarse: entry.coarse, nodes: entry.nodes, groups: entry.groups};
  endfunction

  function automatic void touch(int unsigned set, int unsigned way);
    bit all_used = 1'b1;
    model[set][way].used = 1'b1;
    for (int w = 0; w < SF_WAYS; w++) all_used &= model[set][w].used;
    if (all_used) for (int w = 0; w < SF_WAYS; w++) if (w != way) model[set][w].used = 1'b0;
  endfunction

  function automatic void free_entry(int unsigned set, int unsigned way);
    model[set][way] = '{
        state: SF_INVALID,
        used: 1'b0,
        tag: '0,
        coarse: 1'b0,
        nodes: '0,
        groups: '0
    };
  endfunction

  function automatic void add_holder(int unsigned set, int unsigned way, node_t node);
    model_entry_t entry = model[set][way];
    if (entry.coarse) begin
      entry.groups[node[NODE_W-1:GROUP_W]] = 1'b1;
    end else if (!entry.nodes[node]) begin
      if ($countones(entry.nodes) < PRECISE_PTRS) begin
        entry.nodes[node] = 1'b1;
      end else begin
        entry.coarse = 1'b1;
        for (int n = 0; n < NODES; n++) if (entry.nodes[n]) entry.groups[n>>GROUP_W] = 1'b1;
        entry.groups[node[NODE_W-1:GROUP_W]] = 1'b1;
        entry.nodes = '0;
      end
    end
    model[set][way] = entry;
  endfunction

  function automatic void make_unique(int unsigned set, int unsigned way, line_addr_t line,
                                      node_t node);
    model[set][way].state = SF_UNIQUE;
    model[set][way].tag = line;
    model[set][way].coarse = 1'b0;
    model[set][way].nodes = '0;
    model[set][way].nodes[node] = 1'b1;
    model[set][way].groups = '0;
  endfunction

  // One lookup applied in order, with the tracker's answers of its S4 cycle
  function automatic expect_t model_lookup(hn_lookup_t lookup_in, bit [SF_WAYS-1:0] ways_busy_in,
                                           bit line_busy_in, bit bi_avail_in, trk_t bi_trk_in);
    expect_t      e;
    int unsigned  set = int'(lookup_in.line_addr[SET_W-1:0]);
    int           hit_way = -1;
    model_entry_t found;
    node_t        node = lookup_in.node;
    bit           requester_holds;
    bit           owner_requester;

    e = '{
        fields: '0,
        targets: '{default: '0},
        victim_holders: '{default: '0},
        query: 1'b0,
        query_line: '0
    };
    for (int w = 0; w < SF_WAYS; w++)
    if (model[set][w].state != SF_INVALID && model[set][w].tag == lookup_in.line_addr) hit_way = w;
    found = (hit_way >= 0) ? model[set][hit_way] : model[set][0];
    requester_holds = (hit_way >= 0) && !found.coarse && found.nodes[node];
    owner_requester = requester_holds && found.state == SF_UNIQUE;

    e.fields.valid = 1'b1;
    e.fields.trk = lookup_in.trk;
    e.fields.hit = (hit_way >= 0);
    e.fields.found_state = (hit_way >= 0) ? found.state : SF_INVALID;
    e.fields.exclude = node;
    e.fields.exclude_valid = (lookup_in.op != OP_WRITE_UNIQUE);
    e.fields.grant_state = GNT_INVALID;

    case (lookup_in.op)
      OP_READ_SHARED, OP_READ_UNIQUE: begin
        e.fields.mem_read = 1'b1;
        e.fields.grant_state = GNT_UNIQUE;
        if (hit_way < 0) begin
          int way = -1;
          for (int w = SF_WAYS - 1; w >= 0; w--) if (model[set][w].state == SF_INVALID) way = w;
          if (way < 0) begin
            int candidate = 0;
            for (int w = SF_WAYS - 1; w >= 0; w--) if (!model[set][w].used) candidate = w;
            e.query = 1'b1;
            e.query_line = model[set][candidate].tag;
            if (!ways_busy_in[candidate] && !line_busy_in && bi_avail_in) begin
              way = candidate;
              e.fields.victim = 1'b1;
              e.fields.bi_trk = bi_trk_in;
              e.fields.victim_line = model[set][candidate].tag;
              e.victim_holders = holders_of(model[set][candidate]);
            end
          end
          if (way < 0) begin
            e.fields = '0;
            e.fields.valid = 1'b1;
            e.fields.trk = lookup_in.trk;
            e.fields.wait_way = 1'b1;
            e.fields.found_state = SF_INVALID;
            e.fields.exclude = node;
            e.fields.exclude_valid = 1'b1;
          end else begin
            make_unique(set, way, lookup_in.line_addr, node);
            touch(set, way);
          end
        end else if (owner_requester) begin
          touch(set, hit_way);
        end else if (found.state == SF_UNIQUE) begin
          e.fields.snoop = 1'b1;
          e.fields.owner_data = 1'b1;
          e.fields.mem_read = 1'b0;
          e.targets = holders_of(found);
          if (lookup_in.op == OP_READ_SHARED) begin
            e.fields.snoop_kind = SNP_SHARED;
            e.fields.grant_state = GNT_SHARED;
            model[set][hit_way].state = SF_SHARED;
            add_holder(set, hit_way, node);
          end else begin
            e.fields.snoop_kind = SNP_UNIQUE;
            make_unique(set, hit_way, lookup_in.line_addr, node);
          end
          touch(set, hit_way);
        end else if (lookup_in.op == OP_READ_SHARED) begin
          e.fields.grant_state = GNT_SHARED;
          add_holder(set, hit_way, node);
          touch(set, hit_way);
        end else begin
          model_holders_t others = holders_of(found);
          if (!others.coarse) others.nodes[node] = 1'b0;
          if (others.coarse || others.nodes != '0) begin
            e.fields.snoop = 1'b1;
            e.fields.snoop_kind = SNP_UNIQUE;
            e.targets = others;
          end
          make_unique(set, hit_way, lookup_in.line_addr, node);
          touch(set, hit_way);
        end
      end

      OP_READ_ONCE: begin
        e.fields.mem_read = 1'b1;
        if (hit_way >= 0 && found.state == SF_UNIQUE && !owner_requester) begin
          e.fields.snoop = 1'b1;
          e.fields.snoop_kind = SNP_SHARED;
          e.fields.owner_data = 1'b1;
          e.fields.mem_read = 1'b0;
          e.targets = holders_of(found);
          model[set][hit_way].state = SF_SHARED;
        end
      end

      OP_WRITE_UNIQUE: begin
        if (hit_way >= 0) begin
          e.fields.snoop = 1'b1;
          e.fields.snoop_kind = SNP_UNIQUE;
          e.fields.owner_data = (found.state == SF_UNIQUE);
          e.targets = holders_of(found);
          free_entry(set, hit_way);
        end
      end

      OP_WRITE_BACK: begin
        if (owner_requester) begin
          e.fields.write_mem = 1'b1;
          free_entry(set, hit_way);
        end else begin
          e.fields.stale = 1'b1;
        end
      end

      OP_EVICT, OP_RESTORE: begin
        if (requester_holds) begin
          model[set][hit_way].nodes[node] = 1'b0;
          if (model[set][hit_way].nodes == '0) free_entry(set, hit_way);
        end
      end

      default: ;
    endcase
    return e;
  endfunction

  // CHECKS
  // Loop bounds held in variables keep Verilator from unrolling the checks.
  int unsigned sets_total = SF_SETS;
  int unsigned ways_total = SF_WAYS;
  int unsigned cycle = 0;
  int unsigned checked = 0;
  int unsigned errors = 0;
  int unsigned accepted = 0;
  int unsigned signature = 0;
  int unsigned count_lookup = 0;
  int unsigned count_miss = 0;
  int unsigned count_back_inval = 0;
  int unsigned count_stale = 0;
  int unsigned seen_victims = 0;
  int unsigned seen_waits = 0;
  int unsigned seen_coarse = 0;
  int unsigned seen_held = 0;
  int unsigned seen_queue_full = 0;
  int unsigned op_count[16];

  function automatic void note_error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Holder field decoded to nodes, or groups when coarse
  function automatic bit decode_holders(hn_holders_t field, output model_holders_t holders);
    hn_ptr_t [PRECISE_PTRS-1:0] ptrs = field.bits;
    holders = '{coarse: field.coarse, nodes: '0, groups: '0};
    if (field.coarse) begin
      holders.groups = field.bits[GROUPS-1:0];
      return field.bits[HOLDERS_W-1:GROUPS] == '0;
    end
    foreach (ptrs[p]) begin
      if (ptrs[p].valid) begin
        if (holders.nodes[ptrs[p].node]) return 1'b0;
        holders.nodes[ptrs[p].node] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit same_holders(model_holders_t a, model_holders_t b);
    return a.coarse == b.coarse && (a.coarse ? a.groups == b.groups : a.nodes == b.nodes);
  endfunction

  function automatic string show_holders(model_holders_t h);
    string text = h.coarse ? "coarse" : "nodes";
    if (h.coarse) begin
      for (int g = 0; g < GROUPS; g++) if (h.groups[g]) text = {text, $sformatf(" g%0d", g)};
    end else begin
      for (int n = 0; n < NODES; n++) if (h.nodes[n]) text = {text, $sformatf(" %0d", n)};
    end
    return text;
  endfunction

  task automatic check_field(string name, logic [63:0] got, logic [63:0] want, string what);
    if (got !== want) note_error($sformatf("%s: %s is %0h, expected %0h", what, name, got, want));
  endtask

  task automatic check_result();
    sent_t          sent;
    expect_t        e;
    model_holders_t holders;
    string          what;
    hn_sf_result_t  want;

    if ($isunknown(result.valid)) note_error("result valid unknown");
    if (result.valid !== 1'b1) begin
      if (in_flight.size() > 0 && cycle - in_flight[0].cycle >= LATENCY)
        note_error("result missing");
      if (query_valid !== 1'b0) note_error("victim query without a result");
      return;
    end
    if (in_flight.size() == 0) begin
      note_error("result without a lookup");
      return;
    end
    sent = in_flight.pop_front();
    what = $sformatf(
        "lookup trk %0d op %s node %0d line %h",
        sent.lookup.trk,
        sent.lookup.op.name(),
        sent.lookup.node,
        sent.lookup.line_addr
    );
    if (cycle - sent.cycle != LATENCY)
      note_error($sformatf("%s: result after %0d cycles", what, cycle - sent.cycle));

    e = model_lookup(sent.lookup, ways_busy, line_busy, bi_avail, bi_trk);
    want = e.fields;
    checked++;
    signature = signature * 33 + int'(result.wait_way) + 2 * int'(result.victim) +
        4 * int'(result.snoop) + 8 * int'(result.hit) + 16 * int'(result.grant_state);

    // Counters
    check_field("cnt.lookup", 64'(cnt.lookup), 1, what);
    check_field("cnt.sf_miss", 64'(cnt.sf_miss), 64'(!want.hit), what);
    check_field("cnt.back_inval", 64'(cnt.back_inval), 64'(want.victim), what);
    check_field("cnt.stale_wb", 64'(cnt.stale_wb), 64'(want.stale), what);
    check_field("cnt others", 64'({cnt.retry, cnt.reserve_timeout}), 0, what);
    count_lookup += cnt.lookup;
    count_miss += cnt.sf_miss;
    count_back_inval += cnt.back_inval;
    count_stale += cnt.stale_wb;

    // Victim query
    check_field("victim query", 64'(query_valid), 64'(e.query), what);
    if (e.query && query_valid) begin
      check_field("victim query line", 64'(query_line), 64'(e.query_line), what);
    end

    check_field("trk", 64'(result.trk), 64'(want.trk), what);
    if (sent.lookup.op == OP_RESTORE) return;

    check_field("wait_way", 64'(result.wait_way), 64'(want.wait_way), what);
    check_field("hit", 64'(result.hit), 64'(want.hit), what);
    check_field("found_state", 64'(result.found_state), 64'(want.found_state), what);
    check_field("victim", 64'(result.victim), 64'(want.victim), what);
    if (want.wait_way) begin
      seen_waits++;
      return;
    end
    check_field("exclude_valid", 64'(result.exclude_valid), 64'(want.exclude_valid), what);
    if (want.exclude_valid) check_field("exclude", 64'(result.exclude), 64'(want.exclude), what);
    check_field("snoop", 64'(result.snoop), 64'(want.snoop), what);
    if (want.snoop) begin
      check_field("snoop_kind", 64'(result.snoop_kind), 64'(want.snoop_kind), what);
      if (!decode_holders(result.targets, holders)) note_error({what, ": malformed targets"});
      else if (!same_holders(holders, e.targets))
        note_error(
            $sformatf(
            "%s: targets %s, expected %s", what, show_holders(holders), show_holders(e.targets)));
      if (holders.coarse) seen_coarse++;
    end
    check_field("mem_read", 64'(result.mem_read), 64'(want.mem_read), what);
    check_field("owner_data", 64'(result.owner_data), 64'(want.owner_data), what);
    check_field("grant_state", 64'(result.grant_state), 64'(want.grant_state), what);
    check_field("write_mem", 64'(result.write_mem), 64'(want.write_mem), what);
    check_field("stale", 64'(result.stale), 64'(want.stale), what);
    if (want.victim) begin
      seen_victims++;
      check_field("bi_trk", 64'(result.bi_trk), 64'(want.bi_trk), what);
      check_field("victim_line", 64'(result.victim_line), 64'(want.victim_line), what);
      if (!decode_holders(result.victim_holders, holders))
        note_error({what, ": malformed victim holders"});
      else if (!same_holders(holders, e.victim_holders))
        note_error($sformatf(
                   "%s: victim holders %s, expected %s",
                   what,
                   show_holders(
                       holders
                   ),
                   show_holders(
                       e.victim_holders
                   )
                   ));
    end
  endtask

  // FINAL CONTENTS
  // The RAM words are read through the hierarchy once the write queues are
  // empty. A synthesis-mode build keeps them in macros, and is checked by
  // the closing WriteUnique pass alone.
  logic [SF_WAYS*SF_ENTRY_W-1:0] bank_words  [SF_BANKS][BANK_DEPTH];
  logic [          SF_BANKS-1:0] queue_empty;

  for (genvar bank = 0; bank < SF_BANKS; bank++) begin : g_backdoor
    assign queue_empty[bank] = (u_dut.g_bank[bank].u_bank.count_o == '0);
`ifndef SYNTHESIS
    assign bank_words[bank] = u_dut.g_bank[bank].u_bank.u_ram.g_array.mem_q;
`endif
  end

  task automatic check_contents_now(string when);
`ifndef SYNTHESIS
    model_holders_t holders;
    int unsigned    errors_before = errors;
    if (queue_empty != '1) note_error({when, ": write queues not empty"});
    for (int s = 0; s < sets_total; s++) begin
      for (int w = 0; w < ways_total; w++) begin
        hn_sf_entry_t [SF_WAYS-1:0] word = bank_words[s%SF_BANKS][s/SF_BANKS];
        hn_sf_entry_t               got = word[w];
        model_entry_t               want = model[s][w];
        string                      where = $sformatf("%s: set %0d way %0d", when, s, w);
        if (got.state !== want.state) begin
          note_error($sformatf(
                     "%s state %s, expected %s", where, got.state.name(), want.state.name()));
          continue;
        end
        if (got.used !== want.used)
          note_error($sformatf("%s used %0b, expected %0b", where, got.used, want.used));
        if (want.state == SF_INVALID) continue;
        if (got.tag !== want.tag)
          note_error($sformatf("%s tag %h, expected %h", where, got.tag, want.tag));
        if (!decode_holders(got.holders, holders)) note_error({where, " malformed holders"});
        else if (!same_holders(holders, holders_of(want)))
          note_error($sformatf(
                     "%s holders %s, expected %s",
                     where,
                     show_holders(
                         holders
                     ),
                     show_holders(
                         holders_of(want)
                     )
                     ));
      end
    end
    if (errors == errors_before) $display("INFO %s: contents of %0d sets match", when, SF_SETS);
`else
    $display("INFO %s: contents checked by lookups only in this build", when);
`endif
  endtask

  // STIMULUS
  // Inputs change at the falling edge. Results and answers are sampled once
  // they have settled, so each check sees one cycle's values.
  function automatic line_addr_t pool_line(int unsigned set, int unsigned tag_index);
    return LINE_BASE | (line_addr_t'(tag_index) << SET_W) | line_addr_t'(set);
  endfunction

  task automatic redraw_answers(int unsigned percent);
    foreach (busy_lines[t, s]) busy_lines[t][s] = ($urandom_range(99) < percent);
  endtask

  // MONITOR
  // Checks each cycle once the inputs set at the falling edge have settled.
  bit    taken = 1'b0;
  bit    contents_request = 1'b0;
  string contents_when;

  task automatic check_contents(string when);
    contents_when = when;
    contents_request = 1'b1;
    cycle_end();
  endtask

  always begin
    @(negedge clk);
    #1;
    if (rst_n) begin
      taken = lookup.valid && lookup_ready;
      if (taken) begin
        in_flight.push_back('{lookup: lookup, cycle: cycle});
        accepted++;
        op_count[lookup.op]++;
      end else if (lookup.valid && sweep_done) begin
        seen_held++;
        if (!u_dut.queue_room) seen_queue_full++;
      end
      if (!sweep_done && lookup_ready) note_error("lookup_ready_o high during the sweep");
      check_result();
      if (contents_request) check_contents_now(contents_when);
      contents_request = 1'b0;
      cycle++;
    end
  end

  // One cycle: the monitor checks it, and a taken lookup is withdrawn
  task automatic cycle_end();
    @(negedge clk);
    if (taken) lookup.valid = 1'b0;
  endtask

  // Present a lookup and wait until it is taken
  task automatic send(hn_op_e op, node_t node, line_addr_t line);
    lookup = '{valid: 1'b1, trk: trk_t'($urandom), op: op, node: node, line_addr: line};
    do cycle_end(); while (lookup.valid);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) cycle_end();
  endtask

  function automatic hn_op_e random_op();
    int unsigned pick = $urandom_range(99);
    if (pick < 34) return OP_READ_SHARED;
    if (pick < 46) return OP_READ_UNIQUE;
    if (pick < 56) return OP_READ_ONCE;
    if (pick < 62) return OP_WRITE_UNIQUE;
    if (pick < 72) return OP_WRITE_BACK;
    if (pick < 90) return OP_EVICT;
    return OP_RESTORE;
  endfunction

  // Random lookups over sets 0, stride, 2 stride and so on, tag_count lines a set
  task automatic random_phase(string name, int unsigned lookups, int unsigned sets,
                              int unsigned stride, int unsigned tag_count, int unsigned busy,
                              int unsigned load);
    int unsigned sent = 0;
    busy_percent = busy;
    $display("INFO phase %s: %0d lookups, %0d sets, %0d lines a set", name, lookups, sets,
             tag_count);
    while (sent < lookups) begin
      if ($urandom_range(63) == 0) redraw_answers(busy_percent);
      bi_avail = ($urandom_range(99) >= busy_percent / 2);
      bi_trk   = trk_t'($urandom);
      if (!lookup.valid && $urandom_range(99) < load) begin
        int unsigned set = ($urandom_range(sets - 1) * stride) % SF_SETS;
        lookup = '{
            valid: 1'b1,
            trk: trk_t'($urandom),
            op: random_op(),
            node: NodeList[$urandom_range(NODE_POOL-1)],
            line_addr: pool_line(set, $urandom_range(tag_count, 1))
        };
        sent++;
      end
      cycle_end();
    end
    while (lookup.valid) cycle_end();
    idle(LATENCY + 8);
    check_contents({"after phase ", name});
  endtask

  // Lookups of one set at a fixed spacing, the bank idle between
  task automatic spacing_test(int unsigned spacing);
    int unsigned set = (spacing * 3) % HOT_SETS;
    node_t a = NodeList[1+spacing%4];
    node_t b = NodeList[6];
    node_t c = NodeList[9];
    hn_op_e ops[8] = '{
        OP_READ_UNIQUE,
        OP_READ_SHARED,
        OP_READ_SHARED,
        OP_READ_UNIQUE,
        OP_READ_SHARED,
        OP_EVICT,
        OP_READ_UNIQUE,
        OP_WRITE_BACK
    };
    node_t nodes[8] = '{a, b, c, a, c, b, b, a};
    int unsigned tags[8] = '{1, 2, 1, 2, 3, 2, 4, 2};
    bi_avail = 1'b1;
    foreach (busy_lines[t, s]) busy_lines[t][s] = 1'b0;
    for (int step = 0; step < 8; step++) begin
      send(ops[step], nodes[step], pool_line(set, tags[step]));
      idle(spacing - 1);
    end
    idle(LATENCY + 8);
    check_contents($sformatf("spacing %0d", spacing));
  endtask

  // Back-to-back ReadShared lookups to two sets of one bank, each making an
  // update, so the write queue fills while the bank is read every cycle
  task automatic queue_fill_test();
    bi_avail = 1'b1;
    foreach (busy_lines[t, s]) busy_lines[t][s] = 1'b0;
    for (int step = 0; step < 24; step++)
      send(OP_READ_SHARED, NodeList[step%NODE_POOL], pool_line((step % 2) * SF_BANKS, 1 + step % 4
           ));
    idle(LATENCY + 8);
    check_contents("queue fill");
  endtask

  // Every pool line taken out by a WriteUnique, whose targets give its holders
  task automatic closing_pass(int unsigned sets);
    for (int s = 0; s < sets; s++)
      for (int t = 1; t <= TAGS; t++) send(OP_WRITE_UNIQUE, NodeList[0], pool_line(s, t));
    idle(LATENCY + 8);
    check_contents("after the closing pass");
    for (int s = 0; s < SF_SETS; s++)
      for (int w = 0; w < SF_WAYS; w++)
        if (model[s][w].state != SF_INVALID)
          note_error($sformatf("set %0d way %0d still held", s, w));
  endtask

  // MAIN
  initial begin
    static int unsigned sweep_cycles = 0;
    static int unsigned seed = SEED;
    void'($value$plusargs("SEED=%d", seed));
    $display("INFO seed %0d", seed);
    void'($urandom(seed));
    foreach (model[s, w]) free_entry(s, w);
    foreach (busy_lines[t, s]) busy_lines[t][s] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (!sweep_done) begin
      sweep_cycles++;
      cycle_end();
    end
    if (sweep_cycles != BANK_DEPTH)
      note_error($sformatf("sweep took %0d cycles, expected %0d", sweep_cycles, BANK_DEPTH));
    check_contents("after the sweep");

    for (int spacing = 1; spacing <= 6; spacing++) spacing_test(spacing);
    queue_fill_test();
    closing_pass(SF_SETS < 16 ? SF_SETS : 16);

    random_phase("sharers", RANDOM_LOOKUPS / 4, HOT_SETS, 1, 1, 0, 90);
    random_phase("victims", RANDOM_LOOKUPS / 4, HOT_SETS, 1, TAGS, 20, 90);
    random_phase("one bank", RANDOM_LOOKUPS / 4, 2, SF_BANKS, TAGS, 10, 100);
    random_phase("mixed", RANDOM_LOOKUPS / 4, HOT_SETS, 1, 2, 40, 60);
    closing_pass(HOT_SETS);

    $display("INFO %0d results checked, %0d victims, %0d waits, %0d coarse targets", checked,
             seen_victims, seen_waits, seen_coarse);
    $display("INFO %0d cycles a lookup was held, %0d of them for a full write queue", seen_held,
             seen_queue_full);
    $display("INFO ops sent: RS %0d RU %0d RO %0d WU %0d WB %0d EV %0d RESTORE %0d",
             op_count[OP_READ_SHARED], op_count[OP_READ_UNIQUE], op_count[OP_READ_ONCE],
             op_count[OP_WRITE_UNIQUE], op_count[OP_WRITE_BACK], op_count[OP_EVICT],
             op_count[OP_RESTORE]);
    $display("INFO counters: lookup %0d sf_miss %0d back_inval %0d stale_wb %0d", count_lookup,
             count_miss, count_back_inval, count_stale);
    $display("INFO result signature %08h", signature);
    if (seen_victims == 0 || seen_waits == 0 || seen_coarse == 0 || seen_queue_full == 0)
      note_error("a case was never reached");
    if (checked != accepted) note_error($sformatf("%0d accepted, %0d checked", accepted, checked));
    if (errors == 0) $display("TEST PASSED hn_sf_unit");
    else $display("TEST FAILED hn_sf_unit: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("TEST FAILED hn_sf_unit: watchdog");
    $finish;
  end

endmodule
