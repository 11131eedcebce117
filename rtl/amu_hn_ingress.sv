// REQ and WB arbitration, decode, tracker allocation, Retry and the reservation queue.
module amu_hn_ingress
  import amu_hn_pkg::*;
#(
    // The package defaults are named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned REQ_TRACKERS  = amu_hn_pkg::REQ_TRACKERS,
    parameter int unsigned WB_TRACKERS   = amu_hn_pkg::WB_TRACKERS,
    parameter int unsigned BI_TRACKERS   = amu_hn_pkg::BI_TRACKERS,
    parameter int unsigned RESERVE_SLOTS = amu_hn_pkg::RESERVE_SLOTS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // FRONT FIFO HEADS
    input  logic                                 req_head_valid_i,
    input  hn_req_flit_t                         req_head_i,
    output logic                                 req_pop_o,
    input  logic                                 wb_head_valid_i,
    input  hn_wb_flit_t                          wb_head_i,
    output logic                                 wb_pop_o,
    // CONFIGURATION
    input  node_vec_t                            node_mask_i,
    input  logic         [RESERVE_TIMEOUT_W-1:0] reserve_timeout_i,
    // TRACKER
    input  logic         [     MAX_TRACKERS-1:0] trk_free_i,
    output logic                                 h1_valid_o,
    output line_addr_t                           h1_line_o,
    output hn_alloc_t                            alloc_o,
    output logic                                 retry_valid_o,
    output hn_rsp_flit_t                         retry_flit_o,
    input  logic                                 retry_ready_i,
    // LINE BUFFER
    output hn_wb_wr_t                            wb_wr_o,
    // EVENTS
    output hn_cnt_evt_t                          cnt_o,
    output hn_err_evt_t                          err_o
);

  `include "amu_assert.svh"

  localparam int unsigned TRACKERS = REQ_TRACKERS + WB_TRACKERS + BI_TRACKERS;
  localparam int unsigned WB_BASE = REQ_TRACKERS;
  localparam int unsigned FREE_COUNT_W = $clog2(REQ_TRACKERS + 1);
  localparam int unsigned REQ_TREE = 1 << $clog2(REQ_TRACKERS);
  localparam int unsigned SLOT_COUNT_W = $clog2(RESERVE_SLOTS + 1);
  localparam int unsigned COMPARE_W = (FREE_COUNT_W > SLOT_COUNT_W) ? FREE_COUNT_W + 1
                                                                    : SLOT_COUNT_W + 1;
  localparam int unsigned RETRY_DEPTH = 2;

  typedef logic [FREE_COUNT_W-1:0] free_count_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;
  typedef logic [RESERVE_TIMEOUT_W-1:0] timer_t;
  typedef logic [COMPARE_W-1:0] compare_t;

  typedef struct packed {
    logic   valid;
    logic   granted;
    node_t  node;
    timer_t timer;    // cycles left of a granted reservation
  } reserve_t;

  // Positions at or below the lowest set bit, by a tree of any-bits.
  function automatic logic [MAX_TRACKERS-1:0] up_to_lowest(logic [MAX_TRACKERS-1:0] vec,
                                                           int unsigned width);
    logic [2*MAX_TRACKERS-1:1] any;
    logic [2*MAX_TRACKERS-1:1] enable;
    logic [  MAX_TRACKERS-1:0] result;
    for (int k = 0; k < MAX_TRACKERS; k++) begin
      any[MAX_TRACKERS+k] = (k < int'(width)) ? vec[k] : 1'b0;
    end
    for (int k = MAX_TRACKERS - 1; k >= 1; k--) begin
      any[k] = any[2*k] | any[2*k+1];
    end
    enable[1] = 1'b1;
    for (int k = 1; k < MAX_TRACKERS; k++) begin
      enable[2*k]   = enable[k];
      enable[2*k+1] = enable[k] & !any[2*k];
    end
    for (int k = 0; k < MAX_TRACKERS; k++) begin
      result[k] = enable[MAX_TRACKERS+k];
    end
    return result;
  endfunction

  // Each index bit is an OR tree over the positions that have it set.
  function automatic trk_t encode(logic [MAX_TRACKERS-1:0] onehot);
    trk_t index;
    logic [MAX_TRACKERS-1:0] has_bit;
    for (int b = 0; b < TRK_W; b++) begin
      for (int k = 0; k < MAX_TRACKERS; k++) begin
        has_bit[k] = k[b];
      end
      index[b] = (onehot & has_bit) != '0;
    end
    return index;
  endfunction

  // Adder tree, so the count stays log-depth
  function automatic free_count_t count_ones(logic [REQ_TRACKERS-1:0] vec);
    free_count_t sum[2*REQ_TREE];
    for (int k = 0; k < REQ_TREE; k++) begin
      sum[REQ_TREE+k] = (k < REQ_TRACKERS) ? free_count_t'(vec[k]) : '0;
    end
    for (int k = REQ_TREE - 1; k >= 1; k--) begin
      sum[k] = sum[2*k] + sum[2*k+1];
    end
    return sum[1];
  endfunction

  // FREE TRACKERS
  // The tracker allocated in H2 still shows free this cycle, so it is masked.
  logic        [REQ_TRACKERS-1:0] h2_req_mask_q;
  logic        [ WB_TRACKERS-1:0] h2_wb_mask_q;
  logic        [REQ_TRACKERS-1:0] req_free;
  logic        [ WB_TRACKERS-1:0] wb_free;
  logic        [MAX_TRACKERS-1:0] req_pick_onehot;
  logic        [MAX_TRACKERS-1:0] wb_pick_onehot;
  trk_t                           req_pick;
  trk_t                           wb_pick;
  free_count_t                    free_last_q;  // free REQ trackers of the last cycle
  logic                           h2_req_q;

  assign req_free = trk_free_i[REQ_TRACKERS-1:0] & ~h2_req_mask_q;
  assign wb_free = trk_free_i[WB_BASE+:WB_TRACKERS] & ~h2_wb_mask_q;

  assign req_pick_onehot = MAX_TRACKERS'(req_free) & up_to_lowest(
      MAX_TRACKERS'(req_free), REQ_TRACKERS
  );
  assign wb_pick_onehot = MAX_TRACKERS'(wb_free) & up_to_lowest(
      MAX_TRACKERS'(wb_free), WB_TRACKERS
  );
  assign req_pick = encode(req_pick_onehot);
  assign wb_pick = encode(wb_pick_onehot) + trk_t'(WB_BASE);

  // H1 ARBITRATION
  // Kept short, since the tracker's CAM searches h1_line_o in this cycle. A
  // REQ waits while the Retry queue is full, whether or not it would retry.
  logic retry_room;
  logic req_can_go;
  logic wb_can_go;
  logic take_req;
  logic take_wb;
  logic prefer_wb_q;

  assign req_can_go = req_head_valid_i && retry_room;
  assign wb_can_go = wb_head_valid_i && wb_free != '0;
  assign take_wb = wb_can_go && (!req_can_go || prefer_wb_q);
  assign take_req = req_can_go && !take_wb;

  assign req_pop_o = take_req;
  assign wb_pop_o = take_wb;
  assign h1_valid_o = take_req || take_wb;
  assign h1_line_o = take_wb ? wb_head_i.line_addr : req_head_i.line_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_wb_q <= 1'b0;
    end else if (take_req || take_wb) begin
      prefer_wb_q <= take_req;
    end
  end

  // H1 DECODE
  logic req_unknown;
  logic req_node_error;
  logic wb_unknown;
  logic wb_has_data;

  assign req_unknown = req_head_i.opcode == 2'd3;
  assign req_node_error = (req_head_i.opcode == REQ_READ_SHARED
                           || req_head_i.opcode == REQ_READ_UNIQUE)
                          && !node_mask_i[req_head_i.node];
  assign wb_unknown = wb_head_i.kind == 2'd3;
  assign wb_has_data = wb_head_i.kind == WB_WRITE_BACK || wb_head_i.kind == WB_WRITE_UNIQUE;

  // RESERVATION CHECK
  // A REQ tracker freed while a queued node waits is reserved for the oldest
  // waiting node at once, so the check already counts it in this cycle.
  reserve_t    [RESERVE_SLOTS-1:0] slot_q;
  slot_count_t                     reserved_q;
  logic        [ REQ_TRACKERS-1:0] free_before_q;
  logic                            req_freed;
  logic        [RESERVE_SLOTS-1:0] waiting;
  logic        [RESERVE_SLOTS-1:0] grant_onehot;
  logic                            grant_now;
  logic        [RESERVE_SLOTS-1:0] node_queued;
  logic        [RESERVE_SLOTS-1:0] node_reserved;
  logic                            has_reservation;
  logic                            may_take;
  logic                            req_alloc;
  logic                            req_retry;
  logic                            wb_alloc;

  assign req_freed = (trk_free_i[REQ_TRACKERS-1:0] & ~free_before_q) != '0;

  always_comb begin
    for (int s = 0; s < RESERVE_SLOTS; s++) begin
      waiting[s] = slot_q[s].valid && !slot_q[s].granted;
      node_queued[s] = slot_q[s].valid && slot_q[s].node == req_head_i.node;
    end
  end

  assign grant_onehot = RESERVE_SLOTS'(up_to_lowest(
      MAX_TRACKERS'(waiting), RESERVE_SLOTS
  )) & waiting & {RESERVE_SLOTS{req_freed}};
  assign grant_now = grant_onehot != '0;

  always_comb begin
    for (int s = 0; s < RESERVE_SLOTS; s++) begin
      node_reserved[s] = node_queued[s] && (slot_q[s].granted || grant_onehot[s]);
    end
  end

  assign has_reservation = node_reserved != '0;

  // The free count is last cycle's, registered, so no adder tree sits in H1.
  // This cycle differs from it by a tracker freed now and one allocated in H2.
  compare_t free_left;
  logic     more_free;
  logic     as_many_free;
  logic     count_allows;

  assign free_left = compare_t'(free_last_q) - compare_t'(h2_req_q);
  assign more_free = free_left > compare_t'(reserved_q);
  assign as_many_free = free_left >= compare_t'(reserved_q);
  assign count_allows = (req_freed && !grant_now) ? as_many_free : more_free;

  assign may_take = req_free != '0 && (has_reservation || count_allows);
  assign req_alloc = take_req && may_take;
  assign req_retry = take_req && !may_take;
  assign wb_alloc = take_wb;

  // RESERVATION QUEUE
  // Entries stay in arrival order, granted ones first. One entry leaves per
  // cycle: a reservation taken, else the oldest one that has run out. A
  // second run-out waits a cycle so every drop is counted.
  timer_t                          timeout;
  reserve_t    [RESERVE_SLOTS-1:0] aged;
  logic        [RESERVE_SLOTS-1:0] expired;
  logic        [RESERVE_SLOTS-1:0] expire_onehot;
  logic        [RESERVE_SLOTS-1:0] remove_onehot;
  logic        [RESERVE_SLOTS-1:0] shift;
  logic                            expire_now;
  logic                            removed;
  logic                            push_slot;
  slot_count_t                     used_q;
  slot_count_t                     push_at;
  reserve_t    [RESERVE_SLOTS-1:0] slot_d;

  assign timeout = (reserve_timeout_i == '0) ? timer_t'(1) : reserve_timeout_i;

  always_comb begin
    for (int s = 0; s < RESERVE_SLOTS; s++) begin
      expired[s] = slot_q[s].valid && slot_q[s].granted && slot_q[s].timer == timer_t'(1);
      aged[s] = slot_q[s];
      if (grant_onehot[s]) begin
        aged[s].granted = 1'b1;
        aged[s].timer   = timeout;
      end else if (slot_q[s].granted && slot_q[s].timer != timer_t'(1)) begin
        aged[s].timer = slot_q[s].timer - 1'b1;
      end
    end
  end

  assign expire_onehot = RESERVE_SLOTS'(up_to_lowest(
      MAX_TRACKERS'(expired), RESERVE_SLOTS
  )) & expired;
  assign remove_onehot = (req_alloc && has_reservation) ? node_reserved : expire_onehot;
  assign expire_now = !(req_alloc && has_reservation) && expire_onehot != '0;
  assign removed = remove_onehot != '0;

  // Every position at or above the removed entry takes its upper neighbour.
  always_comb begin
    for (int s = 0; s < RESERVE_SLOTS; s++) begin
      shift[s] = (remove_onehot & ~(RESERVE_SLOTS'({RESERVE_SLOTS{1'b1}}) << (s + 1))) != '0;
    end
  end

  assign push_slot = req_retry && node_queued == '0
                     && (used_q != slot_count_t'(RESERVE_SLOTS) || removed);
  assign push_at = used_q - slot_count_t'(removed);

  always_comb begin
    for (int s = 0; s < RESERVE_SLOTS; s++) begin
      if (!shift[s]) begin
        slot_d[s] = aged[s];
      end else if (s + 1 < RESERVE_SLOTS) begin
        slot_d[s] = aged[(s+1)%RESERVE_SLOTS];
      end else begin
        slot_d[s] = '0;
      end
      if (push_slot && push_at == slot_count_t'(s)) begin
        slot_d[s] = '{valid: 1'b1, granted: 1'b0, node: req_head_i.node, timer: '0};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q        <= '0;
      used_q        <= '0;
      reserved_q    <= '0;
      free_before_q <= '1;
      free_last_q   <= free_count_t'(REQ_TRACKERS);
      h2_req_q      <= 1'b0;
    end else begin
      slot_q        <= slot_d;
      used_q        <= used_q + slot_count_t'(push_slot) - slot_count_t'(removed);
      reserved_q    <= reserved_q + slot_count_t'(grant_now) - slot_count_t'(removed);
      free_before_q <= trk_free_i[REQ_TRACKERS-1:0];
      free_last_q   <= count_ones(req_free);
      h2_req_q      <= req_alloc;
    end
  end

  // H2 ALLOCATION
  hn_alloc_t   alloc_q;
  logic        wb_wr_valid_q;
  trk_t        wb_wr_trk_q;
  byte_mask_t  wb_wr_byte_en_q;
  line_data_t  wb_wr_data_q;
  err_bits_t   err_bits_q;
  node_t       err_node_q;
  id_t         err_id_q;
  hn_op_e      err_op_q;
  line_addr_t  err_line_q;
  hn_cnt_evt_t cnt_q;
  hn_op_e      req_op;
  hn_op_e      wb_op;

  assign req_op = hn_op_e'({2'b00, req_head_i.opcode});
  assign wb_op  = hn_op_e'({2'b01, wb_head_i.kind});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q       <= '0;
      wb_wr_valid_q <= 1'b0;
      err_bits_q    <= '0;
      cnt_q         <= '0;
      h2_req_mask_q <= '0;
      h2_wb_mask_q  <= '0;
    end else begin
      alloc_q.valid         <= req_alloc || wb_alloc;
      wb_wr_valid_q         <= wb_alloc && wb_has_data;
      err_bits_q            <= '0;
      cnt_q                 <= '0;
      cnt_q.retry           <= req_retry;
      cnt_q.reserve_timeout <= expire_now;
      h2_req_mask_q         <= req_alloc ? req_pick_onehot[REQ_TRACKERS-1:0] : '0;
      h2_wb_mask_q          <= wb_alloc ? wb_pick_onehot[WB_TRACKERS-1:0] : '0;
      if (req_alloc) begin
        alloc_q.trk                <= req_pick;
        alloc_q.op                 <= req_op;
        alloc_q.node               <= req_head_i.node;
        alloc_q.id                 <= req_head_i.id;
        alloc_q.line_addr          <= req_head_i.line_addr;
        alloc_q.decode_error       <= req_unknown;
        alloc_q.node_error         <= req_node_error;
        err_bits_q[ERR_BIT_DECODE] <= req_unknown;
        err_bits_q[ERR_BIT_NODE]   <= req_node_error;
      end else if (wb_alloc) begin
        alloc_q.trk                <= wb_pick;
        alloc_q.op                 <= wb_op;
        alloc_q.node               <= wb_head_i.node;
        alloc_q.id                 <= wb_head_i.id;
        alloc_q.line_addr          <= wb_head_i.line_addr;
        alloc_q.decode_error       <= wb_unknown;
        alloc_q.node_error         <= 1'b0;
        err_bits_q[ERR_BIT_DECODE] <= wb_unknown;
      end
    end
  end

  // H2 DATA AND ERROR DETAIL
  always_ff @(posedge clk_i) begin
    if (wb_alloc) begin
      wb_wr_trk_q     <= wb_pick;
      wb_wr_byte_en_q <= (wb_head_i.kind == WB_WRITE_UNIQUE) ? wb_head_i.mask : '1;
      wb_wr_data_q    <= wb_head_i.data;
    end
    if (req_alloc || wb_alloc) begin
      err_node_q <= take_wb ? wb_head_i.node : req_head_i.node;
      err_id_q   <= take_wb ? wb_head_i.id : req_head_i.id;
      err_op_q   <= take_wb ? wb_op : req_op;
      err_line_q <= h1_line_o;
    end
  end

  assign alloc_o = alloc_q;
  assign wb_wr_o = '{
          valid: wb_wr_valid_q,
          trk: wb_wr_trk_q,
          byte_en: wb_wr_byte_en_q,
          data: wb_wr_data_q
      };
  assign err_o = '{
          bits: err_bits_q,
          node: err_node_q,
          id: err_id_q,
          op: err_op_q,
          line_addr: err_line_q
      };
  assign cnt_o = cnt_q;

  // RETRY QUEUE
  hn_rsp_flit_t       retry_q       [RETRY_DEPTH];
  logic         [1:0] retry_count_q;
  logic               retry_wr_q;
  logic               retry_rd_q;
  logic               retry_pop;

  assign retry_room = retry_count_q != 2'(RETRY_DEPTH);
  assign retry_pop  = retry_valid_o && retry_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_count_q <= '0;
      retry_wr_q    <= 1'b0;
      retry_rd_q    <= 1'b0;
    end else begin
      retry_count_q <= retry_count_q + 2'(req_retry) - 2'(retry_pop);
      retry_wr_q    <= retry_wr_q ^ req_retry;
      retry_rd_q    <= retry_rd_q ^ retry_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_retry) begin
      retry_q[retry_wr_q] <= '{node: req_head_i.node, kind: RSP_RETRY, id: req_head_i.id};
    end
  end

  assign retry_valid_o = retry_count_q != '0;
  assign retry_flit_o  = retry_q[retry_rd_q];

  // Trackers of the BI pool and the unused indices are not ours to allocate.
  logic unused_free;
  assign unused_free = ^trk_free_i[MAX_TRACKERS-1:WB_BASE+WB_TRACKERS];

  // ASSERTIONS
  logic [ REQ_TRACKERS-1:0] check_freed;
  logic [RESERVE_SLOTS-1:0] check_valid;
  logic [RESERVE_SLOTS-1:0] check_granted;

  assign check_freed = trk_free_i[REQ_TRACKERS-1:0] & ~free_before_q;

  always_comb begin
    for (int s = 0; s < RESERVE_SLOTS; s++) begin
      check_valid[s]   = slot_q[s].valid;
      check_granted[s] = slot_q[s].valid && slot_q[s].granted;
    end
  end

  `AMU_ASSERT_KNOWN(HeadValidKnown, {req_head_valid_i, wb_head_valid_i})
  `AMU_ASSERT_KNOWN(PopKnown, {req_pop_o, wb_pop_o})
  `AMU_ASSERT(OnePop, !(req_pop_o && wb_pop_o))
  `AMU_ASSERT(ReqPopNeedsHead, req_pop_o |-> req_head_valid_i)
  `AMU_ASSERT(WbPopNeedsHead, wb_pop_o |-> wb_head_valid_i)
  `AMU_ASSERT(WbHasTracker, wb_pop_o |-> wb_free != '0)
  `AMU_ASSERT(AllocFree, alloc_o.valid |-> trk_free_i[alloc_o.trk])
  `AMU_ASSERT(AllocBusyNext, alloc_o.valid |=> !trk_free_i[$past(alloc_o.trk)])
  `AMU_ASSERT(AllocInPool, alloc_o.valid |-> int'(alloc_o.trk) < WB_BASE + WB_TRACKERS)
  `AMU_ASSERT(UnusedTrackersBusy, trk_free_i[MAX_TRACKERS-1:TRACKERS] == '0)
  `AMU_ASSERT(OneReqFreedPerCycle, $onehot0(check_freed))
  `AMU_ASSERT(ReservedMatchesSlots, int'(reserved_q) == $countones(check_granted))
  `AMU_ASSERT(UsedMatchesSlots, int'(used_q) == $countones(check_valid))
  `AMU_ASSERT(SlotsPacked, ((check_valid + 1'b1) & check_valid) == '0)
  `AMU_ASSERT(GrantedFirst, ((check_granted + 1'b1) & check_granted) == '0)
  `AMU_ASSERT(ReservedNotAboveFree, int'(reserved_q) <= int'(count_ones(req_free)))
  `AMU_ASSERT(FreeCountExact, int'(free_left) + int'(req_freed) == int'(count_ones(req_free)))
  `AMU_ASSERT(OnlyH2TakesTracker, (free_before_q & ~trk_free_i[REQ_TRACKERS-1:0]) == $past
              (h2_req_mask_q))
  `AMU_ASSERT(RetryFlitHeld, retry_valid_o && !retry_ready_i |=> retry_valid_o && $stable
                             (retry_flit_o))
  `AMU_ASSERT(RetryNoOverflow, req_retry |-> retry_room)
  `AMU_ASSERT(WbWriteWithAlloc, wb_wr_o.valid |-> alloc_o.valid && alloc_o.trk == wb_wr_o.trk)

  `AMU_COVER(RetryQueueFull, !retry_room && req_head_valid_i)
  `AMU_COVER(ReservationTaken, req_alloc && has_reservation)
  `AMU_COVER(ReservationDropped, expire_now)
  `AMU_COVER(OtherNodeRetriedByReservation, req_retry && req_free != '0)
  `AMU_COVER(BothHeadsWait, req_can_go && wb_can_go)

endmodule
