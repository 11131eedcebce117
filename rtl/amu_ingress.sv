// Request port with its credits, the ingress FIFO and the decode of the FIFO head.
module amu_ingress
  import amu_pkg::*;
#(
    parameter bit FP_EN   = 1'b0,
    parameter bit SYNC_EN = 1'b0
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           link_up_i,
    input  logic           fab_req_valid_i,
    input  amu_req_flit_t  fab_req_flit_i,
    output logic           fab_req_credit_o,
    output logic           dec_valid_o,
    output amu_dec_req_t   dec_req_o,
    input  logic           dec_ready_i,
    input  amu_fail_line_t fail_line_i,
    input  logic           drain_i,
    output logic           credits_home_o
);

  `include "amu_assert.svh"

  localparam int unsigned DEPTH = REQ_CREDITS;
  localparam int unsigned TAIL_DEPTH = DEPTH - 1;
  localparam int unsigned PTR_W = $clog2(TAIL_DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WORD_OFFSET_W = $clog2(DATA_W / 8);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(TAIL_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // STATE
  logic          head_valid_q;
  logic          head_valid_d;
  amu_req_flit_t head_q;
  amu_req_flit_t head_d;
  ptr_t          tail_wr_q;
  ptr_t          tail_rd_q;
  count_t        tail_count_q;

  count_t        credits_q;  // freed entries whose credit has not been returned
  count_t        credits_d;
  logic          credit_q;
  logic          credit_d;

  // PORT AND FIFO CONTROL
  logic          credit_return;
  logic          full;
  logic          push;
  logic          pop;
  logic          head_free;
  logic          head_load;
  logic          tail_push;
  logic          tail_pop;
  count_t        occupancy;
  count_t        freed;

  assign credit_return = fab_req_valid_i && (fab_req_flit_i.opcode == OP_CREDIT_RETURN);
  assign occupancy = count_t'(head_valid_q) + tail_count_q;
  assign full = occupancy == count_t'(DEPTH);

  // A flit on a full FIFO breaks the credit protocol and is dropped.
  assign push = fab_req_valid_i && !credit_return && !full;
  assign pop = head_valid_q && dec_ready_i;

  // The head takes the oldest tail entry, or the port flit when the tail is empty.
  assign head_free = !head_valid_q || pop;
  assign tail_pop = head_free && (tail_count_q != '0);
  assign tail_push = push && !(head_free && (tail_count_q == '0));
  assign head_load = tail_pop || push;

  // Entries behind the head hold data only and are not reset.
  amu_req_flit_t                  tail_q        [TAIL_DEPTH];

  // FAILED FETCH MARKS
  // A Grant with error fails every queued request to its line, so requests
  // that reached the port before the error never fetch the line again.
  logic                           head_failed_q;
  logic                           head_failed_d;
  logic          [TAIL_DEPTH-1:0] tail_failed_q;
  logic          [TAIL_DEPTH-1:0] tail_failed_d;
  logic                           port_fails;
  logic                           head_fails;
  logic          [TAIL_DEPTH-1:0] tail_fails;

  function automatic logic fails(line_addr_t line_addr);
    return fail_line_i.valid && (line_addr == fail_line_i.line_addr);
  endfunction

  always_comb begin
    port_fails = fails(fab_req_flit_i.addr[ADDR_W-1:LINE_OFFSET_W]);
    head_fails = fails(head_q.addr[ADDR_W-1:LINE_OFFSET_W]);
    for (int i = 0; i < TAIL_DEPTH; i++) begin
      tail_fails[i] = fails(tail_q[i].addr[ADDR_W-1:LINE_OFFSET_W]);
    end
  end

  always_comb begin
    tail_failed_d = tail_failed_q | tail_fails;
    if (tail_push) begin
      tail_failed_d[tail_wr_q] = port_fails;
    end
    head_failed_d = head_failed_q | head_fails;
    if (head_free) begin
      if (tail_pop) begin
        head_failed_d = tail_failed_q[tail_rd_q] | tail_fails[tail_rd_q];
      end else begin
        head_failed_d = port_fails;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_failed_q <= 1'b0;
      tail_failed_q <= '0;
    end else begin
      head_failed_q <= head_failed_d;
      tail_failed_q <= tail_failed_d;
    end
  end

  always_comb begin
    head_valid_d = head_valid_q;
    head_d = head_q;
    if (head_free) begin
      head_valid_d = head_load;
      if (tail_pop) begin
        head_d = tail_q[tail_rd_q];
      end else if (push) begin
        head_d = fab_req_flit_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      tail_wr_q    <= '0;
      tail_rd_q    <= '0;
      tail_count_q <= '0;
    end else begin
      head_valid_q <= head_valid_d;
      if (head_free && head_load) begin
        head_q <= head_d;
      end
      if (tail_push) begin
        tail_wr_q <= next_ptr(tail_wr_q);
      end
      if (tail_pop) begin
        tail_rd_q <= next_ptr(tail_rd_q);
      end
      tail_count_q <= tail_count_q + count_t'(tail_push) - count_t'(tail_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tail_push) begin
      tail_q[tail_wr_q] <= fab_req_flit_i;
    end
  end

  // CREDITS
  // The counter starts full, so the first credits after link-up are the initial grant.
  assign freed = count_t'(pop) + count_t'(credit_return);
  assign credit_d = link_up_i && !drain_i && ((credits_q != '0) || (freed != '0));
  assign credits_d = credits_q + freed - count_t'(credit_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= count_t'(DEPTH);
      credit_q  <= 1'b0;
    end else begin
      credits_q <= credits_d;
      credit_q  <= credit_d;
    end
  end

  assign fab_req_credit_o = credit_q;
  assign credits_home_o   = (credits_q == count_t'(DEPTH)) && (occupancy == '0);

  // DECODE
  logic        is_int;
  logic        is_fadd;
  logic        is_arrive;
  logic        is_wait_addr;
  logic        is_wait_barrier;
  logic        is_known;
  logic        is_line;
  logic        is_sync;
  logic        unsupported;
  logic        size_bad;
  logic        misaligned;
  amu_status_e status;
  lane_mask_t  lanes;

  assign is_int = head_q.opcode inside {OP_SWAP, OP_CAS, OP_ADD, OP_AND, OP_OR, OP_XOR,
                                        OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX};
  assign is_fadd = head_q.opcode == OP_FADD;
  assign is_arrive = head_q.opcode == OP_BARRIER_ARRIVE;
  assign is_wait_addr = head_q.opcode == OP_WAIT_ADDR;
  assign is_wait_barrier = head_q.opcode == OP_WAIT_BARRIER;
  assign is_known = is_int || is_fadd || is_arrive || is_wait_addr || is_wait_barrier;
  assign is_line = is_int || is_fadd || is_wait_addr;
  assign is_sync = is_arrive || is_wait_barrier;

  assign unsupported = (is_fadd && !FP_EN) || ((is_sync || is_wait_addr) && !SYNC_EN);

  always_comb begin
    size_bad = 1'b0;
    if (is_int || is_wait_addr) begin
      size_bad = !(head_q.size inside {SIZE_4B, SIZE_8B});
    end else if (is_fadd) begin
      size_bad = !(head_q.size inside {SIZE_2B, SIZE_4B});
    end
  end

  always_comb begin
    unique case (head_q.size)
      SIZE_1B: misaligned = 1'b0;
      SIZE_2B: misaligned = head_q.addr[0];
      SIZE_4B: misaligned = |head_q.addr[1:0];
      default: misaligned = |head_q.addr[2:0];
    endcase
  end

  always_comb begin
    if (!is_known) begin
      status = ST_ERR_OPCODE;
    end else if (unsupported) begin
      status = ST_ERR_UNSUPPORTED;
    end else if (size_bad) begin
      status = ST_ERR_SIZE;
    end else if (is_line && misaligned) begin
      status = ST_ERR_ALIGN;
    end else if (is_line && head_failed_q) begin
      status = ST_ERR_FETCH;
    end else begin
      status = ST_OK;
    end
  end

  // 16-bit lanes of the 8-byte word
  always_comb begin
    unique case (head_q.size)
      SIZE_8B: lanes = '1;
      SIZE_4B: lanes = head_q.addr[2] ? 4'b1100 : 4'b0011;
      default: lanes = lane_mask_t'(1) << head_q.addr[2:1];
    endcase
  end

  // The class bits are set only for requests that decode without error, so an
  // error never reaches the line or barrier state.
  // Barrier ops ignore their data, so it carries the barrier number for the
  // sync engine in place of the address, which does not reach the pipeline.
  amu_req_flit_t dec_flit;

  always_comb begin
    dec_flit = head_q;
    if (is_sync) begin
      dec_flit.data = '0;
      dec_flit.data[BARRIER_ID_W-1:0] = head_q.addr[BARRIER_ID_W-1:0];
      dec_flit.data[BARRIER_BAD_BIT] = |head_q.addr[ADDR_W-1:BARRIER_ID_W];
    end
  end

  assign dec_valid_o = head_valid_q;
  assign dec_req_o.flit = dec_flit;
  assign dec_req_o.status = status;
  assign dec_req_o.line_op = is_line && (status == ST_OK);
  assign dec_req_o.sync_op = is_sync && (status == ST_OK);
  assign dec_req_o.line_addr = head_q.addr[ADDR_W-1:LINE_OFFSET_W];
  assign dec_req_o.word = head_q.addr[LINE_OFFSET_W-1:WORD_OFFSET_W];
  assign dec_req_o.lanes = dec_req_o.line_op ? lanes : '0;

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(ReqValidKnown, fab_req_valid_i)
  `AMU_ASSERT(ReqFlitKnown, fab_req_valid_i |-> !$isunknown(fab_req_flit_i))
  `AMU_ASSERT(DecReadyKnown, dec_valid_o |-> !$isunknown(dec_ready_i))
  `AMU_ASSERT_KNOWN(DecValidKnown, dec_valid_o)
  `AMU_ASSERT_KNOWN(CreditKnown, fab_req_credit_o)
  `AMU_ASSERT_KNOWN(CreditsHomeKnown, credits_home_o)

  // Credit protocol: the fabric sends only on a credit it holds.
  `AMU_ASSERT(NoFlitWhenFull, fab_req_valid_i |-> !full)
  `AMU_ASSERT(FlitHasCredit, fab_req_valid_i |-> int'(credits_q) + int'(occupancy) < DEPTH)
  `AMU_ASSERT(CreditsBounded, int'(credits_q) + int'(occupancy) <= DEPTH)
  `AMU_ASSERT(CreditOnlyLinkedUp, fab_req_credit_o |-> $past(link_up_i) && !$past(drain_i))

  // FIFO
  `AMU_ASSERT(TailBehindHead, (tail_count_q != '0) |-> head_valid_q)
  `AMU_ASSERT(TailBounded, int'(tail_count_q) <= TAIL_DEPTH)
  `AMU_ASSERT(DecHeldUntilReady, dec_valid_o && !dec_ready_i |=> dec_valid_o && $stable
                                 (dec_req_o.flit))
  `AMU_ASSERT(NoCreditReturnDecoded, dec_valid_o |-> (head_q.opcode != OP_CREDIT_RETURN))
  `AMU_ASSERT(HomeMeansEmpty, credits_home_o |-> !dec_valid_o)

  `AMU_COVER(FifoFull, full)
  `AMU_COVER(BypassIntoHead, push && !head_valid_q)
  `AMU_COVER(PopAndCreditReturn, pop && credit_return)
  `AMU_COVER(QueuedRequestFails, dec_valid_o && (status == ST_ERR_FETCH))

endmodule
