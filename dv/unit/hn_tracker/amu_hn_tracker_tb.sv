// Unit testbench of the tracker's records, chains, lookup start and wait queue against a reference model.
module amu_hn_tracker_tb
  import amu_hn_pkg::*;
  import amu_hn_tracker_tb_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned REQ_TRACKERS = 8,
    parameter int unsigned WB_TRACKERS = 4,
    parameter int unsigned BI_TRACKERS = 2,
    parameter int unsigned SF_SETS = 16,
    parameter int unsigned SF_WAYS = 2,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned SEED = 1,
    parameter int unsigned CYCLES = 100_000
);
  localparam int unsigned TRACKERS = REQ_TRACKERS + WB_TRACKERS + BI_TRACKERS;
  localparam int unsigned BI_BASE = REQ_TRACKERS + WB_TRACKERS;
  localparam int unsigned SET_W = $clog2(SF_SETS);
  localparam int unsigned POOL_LINES = 24;
  localparam int unsigned RESULT_DELAY = 3;  // S1 to S4
  localparam int unsigned PEND_LIMIT = 2_000;
  localparam int unsigned DRAIN_LIMIT = 20_000;

  // CLOCK AND DUT
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic           [MAX_TRACKERS-1:0] trk_free;
  logic                              h1_valid = 1'b0;
  line_addr_t                        h1_line = '0;
  hn_alloc_t                         alloc = '0;
  hn_lookup_t                        lookup;
  logic                              lookup_ready = 1'b0;
  hn_sf_result_t                     result = '0;
  logic                              bi_avail;
  trk_t                              bi_trk;
  logic                              query_valid = 1'b0;
  line_addr_t                        query_line = '0;
  logic                              line_busy;
  line_addr_t                        srsp_line = '0;
  hn_cam_result_t                    srsp_cam;
  logic                              busy;
  logic                              retry_ready;
  hn_fanout_t                        fanout;
  hn_mrd_req_t                       mrd;
  hn_slot_take_t                     slot_take;
  hn_buf_rd_t                        buf_rd;
  logic                              rsp_send;
  logic                              rsp_valid;
  hn_rsp_flit_t                      rsp_flit;
  hn_err_evt_t                       err;

  always #5 clk = ~clk;

  amu_hn_tracker #(
      .REQ_TRACKERS(REQ_TRACKERS),
      .WB_TRACKERS (WB_TRACKERS),
      .BI_TRACKERS (BI_TRACKERS),
      .SF_SETS     (SF_SETS)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .trk_free_o          (trk_free),
      .h1_valid_i          (h1_valid),
      .h1_line_i           (h1_line),
      .alloc_i             (alloc),
      .retry_valid_i       (1'b0),
      .retry_flit_i        ('0),
      .retry_ready_o       (retry_ready),
      .lookup_o            (lookup),
      .lookup_ready_i      (lookup_ready),
      .result_i            (result),
      .bi_avail_o          (bi_avail),
      .bi_trk_o            (bi_trk),
      .victim_query_valid_i(query_valid),
      .victim_query_line_i (query_line),
      .victim_line_busy_o  (line_busy),
      .fanout_o            (fanout),
      .fanout_ready_i      (1'b1),
      .srsp_cam_line_i     (srsp_line),
      .srsp_cam_o          (srsp_cam),
      .snp_done_i          ('0),
      .gack_i              ('0),
      .mrd_o               (mrd),
      .mrd_ready_i         (1'b1),
      .mem_done_i          ('0),
      .slot_avail_i        (1'b1),
      .slot_free_i         ('0),
      .slot_take_o         (slot_take),
      .buf_rd_o            (buf_rd),
      .gnt_credit_ok_i     (1'b1),
      .mwr_credit_ok_i     (1'b1),
      .rsp_credit_ok_i     (1'b1),
      .rsp_send_o          (rsp_send),
      .rsp_valid_o         (rsp_valid),
      .rsp_flit_o          (rsp_flit),
      .busy_o              (busy),
      .err_o               (err)
  );

  // REFERENCE MODEL
  typedef enum int {
    FREE,
    CHAINED,
    PEND,
    IN_LOOKUP,
    WAITING,
    RUNNING,
    RESTORE_PEND,
    IN_RESTORE,
    ERR_CHAINED,
    ERR_PEND,
    ERRORED
  } state_e;

  typedef struct {
    int   due;
    trk_t trk;
    bit   restore;
  } lookup_rec_t;

  state_e      state                                                  [   TRACKERS];
  line_addr_t  m_line                                                 [   TRACKERS];
  hn_op_e      m_op                                                   [   TRACKERS];
  node_t       m_node                                                 [   TRACKERS];
  int          since                                                  [   TRACKERS];
  bit          restored_once                                          [   TRACKERS];
  trk_t        order                                                  [line_addr_t] [$];
  trk_t        waiters                                                [          $];
  lookup_rec_t in_flight                                              [          $];
  line_addr_t  pool                                                   [ POOL_LINES];

  int          cycle = 0;
  int          errors = 0;
  bit          traffic = 1'b1;
  hn_alloc_t   h2_next = '0;
  int          expect_error_start = -1;
  int          n_error_starts = 0;
  int          expect_lookup = -1;
  int          expect_result_go = 0;
  int          expect_restored = -1;

  // Event counts
  int          n_alloc = 0;
  int          n_error_alloc = 0;
  int          n_chained = 0;
  int          n_lookups = 0;
  int          n_waits = 0;
  int          n_wakes = 0;
  int          n_victims = 0;
  int          n_restores = 0;
  int          n_ends = 0;
  int          n_chain_on_ending = 0;
  int          n_fast_checks = 0;
  int          n_fast_next = 0;  // of which a chain next after an end
  bit          expect_is_next = 1'b0;
  bit          new_pend_is_next;
  int          n_busy_hits = 0;

  function automatic logic [SET_W-1:0] set_of(line_addr_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic bit line_busy_model(line_addr_t line);
    for (int t = 0; t < TRACKERS; t++) begin
      if (state[t] != FREE && m_line[t] == line) return 1'b1;
    end
    // A request in H1 is left to the H1 compare with the victim.
    if (alloc.valid && alloc.line_addr == line) return 1'b1;
    return 1'b0;
  endfunction

  // A waiter is woken by an end of its set or of a BI tracker, so the bench
  // only answers wait_way while such an end is sure to come.
  function automatic bit wait_allowed(trk_t trk);
    for (int t = 0; t < TRACKERS; t++) begin
      // Only active trackers count, since a chained one may wait behind a waiter
      if (t == int'(trk) || !(state[t] inside {PEND, IN_LOOKUP, RUNNING, RESTORE_PEND, IN_RESTORE})) begin
        continue;
      end
      if (t >= BI_BASE) return 1'b1;
      if (set_of(m_line[t]) == set_of(m_line[int'(trk)])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // DRIVER
  // Inputs change on the falling edge and are sampled on the rising one.
  always @(negedge clk) begin
    if (rst_n) begin
      int          pick;
      trk_t        candidates[$];
      lookup_rec_t due;

      alloc = h2_next;
      h2_next = '0;

      // H1 flit and its tracker
      h1_valid = traffic && ($urandom_range(99) < 70);
      h1_line = pool[$urandom_range(POOL_LINES-1)];
      if (h1_valid) begin
        automatic bit is_wb = $urandom_range(2) == 0;
        automatic int lo = is_wb ? REQ_TRACKERS : 0;
        automatic int hi = is_wb ? BI_BASE : REQ_TRACKERS;
        candidates.delete();
        for (int t = lo; t < hi; t++) begin
          if (state[t] == FREE && !(alloc.valid && int'(alloc.trk) == t))
            candidates.push_back(trk_t'(t));
        end
        if (candidates.size() > 0) begin
          h2_next.valid = 1'b1;
          h2_next.trk = candidates[$urandom_range(candidates.size()-1)];
          h2_next.op = is_wb ? hn_op_e'(4 + $urandom_range(2)) : hn_op_e'($urandom_range(2));
          h2_next.node = node_t'($urandom);
          h2_next.id = id_t'($urandom);
          h2_next.line_addr = h1_line;
          h2_next.decode_error = $urandom_range(99) < 5;
          h2_next.node_error = !is_wb && $urandom_range(99) < 5;
        end
      end

      lookup_ready = $urandom_range(99) < 80;

      // S4 result of the lookup accepted RESULT_DELAY cycles ago
      result       = '0;
      query_valid  = $urandom_range(1) == 0;
      query_line   = pool[$urandom_range(POOL_LINES-1)];
      if (in_flight.size() > 0 && in_flight[0].due == cycle) begin
        due          = in_flight.pop_front();
        result.valid = 1'b1;
        result.trk   = due.trk;
        if (!due.restore && int'(due.trk) < REQ_TRACKERS
            && (m_op[int'(due.trk)] == OP_READ_SHARED || m_op[int'(due.trk)] == OP_READ_UNIQUE)
            && $urandom_range(
                99
            ) < 40) begin
          query_valid = 1'b0;
          if ($urandom_range(1) == 0 && bi_avail) begin
            candidates.delete();
            for (int k = 0; k < POOL_LINES; k++) begin
              if (!line_busy_model(pool[k])) candidates.push_back(trk_t'(k));
            end
            if (candidates.size() > 0) begin
              pick               = int'(candidates[$urandom_range(candidates.size()-1)]);
              query_valid        = 1'b1;
              query_line         = pool[pick];
              result.victim      = 1'b1;
              result.bi_trk      = bi_trk;
              result.victim_line = pool[pick];
            end
          end
          if (!result.victim && wait_allowed(due.trk) && $urandom_range(99) < 60) begin
            result.wait_way = 1'b1;
          end
        end
      end

      srsp_line = pool[$urandom_range(POOL_LINES-1)];

      // Flow ends and RESTORE requests
      tb_end_valid = 1'b0;
      tb_restore_valid = 1'b0;
      candidates.delete();
      for (int t = 0; t < TRACKERS; t++) begin
        if ((state[t] == RUNNING && cycle - since[t] >= 2) || (state[t] == ERRORED && cycle - since[t] >= 2)) begin
          candidates.push_back(trk_t'(t));
        end
      end
      if (candidates.size() > 0 && $urandom_range(99) < 35) begin
        tb_end_valid = 1'b1;
        tb_end_trk   = candidates[$urandom_range(candidates.size()-1)];
      end
      // Favour the end of a tail that H2 chains on in this cycle
      if (alloc.valid && !alloc.decode_error && !alloc.node_error && order.exists(
              alloc.line_addr
          ) && order[alloc.line_addr].size() == 1 && $urandom_range(
              1
          ) == 0) begin
        pick = int'(order[alloc.line_addr][0]);
        if (state[pick] == RUNNING && cycle - since[pick] >= 2) begin
          tb_end_valid = 1'b1;
          tb_end_trk   = trk_t'(pick);
        end
      end
      if ($urandom_range(99) < 5) begin
        candidates.delete();
        for (int t = 0; t < BI_BASE; t++) begin
          if (state[t] == RUNNING && !restored_once[t] && !(tb_end_valid && int'(tb_end_trk) == t)) begin
            candidates.push_back(trk_t'(t));
          end
        end
        if (candidates.size() > 0) begin
          tb_restore_valid = 1'b1;
          tb_restore_trk   = candidates[$urandom_range(candidates.size()-1)];
        end
      end
    end
  end

  // CHECKER AND MODEL UPDATE
  // Values read here are the ones the DUT samples at this edge.
  always @(posedge clk) begin
    if (rst_n) begin
      bit             any_alloc;
      bit             any_bi_free;
      hn_cam_result_t cam_expected;
      int             new_pends;
      int             new_pend_trk;
      int             old_pends;
      bit             error_pending_before;

      if ($test$plusargs("trace")) begin
        $display(
            "%0d h1 %0d %h alloc %0d t%0d %h err%0d lookup %0d t%0d rdy %0d res %0d t%0d w%0d v%0d end %0d t%0d free %h",
            cycle, h1_valid, h1_line, alloc.valid, alloc.trk, alloc.line_addr,
            alloc.decode_error | alloc.node_error, lookup.valid, lookup.trk, lookup_ready,
            result.valid, result.trk, result.wait_way, result.victim, tb_end_valid, tb_end_trk,
            trk_free[TRACKERS-1:0]);
      end

      // Pools and CAM answers
      any_alloc   = 1'b0;
      any_bi_free = 1'b0;
      for (int t = 0; t < MAX_TRACKERS; t++) begin
        automatic bit free_expected = t < TRACKERS && state[t] == FREE;
        if (trk_free[t] != free_expected) fail($sformatf("trk_free[%0d] is %0d", t, trk_free[t]));
        if (t < TRACKERS && state[t] != FREE) any_alloc = 1'b1;
        if (t >= BI_BASE && t < TRACKERS && state[t] == FREE) any_bi_free = 1'b1;
      end
      if (busy != any_alloc) fail("busy_o");
      if (bi_avail != any_bi_free) fail("bi_avail_o");
      if (bi_avail && (int'(bi_trk) < BI_BASE || int'(bi_trk) >= TRACKERS || state[int'(bi_trk)] != FREE)) begin
        fail($sformatf("bi_trk_o %0d is not a free BI tracker", bi_trk));
      end

      cam_expected = '0;
      if (order.exists(srsp_line) && order[srsp_line].size() > 0) begin
        cam_expected.hit = 1'b1;
        cam_expected.trk = order[srsp_line][0];
      end
      if (srsp_cam != cam_expected) begin
        fail($sformatf(
             "srsp_cam_o %0d/%0d, expected %0d/%0d",
             srsp_cam.hit,
             srsp_cam.trk,
             cam_expected.hit,
             cam_expected.trk
             ));
      end

      if (query_valid) begin
        if (line_busy != line_busy_model(query_line)) fail("victim_line_busy_o");
        if (line_busy) n_busy_hits++;
      end

      // Lookup offered
      if (lookup.valid) begin
        automatic int t = int'(lookup.trk);
        if (t >= TRACKERS || !(state[t] == PEND || state[t] == RESTORE_PEND)) begin
          fail($sformatf("lookup of tracker %0d, which waits for none", t));
        end else begin
          automatic hn_op_e op_expected = state[t] == RESTORE_PEND ? OP_RESTORE : m_op[t];
          if (lookup.op != op_expected || lookup.node != m_node[t] || lookup.line_addr != m_line[t]) begin
            fail($sformatf("lookup fields of tracker %0d", t));
          end
          if (order[m_line[t]][0] != trk_t'(t))
            fail($sformatf("lookup of tracker %0d, not active", t));
        end
      end
      if (expect_lookup >= 0) begin
        n_fast_checks++;
        if (expect_is_next) n_fast_next++;
        if (!lookup.valid || int'(lookup.trk) != expect_lookup) begin
          fail($sformatf("tracker %0d not offered in the cycle after it started", expect_lookup));
        end
      end
      expect_lookup = -1;

      // Error start, in the cycle after H2 when the line is free
      if (u_dut.error_start.valid) begin
        automatic int t = int'(u_dut.error_start.trk);
        n_error_starts++;
        if (t >= TRACKERS || state[t] != ERR_PEND) begin
          fail($sformatf("error start of tracker %0d, which waits for none", t));
        end else begin
          state[t] = ERRORED;
          since[t] = cycle;
        end
      end
      if (expect_error_start >= 0 && !(u_dut.error_start.valid
                                       && int'(u_dut.error_start.trk) == expect_error_start)) begin
        fail($sformatf("error tracker %0d not started in the cycle after H2", expect_error_start));
      end
      expect_error_start = -1;

      // Result routing
      if (u_dut.flow_result.valid != (result.valid && !result.wait_way
                                      && state[int'(result.trk)] == IN_LOOKUP)) begin
        fail("result_i to the flow");
      end
      if (u_dut.restored.valid != (result.valid && state[int'(result.trk)] == IN_RESTORE)
          || (u_dut.restored.valid && u_dut.restored.trk != result.trk)) begin
        fail("restored_i");
      end

      for (int t = 0; t < TRACKERS; t++) begin
        if ((state[t] == PEND || state[t] == RESTORE_PEND || state[t] == ERR_PEND)
            && cycle - since[t] > PEND_LIMIT) begin
          fail($sformatf("tracker %0d never looked up", t));
          since[t] = cycle;
        end
      end

      old_pends = 0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (state[t] == PEND || state[t] == RESTORE_PEND) old_pends++;
      end
      if (lookup.valid && !lookup_ready) old_pends++;
      if (lookup.valid && lookup_ready) old_pends--;
      new_pends = 0;
      new_pend_trk = -1;

      // Lookup taken
      if (lookup.valid && lookup_ready) begin
        automatic int t = int'(lookup.trk);
        n_lookups++;
        in_flight.push_back('{due: cycle + RESULT_DELAY, trk: lookup.trk,
                            restore: state[t] == RESTORE_PEND});
        state[t] = state[t] == RESTORE_PEND ? IN_RESTORE : IN_LOOKUP;
        since[t] = cycle;
      end

      // Result
      if (result.valid) begin
        automatic int t = int'(result.trk);
        if (state[t] == IN_RESTORE) begin
          state[t] = RUNNING;
        end else if (result.wait_way) begin
          state[t] = WAITING;
          waiters.push_back(result.trk);
          n_waits++;
        end else begin
          state[t] = RUNNING;
          if (result.victim) begin
            automatic int b = int'(result.bi_trk);
            n_victims++;
            if (order.exists(result.victim_line) && order[result.victim_line].size() > 0) begin
              fail("victim line has a tracker");
            end
            state[b]  = RUNNING;
            m_line[b] = result.victim_line;
            m_op[b]   = OP_BACK_INVAL;
            m_node[b] = '0;
            since[b]  = cycle;
            order[result.victim_line].push_back(trk_t'(b));
          end
        end
        since[t] = cycle;
      end

      // End
      if (tb_end_valid) begin
        automatic int t = int'(tb_end_trk);
        n_ends++;
        begin
          automatic line_addr_t line = m_line[t];
          if (order[line][0] != tb_end_trk) fail($sformatf("end of tracker %0d, not active", t));
          void'(order[line].pop_front());
          if (order[line].size() > 0) begin
            automatic int n = int'(order[line][0]);
            if (state[n] == ERR_CHAINED) begin
              state[n] = ERR_PEND;
            end else begin
              state[n] = PEND;
              new_pends++;
              new_pend_trk = n;
              new_pend_is_next = 1'b1;
            end
            since[n] = cycle;
          end
          // Error trackers hold no way and wake nobody
          for (int w = 0; w < waiters.size() && state[t] != ERRORED; w++) begin
            if (t >= BI_BASE || set_of(m_line[int'(waiters[w])]) == set_of(line)) begin
              state[int'(waiters[w])] = PEND;
              since[int'(waiters[w])] = cycle;
              waiters.delete(w);
              n_wakes++;
              new_pends += 2;  // a woken waiter takes a cycle longer
              break;
            end
          end
        end
        state[t] = FREE;
      end

      // H2 allocation
      if (alloc.valid) begin
        automatic int t = int'(alloc.trk);
        n_alloc++;
        if (state[t] != FREE) fail($sformatf("bench allocated busy tracker %0d", t));
        m_line[t] = alloc.line_addr;
        m_op[t] = alloc.op;
        m_node[t] = alloc.node;
        since[t] = cycle;
        restored_once[t] = 1'b0;
        if (order.exists(
                alloc.line_addr
            ) && order[alloc.line_addr].size() == 0 && tb_end_valid &&
                m_line[int'(tb_end_trk)] == alloc.line_addr) begin
          n_chain_on_ending++;
        end
        order[alloc.line_addr].push_back(alloc.trk);
        if (alloc.decode_error || alloc.node_error) begin
          error_pending_before = 1'b0;
          for (int u = 0; u < TRACKERS; u++) begin
            if (state[u] == ERR_PEND) error_pending_before = 1'b1;
          end
          n_error_alloc++;
          if (order[alloc.line_addr].size() == 1) begin
            state[t] = ERR_PEND;
            if (!error_pending_before) expect_error_start = t;
          end else begin
            state[t] = ERR_CHAINED;
          end
        end else if (order[alloc.line_addr].size() == 1) begin
          state[t] = PEND;
          new_pends++;
          new_pend_trk = t;
          new_pend_is_next = 1'b0;
        end else begin
          state[t] = CHAINED;
          n_chained++;
        end
      end

      // RESTORE request
      if (tb_restore_valid) begin
        state[int'(tb_restore_trk)] = RESTORE_PEND;
        since[int'(tb_restore_trk)] = cycle;
        restored_once[int'(tb_restore_trk)] = 1'b1;
        n_restores++;
        new_pends += 2;
      end

      // With nothing else waiting, a tracker started here is offered in the next cycle.
      if (new_pends == 1 && old_pends == 0) begin
        expect_lookup  = new_pend_trk;
        expect_is_next = new_pend_is_next;
      end

      cycle++;
    end
  end

  // SEQUENCE
  initial begin
    bit drained;
    process::self().srandom(SEED);
    for (int k = 0; k < POOL_LINES; k++) begin
      // Five sets only, so that waiters meet ends of their own set
      automatic logic [63:0] bits = {$urandom, $urandom};
      pool[k] = bits[LINE_ADDR_W-1:0];
      pool[k][SET_W-1:0] = (SET_W)'(k % 5);
    end
    for (int t = 0; t < TRACKERS; t++) begin
      state[t] = FREE;
      restored_once[t] = 1'b0;
      since[t] = 0;
      m_line[t] = '0;
      m_op[t] = OP_READ_SHARED;
      m_node[t] = '0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);

    traffic = 1'b0;
    drained = 1'b0;
    for (int k = 0; k < DRAIN_LIMIT && !drained; k++) begin
      @(posedge clk);
      drained = 1'b1;
      for (int t = 0; t < TRACKERS; t++) begin
        if (state[t] != FREE) drained = 1'b0;
      end
    end
    repeat (4) @(posedge clk);
    if (!drained) begin
      fail("trackers still busy after the drain");
      for (int t = 0; t < TRACKERS; t++) begin
        if (state[t] != FREE) $display("  tracker %0d %s line %h", t, state[t].name(), m_line[t]);
      end
    end
    if (busy) fail("busy_o after the drain");

    $display(
        "allocs %0d (errors %0d, chained %0d, on an ending tail %0d), lookups %0d, waits %0d, wakes %0d",
        n_alloc, n_error_alloc, n_chained, n_chain_on_ending, n_lookups, n_waits, n_wakes);
    $display("victims %0d, restores %0d, error starts %0d, ends %0d, busy lines seen %0d",
             n_victims, n_restores, n_error_starts, n_ends, n_busy_hits);
    $display("next-cycle lookup checks %0d, %0d of them on a chain next", n_fast_checks,
             n_fast_next);
    if (n_chain_on_ending == 0 || n_wakes == 0 || n_victims == 0 || n_restores == 0
        || n_fast_next == 0 || n_fast_checks == n_fast_next || n_error_starts != n_error_alloc) begin
      fail("a case was never reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED hn_tracker_unit");
    end else begin
      $display("TEST FAILED hn_tracker_unit: %0d errors", errors);
    end
    $finish;
  end

endmodule
