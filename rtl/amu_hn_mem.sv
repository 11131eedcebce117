// Memory side: MRD requests, write slots and the handling of MRSP read data and write acks.
module amu_hn_mem
  import amu_hn_pkg::*;
#(
    // The top-level size shadows the package default on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned WRITE_SLOTS = amu_hn_pkg::WRITE_SLOTS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  hn_mrd_req_t   mrd_i,
    output logic          mrd_ready_o,
    input  logic          mrd_credit_ok_i,
    output logic          mrd_send_o,
    output logic          mrd_valid_o,
    output hn_mrd_flit_t  mrd_flit_o,
    output logic          slot_avail_o,
    output slot_t         slot_free_o,
    input  hn_slot_take_t slot_take_i,
    input  logic          mrsp_head_valid_i,
    input  hn_mrsp_flit_t mrsp_head_i,
    output logic          mrsp_pop_o,
    output hn_buf_wr_t    mem_wr_o,
    input  logic          mem_wr_ready_i,
    output hn_mem_done_t  mem_done_o,
    output hn_err_evt_t   err_o
);

  `include "amu_assert.svh"

  localparam int unsigned INDEX_W = $clog2(WRITE_SLOTS);

  typedef logic [INDEX_W-1:0] index_t;

  if (WRITE_SLOTS < 2 || WRITE_SLOTS > (1 << SLOT_W)) begin : g_size_check
    $error("amu_hn_mem needs 2 to 64 write slots");
  end

  // MRD
  // The output register is loaded every cycle, so one read can leave per
  // cycle while a credit is held.
  logic         mrd_valid_q;
  hn_mrd_flit_t mrd_flit_q;

  assign mrd_ready_o = mrd_credit_ok_i;
  assign mrd_send_o  = mrd_i.valid && mrd_credit_ok_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrd_valid_q <= 1'b0;
      mrd_flit_q  <= '0;
    end else begin
      mrd_valid_q <= mrd_send_o;
      if (mrd_send_o) begin
        mrd_flit_q.tag       <= mrd_i.trk;
        mrd_flit_q.line_addr <= mrd_i.line_addr;
      end
    end
  end

  assign mrd_valid_o = mrd_valid_q;
  assign mrd_flit_o  = mrd_flit_q;

  // WRITE SLOT RECORDS
  typedef struct packed {
    line_addr_t line_addr;
    node_t      node;
    id_t        id;
    hn_op_e     op;
  } slot_rec_t;

  logic      [WRITE_SLOTS-1:0] busy_q;
  logic      [WRITE_SLOTS-1:0] take_vec;
  logic      [WRITE_SLOTS-1:0] ack_vec;
  slot_rec_t                   slot_rec_q [WRITE_SLOTS];
  index_t                      take_index;

  assign take_index = slot_take_i.slot[INDEX_W-1:0];

  always_ff @(posedge clk_i) begin
    if (slot_take_i.valid) begin
      slot_rec_q[take_index] <= '{
          line_addr: slot_take_i.line_addr,
          node: slot_take_i.node,
          id: slot_take_i.id,
          op: slot_take_i.op
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~ack_vec) | take_vec;
    end
  end

  // FREE SLOT PICK
  // Both candidates come from flops, whether or not the offered slot is taken
  // this cycle, and the take only selects between them. A slot freed by an
  // ack is offered from the next cycle.
  logic  [WRITE_SLOTS-1:0] free_now;
  logic  [WRITE_SLOTS-1:0] free_after_take;
  logic  [WRITE_SLOTS-1:0] offered_vec;
  logic                    slot_avail_q;
  slot_t                   slot_free_q;
  slot_t                   pick_now;
  slot_t                   pick_after_take;

  function automatic slot_t lowest_slot(logic [WRITE_SLOTS-1:0] vec);
    slot_t slot = '0;
    for (int i = WRITE_SLOTS - 1; i >= 0; i--) begin
      if (vec[i]) begin
        slot = slot_t'(i);
      end
    end
    return slot;
  endfunction

  assign offered_vec = WRITE_SLOTS'(1) << slot_free_q;
  assign take_vec = slot_take_i.valid ? (WRITE_SLOTS'(1) << slot_take_i.slot) : '0;
  assign free_now = ~busy_q;
  assign free_after_take = free_now & ~offered_vec;
  assign pick_now = lowest_slot(free_now);
  assign pick_after_take = lowest_slot(free_after_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_avail_q <= 1'b1;
      slot_free_q  <= '0;
    end else if (slot_take_i.valid) begin
      slot_avail_q <= |free_after_take;
      slot_free_q  <= pick_after_take;
    end else begin
      slot_avail_q <= |free_now;
      slot_free_q  <= pick_now;
    end
  end

  assign slot_avail_o = slot_avail_q;
  assign slot_free_o  = slot_free_q;

  // MRSP
  // Read data waits at the head until the line buffer takes it. A read error
  // and a write ack leave the FIFO at once.
  logic      is_ack;
  logic      ack_in_range;
  logic      ack_known;
  slot_t     ack_slot;
  index_t    ack_index;
  slot_rec_t ack_rec;
  logic      data_write;

  assign is_ack = mrsp_head_i.kind == MRSP_WRITE_ACK;
  assign ack_slot = mrsp_head_i.tag[SLOT_W-1:0];
  assign ack_index = ack_slot[INDEX_W-1:0];
  assign ack_in_range = (mrsp_head_i.tag[TRK_W-1:INDEX_W] == '0) && (int'(ack_slot) < WRITE_SLOTS);
  assign ack_known = ack_in_range && busy_q[ack_index];
  assign ack_rec = slot_rec_q[ack_index];
  assign data_write = mrsp_head_valid_i && !is_ack && !mrsp_head_i.error;

  assign mrsp_pop_o = mrsp_head_valid_i && (is_ack || mrsp_head_i.error || mem_wr_ready_i);
  assign ack_vec = (mrsp_head_valid_i && is_ack && ack_known) ? (WRITE_SLOTS'(1) << ack_slot) : '0;

  always_comb begin
    mem_wr_o         = '0;
    mem_wr_o.valid   = data_write;
    mem_wr_o.trk     = mrsp_head_i.tag;
    mem_wr_o.data    = mrsp_head_i.data;

    mem_done_o       = '0;
    mem_done_o.valid = mrsp_pop_o && !is_ack;
    mem_done_o.trk   = mrsp_head_i.tag;
    mem_done_o.error = mrsp_head_i.error;
  end

  // ERRORS
  // A write error is reported against the slot's own record, because the
  // tracker that wrote it may already serve another line.
  hn_err_evt_t err_d;
  hn_err_evt_t err_q;

  always_comb begin
    err_d = '0;
    if (mrsp_head_valid_i && is_ack) begin
      if (!ack_known) begin
        err_d.bits[ERR_BIT_PROTOCOL] = 1'b1;
      end else if (mrsp_head_i.error) begin
        err_d.bits[ERR_BIT_MEM_WRITE] = 1'b1;
        err_d.node                    = ack_rec.node;
        err_d.id                      = ack_rec.id;
        err_d.op                      = ack_rec.op;
        err_d.line_addr               = ack_rec.line_addr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(MrdValidKnown, mrd_i.valid)
  `AMU_ASSERT(MrdFieldsKnown, mrd_i.valid |-> !$isunknown({mrd_i.trk, mrd_i.line_addr}))
  `AMU_ASSERT(MrdSendHasCredit, mrd_send_o |-> mrd_credit_ok_i)
  `AMU_ASSERT(MrdHeldUntilReady, mrd_i.valid && !mrd_ready_o |=> mrd_i.valid && $stable(mrd_i.trk))

  `AMU_ASSERT_KNOWN(TakeKnown, slot_take_i.valid)
  `AMU_ASSERT(TakeFieldsKnown, slot_take_i.valid |-> !$isunknown(slot_take_i))
  `AMU_ASSERT(TakeOffered, slot_take_i.valid |-> slot_avail_q && slot_take_i.slot == slot_free_q)
  `AMU_ASSERT(TakeNeverTwice, slot_take_i.valid |-> !busy_q[take_index])
  `AMU_ASSERT(OfferedIsFree, slot_avail_q |-> !busy_q[slot_free_q[INDEX_W-1:0]])
  `AMU_ASSERT(OfferedInRange, int'(slot_free_q) < WRITE_SLOTS)
  `AMU_ASSERT(AvailWhenFree, $past(busy_q != '1) && !$past(slot_take_i.valid) |-> slot_avail_q)

  `AMU_ASSERT_KNOWN(HeadValidKnown, mrsp_head_valid_i)
  `AMU_ASSERT(HeadKnown, mrsp_head_valid_i |-> !$isunknown(mrsp_head_i))
  `AMU_ASSERT(WriteReadyKnown, data_write |-> !$isunknown(mem_wr_ready_i))
  `AMU_ASSERT(DoneWithWrite,
              mem_done_o.valid && !mem_done_o.error |-> mem_wr_o.valid && mem_wr_ready_i)
  `AMU_ASSERT_KNOWN(ErrKnown, err_o)

  `AMU_COVER(AllSlotsBusy, busy_q == '1)
  `AMU_COVER(TakeAndAckMeet, slot_take_i.valid && ack_vec != '0)
  `AMU_COVER(WriteError, err_d.bits[ERR_BIT_MEM_WRITE])
  `AMU_COVER(UnknownAck, err_d.bits[ERR_BIT_PROTOCOL])
  `AMU_COVER(ReadError, mem_done_o.valid && mem_done_o.error)
  `AMU_COVER(DataWaitsForBuffer, data_write && !mem_wr_ready_i)

endmodule
