// Tracker records, pools, line CAM, chains, lookup start and wait queue of the home node.
module amu_hn_tracker
  import amu_hn_pkg::*;
#(
    // The top-level sizes shadow the package defaults on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned REQ_TRACKERS = amu_hn_pkg::REQ_TRACKERS,
    parameter int unsigned WB_TRACKERS = amu_hn_pkg::WB_TRACKERS,
    parameter int unsigned BI_TRACKERS = amu_hn_pkg::BI_TRACKERS,
    parameter int unsigned SF_SETS = amu_hn_pkg::SF_SETS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned SET_W = $clog2(SF_SETS)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // INGRESS
    output logic           [MAX_TRACKERS-1:0] trk_free_o,
    input  logic                              h1_valid_i,
    input  line_addr_t                        h1_line_i,
    input  hn_alloc_t                         alloc_i,
    input  logic                              retry_valid_i,
    input  hn_rsp_flit_t                      retry_flit_i,
    output logic                              retry_ready_o,
    // SNOOP FILTER
    output hn_lookup_t                        lookup_o,
    input  logic                              lookup_ready_i,
    input  hn_sf_result_t                     result_i,
    output logic                              bi_avail_o,
    output trk_t                              bi_trk_o,
    input  logic                              victim_query_valid_i,
    input  line_addr_t                        victim_query_line_i,
    output logic                              victim_line_busy_o,
    // SNOOP UNIT
    output hn_fanout_t                        fanout_o,
    input  logic                              fanout_ready_i,
    input  line_addr_t                        srsp_cam_line_i,
    output hn_cam_result_t                    srsp_cam_o,
    input  hn_snp_done_t                      snp_done_i,
    input  hn_gack_t                          gack_i,
    // MEMORY AND LINE BUFFER
    output hn_mrd_req_t                       mrd_o,
    input  logic                              mrd_ready_i,
    input  hn_mem_done_t                      mem_done_i,
    input  logic                              slot_avail_i,
    input  slot_t                             slot_free_i,
    output hn_slot_take_t                     slot_take_o,
    output hn_buf_rd_t                        buf_rd_o,
    input  logic                              gnt_credit_ok_i,
    input  logic                              mwr_credit_ok_i,
    // RSP CHANNEL
    input  logic                              rsp_credit_ok_i,
    output logic                              rsp_send_o,
    output logic                              rsp_valid_o,
    output hn_rsp_flit_t                      rsp_flit_o,
    output logic                              busy_o,
    output hn_err_evt_t                       err_o
);

  `include "amu_assert.svh"

  localparam int unsigned TRACKERS = REQ_TRACKERS + WB_TRACKERS + BI_TRACKERS;
  localparam int unsigned BI_BASE = REQ_TRACKERS + WB_TRACKERS;

  typedef logic [TRACKERS-1:0] trk_vec_t;

  function automatic trk_vec_t trk_bit(input logic valid, input trk_t trk);
    return valid ? (TRACKERS)'(1) << trk : '0;
  endfunction

  function automatic logic has(input trk_vec_t vec, input trk_t trk);
    return |(vec & trk_bit(1'b1, trk));
  endfunction

  function automatic trk_t encode(input trk_vec_t onehot);
    trk_t result;
    result = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      result = result | (onehot[t] ? trk_t'(t) : '0);
    end
    return result;
  endfunction

  // FLOW EVENTS
  hn_trk_evt_t                  error_start;
  hn_trk_evt_t                  restore_req;
  hn_trk_evt_t                  restored;
  hn_trk_evt_t                  flow_end;
  hn_sf_result_t                flow_result;

  // CHAINS AND POOLS
  trk_vec_t                     alloc;
  // Only the BI pool is picked from the next state.
  /* verilator lint_off UNUSEDSIGNAL */
  trk_vec_t                     alloc_next;
  /* verilator lint_on UNUSEDSIGNAL */
  trk_vec_t                     tail;
  trk_vec_t                     active;
  trk_t          [TRACKERS-1:0] next_trk;
  logic                         start;
  logic                         activate;
  trk_t                         activate_trk;
  logic                         bi_valid;
  trk_vec_t                     h1_hit;

  trk_vec_t                     start_bit;
  trk_vec_t                     next_bit;

  assign bi_valid  = result_i.valid && !result_i.wait_way && result_i.victim;
  assign start_bit = trk_bit(start, alloc_i.trk);
  assign next_bit  = trk_bit(activate, activate_trk);

  amu_hn_chain #(
      .TRACKERS(TRACKERS)
  ) u_chain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .h1_valid_i    (h1_valid_i),
      .h1_line_i     (h1_line_i),
      .h1_hit_i      (h1_hit),
      .alloc_valid_i (alloc_i.valid),
      .alloc_trk_i   (alloc_i.trk),
      .alloc_line_i  (alloc_i.line_addr),
      .start_o       (start),
      .bi_valid_i    (bi_valid),
      .bi_trk_i      (result_i.bi_trk),
      .bi_line_i     (result_i.victim_line),
      .end_valid_i   (flow_end.valid),
      .end_trk_i     (flow_end.trk),
      .activate_o    (activate),
      .activate_trk_o(activate_trk),
      .alloc_o       (alloc),
      .alloc_next_o  (alloc_next),
      .tail_o        (tail),
      .active_o      (active),
      .next_o        (next_trk)
  );

  // LINE CAM
  line_addr_t [TRACKERS-1:0] line;
  trk_vec_t                  srsp_hit;
  trk_vec_t                  victim_hit;

  amu_hn_cam #(
      .TRACKERS(TRACKERS)
  ) u_cam (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_we_i   (trk_bit(alloc_i.valid, alloc_i.trk)),
      .alloc_line_i (alloc_i.line_addr),
      .bi_we_i      (trk_bit(bi_valid, result_i.bi_trk)),
      .bi_line_i    (result_i.victim_line),
      .line_o       (line),
      .tail_i       (tail),
      .h1_line_i    (h1_line_i),
      .h1_hit_o     (h1_hit),
      .active_i     (active),
      .srsp_line_i  (srsp_cam_line_i),
      .srsp_hit_o   (srsp_hit),
      .alloc_i      (alloc),
      .victim_line_i(victim_query_line_i),
      .victim_hit_o (victim_hit)
  );

  assign srsp_cam_o.hit = |srsp_hit;
  assign srsp_cam_o.trk = encode(srsp_hit);

  // RECORDS
  // Record fields are qualified by the allocated bit and are not reset.
  hn_op_e op_q   [TRACKERS];
  node_t  node_q [TRACKERS];
  id_t    id_q   [TRACKERS];

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (alloc_i.valid && alloc_i.trk == trk_t'(t)) begin
        op_q[t]   <= alloc_i.op;
        node_q[t] <= alloc_i.node;
        id_q[t]   <= alloc_i.id;
      end else if (bi_valid && result_i.bi_trk == trk_t'(t)) begin
        op_q[t]   <= OP_BACK_INVAL;
        node_q[t] <= '0;
        id_q[t]   <= '0;
      end
    end
  end

  hn_rec_t rec[MAX_TRACKERS];

  always_comb begin
    for (int t = 0; t < MAX_TRACKERS; t++) begin
      rec[t] = '0;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      rec[t].op        = op_q[t];
      rec[t].node      = node_q[t];
      rec[t].id        = id_q[t];
      rec[t].line_addr = line[t];
    end
  end

  // POOL STATUS
  // The BI pick is made from the next state, so a BI tracker taken by a
  // victim in this cycle is not offered again in the next.
  logic [BI_TRACKERS-1:0] free_bi;
  logic                   bi_avail_q;
  trk_t                   bi_trk_q;
  trk_t                   bi_trk_d;

  assign free_bi = ~alloc_next[BI_BASE+:BI_TRACKERS];

  always_comb begin
    bi_trk_d = trk_t'(BI_BASE);
    for (int b = BI_TRACKERS - 1; b >= 0; b--) begin
      if (free_bi[b]) begin
        bi_trk_d = trk_t'(BI_BASE + b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_avail_q <= 1'b1;
      bi_trk_q   <= trk_t'(BI_BASE);
    end else begin
      bi_avail_q <= |free_bi;
      bi_trk_q   <= bi_trk_d;
    end
  end

  assign bi_avail_o = bi_avail_q;
  assign bi_trk_o   = bi_trk_q;

  trk_vec_t free;

  assign free = ~alloc;
  assign trk_free_o = (MAX_TRACKERS)'(free);
  assign busy_o = |alloc;

  // ERROR ALLOCATIONS
  // An error allocation joins its line's chain like any other, so that its
  // GrantAck finds it through the CAM and the line waits for that GrantAck.
  // It starts through the flow instead of a lookup when it becomes active.
  trk_vec_t error_q;
  trk_vec_t error_new;
  trk_vec_t error_pend_q;
  trk_vec_t error_pick;
  /* verilator lint_off UNUSEDSIGNAL */
  trk_vec_t error_pick_upto;  // not needed for a plain pick
  /* verilator lint_on UNUSEDSIGNAL */

  assign error_new = trk_bit(
      alloc_i.valid && (alloc_i.decode_error || alloc_i.node_error), alloc_i.trk
  );

  amu_hn_lowest_one #(
      .WIDTH(TRACKERS)
  ) u_error_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vec_i   (error_pend_q),
      .lowest_o(error_pick),
      .upto_o  (error_pick_upto)
  );

  assign error_start.valid = |error_pick;
  assign error_start.trk   = encode(error_pick);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q      <= '0;
      error_pend_q <= '0;
    end else begin
      error_q <= (error_q & ~trk_bit(flow_end.valid, flow_end.trk)) | error_new;
      error_pend_q <= (error_pend_q & ~error_pick) | (start_bit & error_new) | (next_bit & error_q);
    end
  end

  // VICTIM CHECK
  // A request in H1 for the victim chains behind its BI tracker through the
  // H1 compare. Counting it here as well can hang the set, because that
  // request may be Retried and then no end of the set wakes the lookup.
  assign victim_line_busy_o = victim_query_valid_i && ((|victim_hit)
      || (alloc_i.valid && alloc_i.line_addr == victim_query_line_i));

  // RESULTS
  trk_vec_t             result_bit;
  trk_vec_t             lookup_busy_q;  // lookup accepted, result not yet back
  trk_vec_t             restore_busy_q;  // RESTORE lookup accepted, result not yet back
  logic                 result_restore;
  logic                 result_wait;
  logic     [SET_W-1:0] result_set;

  assign result_bit = trk_bit(result_i.valid, result_i.trk);
  assign result_restore = |(result_bit & restore_busy_q);
  assign result_wait = result_i.valid && result_i.wait_way && !result_restore;

  always_comb begin
    flow_result       = result_i;
    flow_result.valid = result_i.valid && !result_i.wait_way && !result_restore;
    result_set        = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      result_set = result_set | (result_bit[t] ? line[t][SET_W-1:0] : '0);
    end
  end

  assign restored.valid = result_restore;
  assign restored.trk   = result_i.trk;

  // WAIT QUEUE
  // The filter asks its victim query in the result's own cycle, so a tracker
  // ending in that cycle is the only end the waiter missed. Its wake is
  // registered and reaches the queue a cycle later, after the push. Error
  // trackers hold no way and wake nobody.
  logic             wake_q;
  logic             wake_any_q;
  trk_t             wake_trk_q;
  logic [SET_W-1:0] wake_set;
  logic             woken;
  trk_t             woken_trk;
  logic             wait_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q     <= 1'b0;
      wake_any_q <= 1'b0;
      wake_trk_q <= '0;
    end else begin
      wake_q     <= flow_end.valid && !has(error_q, flow_end.trk);
      wake_any_q <= flow_end.trk >= trk_t'(BI_BASE);
      wake_trk_q <= flow_end.trk;
    end
  end

  // The set is read a cycle after the end. The line is still intact then,
  // because a freed tracker is written again at the end of that cycle at
  // the earliest (a BI tracker taken by a victim).
  always_comb begin
    wake_set = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      wake_set = wake_set | (wake_trk_q == trk_t'(t) ? line[t][SET_W-1:0] : '0);
    end
  end

  amu_hn_wait_queue #(
      .ENTRIES(REQ_TRACKERS),
      .SET_W  (SET_W)
  ) u_wait_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (result_wait),
      .push_trk_i (result_i.trk),
      .push_set_i (result_set),
      .wake_i     (wake_q),
      .wake_any_i (wake_any_q),
      .wake_set_i (wake_set),
      .woken_o    (woken),
      .woken_trk_o(woken_trk),
      .full_o     (wait_full)
  );

  // LOOKUP START
  logic     pick_valid;
  trk_vec_t pick;
  logic     pick_restore;
  trk_vec_t pending;
  logic     lookup_take;
  trk_t     pick_trk;

  amu_hn_lookup_queue #(
      .TRACKERS(TRACKERS)
  ) u_lookup_queue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .new_i    (start_bit & ~error_new),
      .urgent_i ((next_bit & ~error_q) | trk_bit(woken, woken_trk)),
      .restore_i(trk_bit(restore_req.valid, restore_req.trk)),
      .valid_o  (pick_valid),
      .pick_o   (pick),
      .restore_o(pick_restore),
      .ready_i  (lookup_ready_i),
      .pending_o(pending)
  );

  assign pick_trk = encode(pick);

  hn_rec_t picked;

  always_comb begin
    picked = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      picked = picked | (pick[t] ? rec[t] : '0);
    end
    lookup_o           = '0;
    lookup_o.valid     = pick_valid;
    lookup_o.trk       = pick_trk;
    lookup_o.op        = pick_restore ? OP_RESTORE : picked.op;
    lookup_o.node      = picked.node;
    lookup_o.line_addr = picked.line_addr;
  end

  assign lookup_take = pick_valid && lookup_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_busy_q  <= '0;
      restore_busy_q <= '0;
    end else begin
      lookup_busy_q  <= (lookup_busy_q & ~result_bit) | (lookup_take && !pick_restore ? pick : '0);
      restore_busy_q <= (restore_busy_q & ~result_bit) | (lookup_take && pick_restore ? pick : '0);
    end
  end

  // FLOWS
  amu_hn_flow #(
      .REQ_TRACKERS(REQ_TRACKERS),
      .WB_TRACKERS (WB_TRACKERS),
      .BI_TRACKERS (BI_TRACKERS)
  ) u_flow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_i          (rec),
      .result_i       (flow_result),
      .error_start_i  (error_start),
      .restore_o      (restore_req),
      .restore_ready_i(1'b1),
      .restored_i     (restored),
      .end_o          (flow_end),
      .retry_valid_i  (retry_valid_i),
      .retry_flit_i   (retry_flit_i),
      .retry_ready_o  (retry_ready_o),
      .fanout_o       (fanout_o),
      .fanout_ready_i (fanout_ready_i),
      .snp_done_i     (snp_done_i),
      .gack_i         (gack_i),
      .mrd_o          (mrd_o),
      .mrd_ready_i    (mrd_ready_i),
      .mem_done_i     (mem_done_i),
      .slot_avail_i   (slot_avail_i),
      .slot_free_i    (slot_free_i),
      .slot_take_o    (slot_take_o),
      .buf_rd_o       (buf_rd_o),
      .gnt_credit_ok_i(gnt_credit_ok_i),
      .mwr_credit_ok_i(mwr_credit_ok_i),
      .rsp_credit_ok_i(rsp_credit_ok_i),
      .rsp_send_o     (rsp_send_o),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_flit_o     (rsp_flit_o),
      .err_o          (err_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  trk_vec_t waiting_q;
  trk_vec_t next_same_line;
  logic     two_active;
  logic     victim_queried;

  assign victim_queried = victim_query_valid_i && !victim_line_busy_o
      && victim_query_line_i == result_i.victim_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= (waiting_q & ~trk_bit(woken, woken_trk)) | trk_bit(result_wait, result_i.trk);
    end
  end

  always_comb begin
    two_active = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      for (int u = t + 1; u < TRACKERS; u++) begin
        two_active = two_active || (active[t] && active[u] && line[t] == line[u]);
      end
      next_same_line[t] = !alloc[t] || tail[t];
      for (int u = 0; u < TRACKERS; u++) begin
        next_same_line[t] = next_same_line[t] || (next_trk[t] == trk_t'(u) && line[u] == line[t]);
      end
    end
  end

  `AMU_ASSERT(OneActivePerLine, !two_active)
  `AMU_ASSERT(ChainNextSameLine, &next_same_line)
  `AMU_ASSERT(
      FreeNotQueued,
      ((pending | waiting_q | lookup_busy_q | restore_busy_q | error_pend_q) & ~alloc) == '0)
  `AMU_ASSERT(LookupHeld, lookup_o.valid && !lookup_ready_i |=> lookup_o.valid && $stable(lookup_o))
  `AMU_ASSERT(LookupOfActive, lookup_o.valid |-> has(active, lookup_o.trk))
  `AMU_ASSERT(OneLookupAtATime, ((pending | waiting_q) & (lookup_busy_q | restore_busy_q)) == '0)
  `AMU_ASSERT(ResultHasLookup,
              result_i.valid |-> (|(result_bit & (lookup_busy_q | restore_busy_q))))
  `AMU_ASSERT(RestoreTakesNoWay, result_restore |-> !result_i.wait_way && !result_i.victim)
  `AMU_ASSERT(WaiterIsRequest, result_wait |-> result_i.trk < trk_t'(REQ_TRACKERS))
  `AMU_ASSERT(WaitQueueRoom, result_wait |-> !wait_full)
  `AMU_ASSERT(AllocFromPools, alloc_i.valid |-> alloc_i.trk < trk_t'(BI_BASE))
  `AMU_ASSERT(VictimToBiPool,
              bi_valid |-> result_i.bi_trk >= trk_t'(BI_BASE) && result_i.bi_trk < trk_t'(TRACKERS))
  `AMU_ASSERT(VictimQueriedInResultCycle, bi_valid |-> victim_queried)
  `AMU_ASSERT(RestoreOfActive, restore_req.valid |-> has(active, restore_req.trk))
  `AMU_ASSERT_KNOWN(LookupValidKnown, lookup_o.valid)
  `AMU_ASSERT_KNOWN(EndKnown, flow_end.valid)

  `AMU_COVER(WaiterWoken, woken)
  `AMU_COVER(RestoreLookup, lookup_take && pick_restore)
`endif

endmodule
