// Eviction queue, writeback ids, victim reads and the WB channel sender.
`include "amu_assert.svh"

module amu_writeback
  import amu_pkg::*;
#(
    // Top-level sizes shadow the package defaults on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned WB_IDS = amu_pkg::WB_IDS
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk_i,
    input logic rst_ni,
    input amu_evict_req_t evict_i,
    output logic evict_ready_o,
    output amu_wb_ack_evt_t wb_ack_o,
    output amu_victim_req_t victim_req_o,
    input logic victim_gnt_i,
    input amu_victim_data_t victim_data_i,
    output logic home_wb_valid_o,
    output amu_home_wb_flit_t home_wb_flit_o,
    input logic wb_credit_i,  // a WB credit is held
    output logic wb_spend_o,
    input logic ack_valid_i,  // WbAck beat taken on an RSP credit
    input home_id_t ack_id_i,
    output logic ack_hit_o,  // names a writeback already sent, whose id is freed
    output logic idle_o
);

  localparam int unsigned COUNT_W = $clog2(WB_IDS + 1);

  typedef logic [COUNT_W-1:0] count_t;

  if (WB_IDS < 2 || WB_IDS > amu_pkg::WB_IDS) begin : g_wb_ids_check
    $error("amu_writeback WB_IDS must be from 2 to %0d", amu_pkg::WB_IDS);
  end

  typedef struct packed {
    wb_id_t     id;
    slot_t      slot;
    line_addr_t line_addr;
    logic       dirty;
  } evict_entry_t;

  // WRITEBACK IDS
  logic              [WB_IDS-1:0] busy_q;
  logic              [WB_IDS-1:0] busy_d;
  logic              [WB_IDS-1:0] sent_q;
  logic              [WB_IDS-1:0] sent_d;
  logic              [WB_IDS-1:0] alloc;
  logic              [WB_IDS-1:0] sent_set;
  logic                           sent_any;
  wb_id_t                         sent_id;
  logic              [WB_IDS-1:0] ack_select;
  logic              [WB_IDS-1:0] acked;
  slot_t             [WB_IDS-1:0] slot_q;
  slot_t                          ack_slot;
  logic              [WB_IDS-1:0] free_onehot;
  logic                           free_any;
  count_t                         free_count_q;
  wb_id_t                         free_id;
  logic                           accept;

  // EVICTION QUEUE
  evict_entry_t                   incoming;
  evict_entry_t                   queue_head;
  logic                           queue_head_valid;
  logic                           queue_empty;
  logic                           queue_push;
  logic                           queue_pop;
  logic                           candidate_valid;
  evict_entry_t                   candidate;

  // VICTIM READ AND SEND
  logic                           credit_available;
  logic                           victim_req_valid_q;
  slot_t                          victim_req_slot_q;
  wb_id_t                         victim_req_id_q;
  line_addr_t                     victim_req_addr_q;
  logic                           victim_taken;
  logic                           victim_req_free;
  logic                           start_victim;
  logic                           send_evict;
  logic                           serve;
  logic                           flight_valid_q;  // victim data arrives this cycle
  wb_id_t                         flight_id_q;
  line_addr_t                     flight_addr_q;
  logic                           wb_load;
  logic                           wb_valid_q;
  amu_home_wb_flit_t              wb_flit_q;
  amu_wb_ack_evt_t                wb_ack_q;

  // ALLOCATION
  // The lowest free id is picked one-hot from AND reductions and then
  // encoded, which keeps the 40-bit search out of a priority mux chain.
  always_comb begin
    free_id = '0;
    for (int i = 0; i < WB_IDS; i++) begin
      free_onehot[i] = !busy_q[i] && &(busy_q | ~({WB_IDS{1'b1}} >> (WB_IDS - i)));
      free_id |= free_onehot[i] ? wb_id_t'(i) : '0;
    end
  end

  assign free_any = !(&busy_q);

  // The directory takes a line a cycle before its request arrives here, so
  // it may take one only while an id is left over after the arriving request.
  assign evict_ready_o = (free_count_q > count_t'(1))
      || (free_count_q == count_t'(1) && !evict_i.valid);
  assign accept = evict_i.valid && free_any;

  assign incoming.id = free_id;
  assign incoming.slot = evict_i.slot;
  assign incoming.line_addr = evict_i.line_addr;
  assign incoming.dirty = evict_i.dirty;

  // QUEUE
  // Evictions are served in arrival order, one per cycle. An eviction that
  // finds the queue empty and can be served at once never enters it. The
  // queue sits in a RAM macro even at sizes that would fit in flops, because
  // its 40 entries in flops cost more than the macro.
  assign queue_push = accept && !(queue_empty && serve);
  assign queue_pop = !queue_empty && serve;

  amu_coh_ram_fifo #(
      .DEPTH      (WB_IDS),
      .T          (evict_entry_t),
      .FORCE_MACRO(1'b1)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (queue_push),
      .push_data_i (incoming),
      .pop_i       (queue_pop),
      .head_valid_o(queue_head_valid),
      .head_o      (queue_head),
      .empty_o     (queue_empty)
  );

  // An entry still on its way from the RAM to the head holds back the
  // evictions behind it.
  always_comb begin
    if (queue_empty) begin
      candidate_valid = accept;
      candidate = incoming;
    end else begin
      candidate_valid = queue_head_valid;
      candidate = queue_head;
    end
  end

  // SERVE
  // A dirty line spends its WB credit when its victim read is requested, so
  // the data can go straight from the line store to the port. Victim data
  // owns the WB flit register in its cycle, and a clean Evict waits.
  assign credit_available = wb_credit_i;
  assign wb_spend_o = serve;

  assign victim_taken = victim_req_valid_q && victim_gnt_i;
  assign victim_req_free = !victim_req_valid_q || victim_taken;
  assign start_victim = candidate_valid && candidate.dirty && credit_available && victim_req_free;
  assign send_evict = candidate_valid && !candidate.dirty && credit_available && !flight_valid_q;
  assign serve = start_victim || send_evict;

  // VICTIM READ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_req_valid_q <= 1'b0;
      flight_valid_q <= 1'b0;
    end else begin
      if (victim_req_free) begin
        victim_req_valid_q <= start_victim;
      end
      flight_valid_q <= victim_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_victim) begin
      victim_req_slot_q <= candidate.slot;
      victim_req_id_q   <= candidate.id;
      victim_req_addr_q <= candidate.line_addr;
    end
    if (victim_taken) begin
      flight_id_q   <= victim_req_id_q;
      flight_addr_q <= victim_req_addr_q;
    end
  end

  assign victim_req_o.valid = victim_req_valid_q;
  assign victim_req_o.slot = victim_req_slot_q;

  // WB FLIT
  assign wb_load = flight_valid_q || send_evict;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flight_valid_q) begin
      wb_flit_q.kind <= WB_WRITEBACK;
      wb_flit_q.id <= flight_id_q;
      wb_flit_q.line_addr <= flight_addr_q;
    end else if (send_evict) begin
      wb_flit_q.kind <= WB_EVICT;
      wb_flit_q.id <= candidate.id;
      wb_flit_q.line_addr <= candidate.line_addr;
    end
  end

  // The flit is valid for one cycle after it is loaded, so its data needs no
  // enable and is zero unless a victim line arrives.
  always_ff @(posedge clk_i) begin
    wb_flit_q.data <= flight_valid_q ? victim_data_i.data : '0;
  end

  assign home_wb_valid_o = wb_valid_q;
  assign home_wb_flit_o = wb_flit_q;

  // ID STATE
  // Victim data and a clean Evict never load the WB flit in one cycle, so
  // one decoder serves both.
  assign sent_any = flight_valid_q || send_evict;
  assign sent_id = flight_valid_q ? flight_id_q : candidate.id;

  always_comb begin
    for (int i = 0; i < WB_IDS; i++) begin
      alloc[i] = accept && free_onehot[i];
      sent_set[i] = sent_any && sent_id == wb_id_t'(i);
      ack_select[i] = ack_id_i == home_id_t'(i);
      acked[i] = ack_valid_i && ack_select[i] && sent_q[i];
    end
  end

  always_comb begin
    ack_slot = '0;
    for (int i = 0; i < WB_IDS; i++) begin
      ack_slot |= ack_select[i] ? slot_q[i] : '0;
    end
  end

  assign busy_d = (busy_q & ~acked) | alloc;
  assign sent_d = (sent_q & ~acked) | sent_set;
  assign ack_hit_o = |acked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      sent_q       <= '0;
      free_count_q <= count_t'(WB_IDS);
    end else begin
      busy_q       <= busy_d;
      sent_q       <= sent_d;
      free_count_q <= free_count_q - count_t'(accept) + count_t'(ack_hit_o);
    end
  end

  // Each id's line slot runs on its own clock gate, written when the id is taken.
  for (genvar i = 0; i < WB_IDS; i++) begin : g_id
    logic  id_clk;
    slot_t id_slot_q;

    amu_clock_gate u_clock_gate (
        .clk_i(clk_i),
        .en_i (alloc[i]),
        .clk_o(id_clk)
    );

    always_ff @(posedge id_clk) begin
      id_slot_q <= evict_i.slot;
    end

    assign slot_q[i] = id_slot_q;
  end

  // WBACK EVENT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_ack_q <= '0;
    end else begin
      wb_ack_q.valid <= ack_hit_o;
      if (ack_hit_o) begin
        wb_ack_q.slot <= ack_slot;
      end
    end
  end

  assign wb_ack_o = wb_ack_q;
  assign idle_o   = busy_q == '0 && !wb_valid_q && !wb_ack_q.valid;

  // ASSERTIONS
  `AMU_ASSERT(a_wb_evict_accept, evict_i.valid |-> free_any)
  `AMU_ASSERT(a_wb_free_count, int'(free_count_q) == WB_IDS - $countones(busy_q))
  `AMU_ASSERT(a_wb_free_onehot, free_any == $onehot(free_onehot))
  `AMU_ASSERT(a_wb_alloc_onehot, $onehot0(alloc))
  `AMU_ASSERT(a_wb_alloc_free, (alloc & busy_q) == '0)
  `AMU_ASSERT(a_wb_sent_busy, (sent_q & ~busy_q) == '0)
  `AMU_ASSERT(a_wb_sent_once, (sent_set & sent_q) == '0)
  `AMU_ASSERT(a_wb_ack_onehot, $onehot0(acked))
  `AMU_ASSERT(a_wb_one_flit, !(flight_valid_q && send_evict))
  `AMU_ASSERT(a_wb_victim_data, victim_data_i.valid == flight_valid_q)
  `AMU_ASSERT(a_wb_victim_hold,
              (victim_req_valid_q && !victim_gnt_i) |=> victim_req_valid_q && $stable
              (victim_req_slot_q))
  `AMU_ASSERT(a_wb_id_range, home_wb_valid_o |-> 32'(home_wb_flit_o.id) < WB_IDS)
  `AMU_ASSERT_KNOWN(a_wb_evict_valid_known, evict_i.valid)
  `AMU_ASSERT_KNOWN(a_wb_victim_gnt_known, victim_gnt_i)
  `AMU_ASSERT_KNOWN(a_wb_valid_known, home_wb_valid_o)

`ifndef SYNTHESIS
  // Bookkeeping for checks only: evictions waiting in the queue.
  logic [COUNT_W-1:0] check_queue_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_queue_count_q <= '0;
    end else begin
      check_queue_count_q <= check_queue_count_q + COUNT_W'(queue_push) - COUNT_W'(queue_pop);
    end
  end

  `AMU_ASSERT(a_wb_queue_bound, check_queue_count_q <= COUNT_W'($countones(busy_q)))
  `AMU_ASSERT(a_wb_queue_empty, queue_empty == (check_queue_count_q == '0))
`endif

endmodule
