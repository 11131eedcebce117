// Error events of the flows: memory read errors and GrantAcks that no Grant waits for.
module amu_hn_flow_err
  import amu_hn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        read_error_i,
    input  hn_rec_t     read_rec_i,    // record of the tracker whose read failed
    input  logic        stray_gack_i,  // a GrantAck that no Grant waits for
    input  node_t       gack_node_i,
    input  id_t         gack_id_i,
    input  line_addr_t  gack_line_i,
    output hn_err_evt_t err_o
);

  `include "amu_assert.svh"

  hn_err_evt_t mem_evt;
  hn_err_evt_t gack_evt;
  hn_err_evt_t mem_slot_q;
  hn_err_evt_t gack_slot_q;
  hn_err_evt_t mem_next;
  hn_err_evt_t gack_next;
  logic        mem_turn_q;
  logic        send_mem;
  logic        send_gack;

  always_comb begin
    mem_evt                         = '0;
    mem_evt.node                    = read_rec_i.node;
    mem_evt.id                      = read_rec_i.id;
    mem_evt.op                      = read_rec_i.op;
    mem_evt.line_addr               = read_rec_i.line_addr;
    mem_evt.bits[ERR_BIT_MEM_READ]  = read_error_i;

    gack_evt                        = '0;
    gack_evt.node                   = gack_node_i;
    gack_evt.id                     = gack_id_i;
    gack_evt.op                     = OP_SRSP;
    gack_evt.line_addr              = gack_line_i;
    gack_evt.bits[ERR_BIT_PROTOCOL] = stray_gack_i;
  end

  // SLOTS
  // A read error and a stray GrantAck can meet in a cycle. Each kind has a
  // slot that holds it until the output is free, and the kinds take turns.
  // A second event of a kind whose slot is full is dropped, because its
  // status bit is already on the way and the capture keeps the first error.
  assign mem_next  = (mem_slot_q.bits != '0) ? mem_slot_q : mem_evt;
  assign gack_next = (gack_slot_q.bits != '0) ? gack_slot_q : gack_evt;
  assign send_mem  = mem_next.bits != '0 && (mem_turn_q || gack_next.bits == '0);
  assign send_gack = gack_next.bits != '0 && !send_mem;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o       <= '0;
      mem_slot_q  <= '0;
      gack_slot_q <= '0;
      mem_turn_q  <= 1'b0;
    end else begin
      err_o       <= send_mem ? mem_next : (send_gack ? gack_next : '0);
      mem_slot_q  <= send_mem ? '0 : mem_next;
      gack_slot_q <= send_gack ? '0 : gack_next;
      if (send_mem || send_gack) begin
        mem_turn_q <= send_gack;
      end
    end
  end

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(ReadErrorKnown, read_error_i)
  `AMU_ASSERT_KNOWN(StrayGackKnown, stray_gack_i)
  `AMU_ASSERT(OneKindOut, $onehot0({err_o.bits[ERR_BIT_MEM_READ], err_o.bits[ERR_BIT_PROTOCOL]}))
  `AMU_ASSERT(
      OnlyFlowBits,
      (err_o.bits & ~(ERR_BITS'(1) << ERR_BIT_MEM_READ) & ~(ERR_BITS'(1) << ERR_BIT_PROTOCOL)) == '0)
  `AMU_ASSERT(FieldsKnown, err_o.bits != '0 |-> !$isunknown(err_o))

  `AMU_COVER(ErrorsMeet, mem_evt.bits != '0 && gack_evt.bits != '0)
  `AMU_COVER(SlotDrops, mem_slot_q.bits != '0 && !send_mem && mem_evt.bits != '0)

endmodule
