// Barrier records, arrivals and waits in E2, and register setups kept in order with barrier ops.
module amu_barrier
  import amu_pkg::*;
#(
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned BARRIERS    = amu_pkg::BARRIERS,
    parameter int unsigned ENTRIES     = amu_pkg::ENTRIES,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned SETUP_DEPTH = 8
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // E2 op, only the barrier opcodes are looked at. The entry and the
    // address-wait fields are for the monitor.
    /* verilator lint_off UNUSEDSIGNAL */
    input  amu_sync_op_t                    op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output amu_status_e                     op_status_o,    // ST_OK or ST_ERR_BARRIER
    output data_t                           op_data_o,
    output logic                            op_match_o,     // wait on the current generation
    output amu_bar_wake_t                   wake_o,
    input  logic                            port_op_i,      // barrier op on the request port
    // REGISTERS
    input  amu_bar_setup_t                  setup_i,        // BAR_CONFIG or BAR_GEN write
    input  barrier_id_t                     read_sel_i,
    output logic           [APB_DATA_W-1:0] read_config_o,
    output logic           [APB_DATA_W-1:0] read_gen_o,
    output logic           [APB_DATA_W-1:0] read_status_o,
    output logic                            busy_o          // setups or wakes to go
);

  `include "amu_assert.svh"

  localparam int unsigned PARTS_W = 8;
  localparam int unsigned CONFIG_ENABLE_BIT = 0;
  localparam int unsigned CONFIG_LAST_LSB = 8;
  localparam int unsigned DONE_BIT = 32;
  // Barrier ops between the port and E2 hold a request credit or a table
  // entry, so fewer than 2 * ENTRIES are in flight and the tags never alias.
  localparam int unsigned TAG_W = ENTRY_W + 2;
  localparam int unsigned DEPTH_W = $clog2(SETUP_DEPTH + 1);
  localparam int unsigned BAR_IW = $clog2(BARRIERS);

  if (BARRIERS < 2 || BARRIERS > amu_pkg::BARRIERS || (BARRIERS & (BARRIERS - 1)) != 0)
  begin : g_barriers_check
    $error("amu_barrier BARRIERS must be a power of two from 2 to %0d", amu_pkg::BARRIERS);
  end

  typedef logic [PARTS_W-1:0] parts_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [BARRIERS-1:0] barrier_vec_t;

  typedef struct packed {
    logic   enable;
    parts_t last;    // participants minus one
    parts_t count;   // arrivals in the current generation
    gen_t   gen;
  } barrier_t;

  // A setup applies once every barrier op taken at the port up to its write
  // has passed E2, that is when the E2 count reaches its tag.
  typedef struct packed {
    amu_bar_setup_e kind;
    barrier_id_t    barrier;
    gen_t           value;    // BAR_CONFIG or BAR_GEN bits [15:0]
    tag_t           tag;
  } setup_entry_t;

  // STATE
  barrier_t     [   BARRIERS-1:0] bar_q;
  barrier_t     [   BARRIERS-1:0] bar_d;
  setup_entry_t [SETUP_DEPTH-1:0] queue_q;
  setup_entry_t [SETUP_DEPTH-1:0] queue_d;
  depth_t                         queue_count_q;
  depth_t                         queue_count_d;
  tag_t                           port_count_q;  // barrier ops taken at the port
  tag_t                           e2_count_q;  // barrier ops that passed E2
  tag_t                           e2_count_d;
  barrier_vec_t                   wake_pend_q;
  barrier_vec_t                   wake_pend_d;
  barrier_vec_t                   wake_above_q;  // round-robin positions after the last wake
  barrier_vec_t                   wake_above_d;

  // E2 OP
  logic                           bar_op;
  logic                           arrive;
  logic                           op_ok;
  logic                           complete;
  logic                           arrive_done;
  barrier_t                       cur;

  assign bar_op = op_i.valid && (op_i.opcode inside {OP_BARRIER_ARRIVE, OP_WAIT_BARRIER});
  assign arrive = bar_op && (op_i.opcode == OP_BARRIER_ARRIVE);
  assign cur = bar_q[BAR_IW'(op_i.barrier)];
  assign op_ok = !op_i.barrier_bad && cur.enable;
  assign complete = cur.count == cur.last;
  assign arrive_done = arrive && op_ok && complete;

  always_comb begin
    op_status_o = ST_OK;
    op_data_o   = '0;
    op_match_o  = 1'b0;
    if (bar_op) begin
      if (!op_ok) begin
        op_status_o = ST_ERR_BARRIER;
      end else begin
        op_data_o[GEN_W-1:0] = cur.gen;
        op_data_o[DONE_BIT]  = arrive && complete;
        op_match_o           = !arrive && (op_i.gen == cur.gen);
      end
    end
  end

  // ORDER COUNTERS
  tag_t inflight;

  assign e2_count_d = e2_count_q + tag_t'(bar_op);
  assign inflight   = port_count_q - e2_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_count_q <= '0;
      e2_count_q   <= '0;
    end else begin
      port_count_q <= port_count_q + tag_t'(port_op_i);
      e2_count_q   <= e2_count_d;
    end
  end

  // SETUP QUEUE
  // Entries sit oldest first. Every entry whose tag the E2 count reaches in
  // this cycle applies after this cycle's op, so setups written with no
  // barrier op between them apply together. When the queue is full, a new
  // write pushes the oldest setup out ahead of the ops it waits for.
  logic         [SETUP_DEPTH-1:0] queue_valid;
  logic         [SETUP_DEPTH-1:0] reached;
  logic         [SETUP_DEPTH-1:0] apply;
  logic                           queue_full;
  logic                           push;
  logic                           force_head;
  depth_t                         applied;
  depth_t                         kept;
  setup_entry_t                   new_entry;

  assign queue_full = queue_count_q == depth_t'(SETUP_DEPTH);
  assign push = setup_i.valid;

  always_comb begin
    for (int k = 0; k < SETUP_DEPTH; k++) begin
      queue_valid[k] = depth_t'(k) < queue_count_q;
      reached[k]     = queue_valid[k] && (queue_q[k].tag == e2_count_d);
    end
  end

  assign force_head = push && queue_full && !reached[0];

  always_comb begin
    apply    = reached;
    apply[0] = reached[0] || force_head;
    applied  = '0;
    for (int k = 0; k < SETUP_DEPTH; k++) begin
      applied = applied + depth_t'(apply[k]);
    end
  end

  assign kept = queue_count_q - applied;

  always_comb begin
    new_entry.kind    = setup_i.kind;
    new_entry.barrier = setup_i.barrier;
    new_entry.value   = setup_i.data[GEN_W-1:0];
    new_entry.tag     = port_count_q + tag_t'(port_op_i);
  end

  always_comb begin
    for (int k = 0; k < SETUP_DEPTH; k++) begin
      queue_d[k] = queue_q[k];
      for (int source = k + 1; source < SETUP_DEPTH; source++) begin
        if (applied == depth_t'(source - k)) begin
          queue_d[k] = queue_q[source];
        end
      end
      if (push && (kept == depth_t'(k))) begin
        queue_d[k] = new_entry;
      end
    end
    queue_count_d = kept + depth_t'(push);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
      queue_q       <= '0;
    end else begin
      queue_count_q <= queue_count_d;
      queue_q       <= queue_d;
    end
  end

  // BARRIER UPDATE
  // The op in E2 comes first, then the setups applied in this cycle, oldest
  // first, so a later write to the same field wins.
  parts_t       count_next;
  gen_t         gen_next;
  barrier_vec_t wake_set;

  assign count_next = complete ? '0 : cur.count + parts_t'(1);
  assign gen_next   = complete ? cur.gen + gen_t'(1) : cur.gen;

  always_comb begin
    wake_set = '0;
    for (int b = 0; b < BARRIERS; b++) begin
      bar_d[b] = bar_q[b];
      if (arrive && op_ok && (op_i.barrier == barrier_id_t'(b))) begin
        bar_d[b].count = count_next;
        bar_d[b].gen   = gen_next;
      end
      for (int k = 0; k < SETUP_DEPTH; k++) begin
        if (apply[k] && (queue_q[k].barrier == barrier_id_t'(b))) begin
          if (queue_q[k].kind == BAR_SETUP_CONFIG) begin
            bar_d[b].enable = queue_q[k].value[CONFIG_ENABLE_BIT];
            bar_d[b].last   = queue_q[k].value[CONFIG_LAST_LSB+:PARTS_W];
            bar_d[b].count  = '0;
          end else begin
            bar_d[b].gen = queue_q[k].value;
          end
          wake_set[b] = 1'b1;
        end
      end
    end
    if (arrive_done) begin
      wake_set[BAR_IW'(op_i.barrier)] = 1'b1;
    end
  end

  // Every barrier resets disabled, with one participant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_q <= '0;
    end else begin
      bar_q <= bar_d;
    end
  end

  // WAKES
  // Up to one op and several setups can wake barriers in one cycle, and the
  // monitor takes one wake a cycle. Wakes wait in a vector and leave round
  // robin, so each goes out within BARRIERS cycles. A wake that comes late
  // is still correct, because a waiter that parks after the event saw the
  // new state and can only be woken spuriously.
  function automatic barrier_vec_t at_or_above(input barrier_vec_t vec);
    barrier_vec_t above;
    above = vec;
    for (int shift = 1; shift < BARRIERS; shift = shift * 2) begin
      above = above | (above << shift);
    end
    return above;
  endfunction

  barrier_vec_t wake_masked;
  barrier_vec_t wake_masked_above;
  barrier_vec_t wake_all_above;
  barrier_vec_t wake_pick;

  assign wake_masked = wake_pend_q & wake_above_q;
  assign wake_masked_above = at_or_above(wake_masked);
  assign wake_all_above = at_or_above(wake_pend_q);

  always_comb begin
    if (wake_masked_above[BARRIERS-1]) begin
      wake_pick    = wake_masked & ~(wake_masked_above << 1);
      wake_above_d = wake_masked_above << 1;
    end else begin
      wake_pick    = wake_pend_q & ~(wake_all_above << 1);
      wake_above_d = wake_all_above << 1;
    end
  end

  // A new wake of the barrier being woken now stays pending for the next turn.
  assign wake_pend_d = (wake_pend_q & ~wake_pick) | wake_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_pend_q  <= '0;
      wake_above_q <= '0;
    end else begin
      wake_pend_q <= wake_pend_d;
      if (|wake_pend_q) begin
        wake_above_q <= wake_above_d;
      end
    end
  end

  assign wake_o.valid = |wake_pend_q;
  always_comb begin
    wake_o.barrier = '0;
    for (int b = 0; b < BARRIERS; b++) begin
      if (wake_pick[b]) begin
        wake_o.barrier = wake_o.barrier | barrier_id_t'(b);
      end
    end
  end

  assign busy_o = (queue_count_q != '0) || (|wake_pend_q);

  // REGISTER READS
  // Reads show the barrier as the waiting setups will leave it, so a read
  // right after a write returns the value written.
  barrier_t sel;
  parts_t   sel_last;
  logic     sel_enable;
  parts_t   sel_count;
  gen_t     sel_gen;

  assign sel = (int'(read_sel_i) < BARRIERS) ? bar_q[BAR_IW'(read_sel_i)] : '0;

  always_comb begin
    sel_last   = sel.last;
    sel_enable = sel.enable;
    sel_count  = sel.count;
    sel_gen    = sel.gen;
    for (int k = 0; k < SETUP_DEPTH; k++) begin
      if (queue_valid[k] && (queue_q[k].barrier == read_sel_i)) begin
        if (queue_q[k].kind == BAR_SETUP_CONFIG) begin
          sel_last   = queue_q[k].value[CONFIG_LAST_LSB+:PARTS_W];
          sel_enable = queue_q[k].value[CONFIG_ENABLE_BIT];
          sel_count  = '0;
        end else begin
          sel_gen = queue_q[k].value;
        end
      end
    end
  end

  always_comb begin
    read_config_o = '0;
    read_config_o[CONFIG_ENABLE_BIT] = sel_enable;
    read_config_o[CONFIG_LAST_LSB+:PARTS_W] = sel_last;
  end

  assign read_gen_o    = APB_DATA_W'(sel_gen);
  assign read_status_o = APB_DATA_W'(sel_count);

  // ASSERTIONS
  logic [BARRIERS-1:0]    count_ok;
  logic [SETUP_DEPTH-1:0] overdue;
  logic [SETUP_DEPTH-1:0] beyond_inflight;
  logic [SETUP_DEPTH-1:0] tag_order_ok;
  logic [SETUP_DEPTH-1:0] apply_prefix;

  always_comb begin
    for (int b = 0; b < BARRIERS; b++) begin
      count_ok[b] = bar_q[b].count <= bar_q[b].last;
    end
    for (int k = 0; k < SETUP_DEPTH; k++) begin
      overdue[k] = queue_valid[k] && bar_op && (queue_q[k].tag == e2_count_q);
      beyond_inflight[k] = queue_valid[k] && ((queue_q[k].tag - e2_count_q) > inflight);
      tag_order_ok[k] = 1'b1;
      apply_prefix[k] = depth_t'(k) < applied;
    end
    for (int k = 1; k < SETUP_DEPTH; k++) begin
      tag_order_ok[k] = !queue_valid[k] ||
          ((queue_q[k].tag - e2_count_q) >= (queue_q[k-1].tag - e2_count_q));
    end
  end

  `AMU_ASSERT(CountBelowParticipants, &count_ok)
  `AMU_ASSERT(QueueCountBound, queue_count_q <= depth_t'(SETUP_DEPTH))
  `AMU_ASSERT(AppliedFromQueue, applied <= queue_count_q)
  `AMU_ASSERT(AppliedOldestFirst, apply == apply_prefix)
  `AMU_ASSERT(PushFindsRoom, push |-> kept < depth_t'(SETUP_DEPTH))
  `AMU_ASSERT(TagsInOrder, &tag_order_ok)
  `AMU_ASSERT(SetupWaitsOnlyForInflight, beyond_inflight == '0)
  // No barrier op passes E2 while a setup ordered ahead of it still waits.
  `AMU_ASSERT(NoOpPastWaitingSetup, overdue == '0)
  // A setup applied beside an op comes right after that op.
  `AMU_ASSERT(SetupAfterItsOp,
              (|apply) && bar_op && !force_head |-> (queue_q[0].tag - e2_count_q) == tag_t'(1))
  `AMU_ASSERT(E2OpTakenAtPort, bar_op |-> inflight != '0)
  `AMU_ASSERT(InflightBound, inflight < tag_t'(2 * ENTRIES))
  `AMU_ASSERT(WakePicksOne, $onehot0(wake_pick))
  `AMU_ASSERT(WakeIsPending, wake_o.valid |-> wake_pend_q[BAR_IW'(wake_o.barrier)])
  `AMU_ASSERT_KNOWN(OpValidKnown, op_i.valid)
  `AMU_ASSERT(OpKnown, op_i.valid |-> !$isunknown({op_i.opcode, op_i.barrier, op_i.barrier_bad}))
  `AMU_ASSERT_KNOWN(PortOpKnown, port_op_i)
  `AMU_ASSERT_KNOWN(SetupValidKnown, setup_i.valid)
  `AMU_ASSERT(SetupKnown, setup_i.valid |-> !$isunknown({setup_i.kind, setup_i.barrier}))
  `AMU_ASSERT_KNOWN(WakeValidKnown, wake_o.valid)

  `AMU_COVER(BarrierCompletes, arrive_done)
  `AMU_COVER(SetupWaitsForOps, (queue_count_q != '0) && !reached[0])
  `AMU_COVER(SetupsApplyTogether, applied >= depth_t'(2))
  `AMU_COVER(SetupBesideOpSameBarrier, apply[0] && arrive && (queue_q[0].barrier == op_i.barrier))
  `AMU_COVER(SetupQueueOverflow, force_head)
  `AMU_COVER(WakesQueued, $countones(wake_pend_q) >= 2)

endmodule
