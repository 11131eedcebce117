// Barrier records, arrivals and waits in E2, and the held register setup.
module amu_barrier
  import amu_pkg::*;
#(
    // The package defaults are named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned BARRIERS = amu_pkg::BARRIERS,
    parameter int unsigned ENTRIES  = amu_pkg::ENTRIES
    /* verilator lint_on VARHIDDEN */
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
    input  logic                            port_op_i,      // barrier op taken in, a cycle late
    // REGISTERS
    input  amu_bar_setup_t                  setup_i,        // first access cycle of a setup write
    output logic                            setup_held_o,
    input  barrier_id_t                     read_sel_i,
    output logic           [APB_DATA_W-1:0] read_config_o,
    output logic           [APB_DATA_W-1:0] read_gen_o,
    output logic           [APB_DATA_W-1:0] read_status_o,
    output logic                            busy_o          // setup or wakes to go
);

  `include "amu_assert.svh"

  localparam int unsigned PARTS_W = 8;
  localparam int unsigned CONFIG_ENABLE_BIT = 0;
  localparam int unsigned CONFIG_LAST_LSB = 8;
  localparam int unsigned DONE_BIT = 32;
  localparam int unsigned BAR_IW = $clog2(BARRIERS);
  // Barrier ops between the port and E2 hold a request credit, a table
  // entry or an I1, I2 or E1 slot.
  localparam int unsigned FLIGHT_MAX = ENTRIES + REQ_CREDITS + 4;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_MAX + 1);

  if (BARRIERS < 2 || BARRIERS > amu_pkg::BARRIERS || (BARRIERS & (BARRIERS - 1)) != 0)
  begin : g_barriers_check
    $error("amu_barrier BARRIERS must be a power of two from 2 to %0d", amu_pkg::BARRIERS);
  end

  typedef logic [PARTS_W-1:0] parts_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [BARRIERS-1:0] barrier_vec_t;

  typedef struct packed {
    logic   enable;
    parts_t last;    // participants minus one
    parts_t count;   // arrivals in the current generation
    gen_t   gen;
  } barrier_t;

  typedef struct packed {
    logic           valid;
    amu_bar_setup_e kind;
    barrier_id_t    barrier;
    gen_t           value;    // BAR_CONFIG or BAR_GEN bits [15:0]
  } held_setup_t;

  // STATE
  barrier_t    [BARRIERS-1:0] bar_q;
  barrier_t    [BARRIERS-1:0] bar_d;
  held_setup_t                held_q;
  flight_t                    inflight_q;  // ops taken in and not yet past E2
  flight_t                    ahead_q;  // of those, ops the held setup waits for
  barrier_vec_t               wake_pend_q;
  barrier_vec_t               wake_pend_d;
  barrier_vec_t               wake_above_q;  // round-robin positions after the last wake
  barrier_vec_t               wake_above_d;

  // E2 OP
  logic                       bar_op;
  logic                       arrive;
  logic                       op_ok;
  logic                       complete;
  logic                       arrive_done;
  barrier_t                   cur;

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

  // HELD SETUP
  // The setup write is taken in its first access cycle with the count of
  // earlier barrier ops still short of E2, and applies in the cycle the last
  // of them passes E2, after that op. The APB transfer stays open until
  // then, so only one setup is ever held.
  flight_t inflight_d;
  flight_t ahead_d;
  logic    apply;

  assign inflight_d = inflight_q + flight_t'(port_op_i) - flight_t'(bar_op);
  assign apply = held_q.valid && ((ahead_q == '0) || ((ahead_q == flight_t'(1)) && bar_op));

  always_comb begin
    ahead_d = ahead_q - flight_t'(held_q.valid && bar_op);
    if (setup_i.valid) begin
      ahead_d = inflight_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      ahead_q    <= '0;
      held_q     <= '0;
    end else begin
      inflight_q <= inflight_d;
      ahead_q    <= ahead_d;
      if (setup_i.valid) begin
        held_q.valid   <= 1'b1;
        held_q.kind    <= setup_i.kind;
        held_q.barrier <= setup_i.barrier;
        held_q.value   <= setup_i.data[GEN_W-1:0];
      end else if (apply) begin
        held_q.valid <= 1'b0;
      end
    end
  end

  assign setup_held_o = held_q.valid;

  // BARRIER UPDATE
  // The op in E2 writes first and an applied setup second, so the setup
  // wins every field it writes.
  parts_t       count_next;
  gen_t         gen_next;
  logic         setup_config;
  barrier_vec_t wake_set;

  assign count_next   = complete ? '0 : cur.count + parts_t'(1);
  assign gen_next     = complete ? cur.gen + gen_t'(1) : cur.gen;
  assign setup_config = held_q.kind == BAR_SETUP_CONFIG;

  always_comb begin
    wake_set = '0;
    for (int b = 0; b < BARRIERS; b++) begin
      bar_d[b] = bar_q[b];
      if (arrive && op_ok && (op_i.barrier == barrier_id_t'(b))) begin
        bar_d[b].count = count_next;
        bar_d[b].gen   = gen_next;
      end
      if (apply && (held_q.barrier == barrier_id_t'(b))) begin
        if (setup_config) begin
          bar_d[b].enable = held_q.value[CONFIG_ENABLE_BIT];
          bar_d[b].last   = held_q.value[CONFIG_LAST_LSB+:PARTS_W];
          bar_d[b].count  = '0;
        end else begin
          bar_d[b].gen = held_q.value;
        end
        wake_set[b] = 1'b1;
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
  // An op and a setup can wake two barriers in one cycle, and the monitor
  // takes one wake a cycle. Wakes wait in a vector and leave round robin, so
  // each goes out within BARRIERS cycles. A wake that comes late is still
  // correct, because a waiter that parks after the event saw the new state
  // and can only be woken spuriously.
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

  assign busy_o = held_q.valid || (|wake_pend_q);

  // REGISTER READS
  // No setup is pending once its write has completed, so reads show the
  // records as they are.
  barrier_t sel;

  assign sel = (int'(read_sel_i) < BARRIERS) ? bar_q[BAR_IW'(read_sel_i)] : '0;

  always_comb begin
    read_config_o = '0;
    read_config_o[CONFIG_ENABLE_BIT] = sel.enable;
    read_config_o[CONFIG_LAST_LSB+:PARTS_W] = sel.last;
  end

  assign read_gen_o    = APB_DATA_W'(sel.gen);
  assign read_status_o = APB_DATA_W'(sel.count);

  // ASSERTIONS
  logic [BARRIERS-1:0] count_ok;

  always_comb begin
    for (int b = 0; b < BARRIERS; b++) begin
      count_ok[b] = bar_q[b].count <= bar_q[b].last;
    end
  end

  `AMU_ASSERT(CountBelowParticipants, &count_ok)
  `AMU_ASSERT(OneSetupHeld, setup_i.valid |-> !held_q.valid)
  `AMU_ASSERT(AheadWithinInflight, held_q.valid |-> ahead_q <= inflight_q)
  `AMU_ASSERT(InflightBound, int'(inflight_q) <= FLIGHT_MAX)
  `AMU_ASSERT(E2OpTakenAtPort, bar_op |-> inflight_q != '0)
  // A barrier op taken in after the setup write needs at least four cycles
  // to reach E2, so none meets a held setup with nothing ahead of it.
  `AMU_ASSERT(NoLaterOpBeforeSetup, held_q.valid && (ahead_q == '0) |-> !bar_op)
  `AMU_ASSERT(HeldSetupApplies, held_q.valid && !apply |=> held_q.valid)
  `AMU_ASSERT(AppliedOnce, apply |=> !held_q.valid || $past(setup_i.valid))
  `AMU_ASSERT(WakePicksOne, $onehot0(wake_pick))
  `AMU_ASSERT(WakeIsPending, wake_o.valid |-> wake_pend_q[BAR_IW'(wake_o.barrier)])
  `AMU_ASSERT_KNOWN(OpValidKnown, op_i.valid)
  `AMU_ASSERT(OpKnown, op_i.valid |-> !$isunknown({op_i.opcode, op_i.barrier, op_i.barrier_bad}))
  `AMU_ASSERT_KNOWN(PortOpKnown, port_op_i)
  `AMU_ASSERT_KNOWN(SetupValidKnown, setup_i.valid)
  `AMU_ASSERT(SetupKnown, setup_i.valid |-> !$isunknown({setup_i.kind, setup_i.barrier}))
  `AMU_ASSERT_KNOWN(SetupHeldKnown, setup_held_o)
  `AMU_ASSERT_KNOWN(WakeValidKnown, wake_o.valid)

  `AMU_COVER(BarrierCompletes, arrive_done)
  `AMU_COVER(SetupWaitsForOps, held_q.valid && !apply)
  `AMU_COVER(SetupAppliedAtOnce, held_q.valid && (ahead_q == '0))
  `AMU_COVER(SetupBesideOpSameBarrier, apply && arrive && (held_q.barrier == op_i.barrier))
  `AMU_COVER(SetupBesideCompletion, apply && arrive_done)
  `AMU_COVER(WakesQueued, $countones(wake_pend_q) >= 2)

endmodule
