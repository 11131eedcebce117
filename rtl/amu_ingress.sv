// Ingress FIFO behind the front buffer, and the decode of the FIFO head.
module amu_ingress
  import amu_pkg::*;
#(
    parameter bit FP_EN = 1'b0,
    parameter bit SYNC_EN = 1'b0,
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned BARRIERS = amu_pkg::BARRIERS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // FRONT BUFFER
    input  amu_req_flit_t  fab_req_flit_i,
    input  logic           head_valid_i,
    input  amu_req_flit_t  head_i,
    input  logic           head_failed_i,
    input  logic           tail_push_i,
    input  logic           tail_pop_i,
    output req_count_t     tail_count_o,
    output amu_req_flit_t  tail_head_o,
    output logic           tail_head_failed_o,
    // DECODE
    output logic           dec_valid_o,
    output amu_dec_req_t   dec_req_o,
    input  amu_fail_line_t fail_line_i
);

  `include "amu_assert.svh"

  localparam int unsigned TAIL_DEPTH = REQ_CREDITS - 1;
  localparam int unsigned PTR_W = $clog2(TAIL_DEPTH);
  localparam int unsigned WORD_OFFSET_W = $clog2(DATA_W / 8);

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(TAIL_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // TAIL
  // Entries behind the head hold data only and are not reset.
  ptr_t          tail_wr_q;
  ptr_t          tail_rd_q;
  req_count_t    tail_count_q;
  amu_req_flit_t tail_q       [TAIL_DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_wr_q    <= '0;
      tail_rd_q    <= '0;
      tail_count_q <= '0;
    end else begin
      if (tail_push_i) begin
        tail_wr_q <= next_ptr(tail_wr_q);
      end
      if (tail_pop_i) begin
        tail_rd_q <= next_ptr(tail_rd_q);
      end
      tail_count_q <= tail_count_q + req_count_t'(tail_push_i) - req_count_t'(tail_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tail_push_i) begin
      tail_q[tail_wr_q] <= fab_req_flit_i;
    end
  end

  // FAILED FETCH MARKS
  // A Grant with error fails every queued request to its line, so requests
  // that reached the port before the error never fetch the line again.
  logic [TAIL_DEPTH-1:0] tail_failed_q;
  logic [TAIL_DEPTH-1:0] tail_failed_d;
  logic                  port_fails;
  logic [TAIL_DEPTH-1:0] tail_fails;

  function automatic logic fails(line_addr_t line_addr);
    return fail_line_i.valid && (line_addr == fail_line_i.line_addr);
  endfunction

  always_comb begin
    port_fails = fails(fab_req_flit_i.addr[ADDR_W-1:LINE_OFFSET_W]);
    for (int i = 0; i < TAIL_DEPTH; i++) begin
      tail_fails[i] = fails(tail_q[i].addr[ADDR_W-1:LINE_OFFSET_W]);
    end
    tail_failed_d = tail_failed_q | tail_fails;
    if (tail_push_i) begin
      tail_failed_d[tail_wr_q] = port_fails;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_failed_q <= '0;
    end else begin
      tail_failed_q <= tail_failed_d;
    end
  end

  assign tail_count_o = tail_count_q;
  assign tail_head_o = tail_q[tail_rd_q];
  assign tail_head_failed_o = tail_failed_q[tail_rd_q] | tail_fails[tail_rd_q];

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

  assign is_int = head_i.opcode inside {OP_SWAP, OP_CAS, OP_ADD, OP_AND, OP_OR, OP_XOR,
                                        OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX};
  assign is_fadd = head_i.opcode == OP_FADD;
  assign is_arrive = head_i.opcode == OP_BARRIER_ARRIVE;
  assign is_wait_addr = head_i.opcode == OP_WAIT_ADDR;
  assign is_wait_barrier = head_i.opcode == OP_WAIT_BARRIER;
  assign is_known = is_int || is_fadd || is_arrive || is_wait_addr || is_wait_barrier;
  assign is_line = is_int || is_fadd || is_wait_addr;
  assign is_sync = is_arrive || is_wait_barrier;

  assign unsupported = (is_fadd && !FP_EN) || ((is_sync || is_wait_addr) && !SYNC_EN);

  always_comb begin
    size_bad = 1'b0;
    if (is_int || is_wait_addr) begin
      size_bad = !(head_i.size inside {SIZE_4B, SIZE_8B});
    end else if (is_fadd) begin
      size_bad = !(head_i.size inside {SIZE_2B, SIZE_4B});
    end
  end

  always_comb begin
    unique case (head_i.size)
      SIZE_1B: misaligned = 1'b0;
      SIZE_2B: misaligned = head_i.addr[0];
      SIZE_4B: misaligned = |head_i.addr[1:0];
      default: misaligned = |head_i.addr[2:0];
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
    end else if (is_line && head_failed_i) begin
      status = ST_ERR_FETCH;
    end else begin
      status = ST_OK;
    end
  end

  // 16-bit lanes of the 8-byte word
  always_comb begin
    unique case (head_i.size)
      SIZE_8B: lanes = '1;
      SIZE_4B: lanes = head_i.addr[2] ? 4'b1100 : 4'b0011;
      default: lanes = lane_mask_t'(1) << head_i.addr[2:1];
    endcase
  end

  // The class bits are set only for requests that decode without error, so an
  // error never reaches the line or barrier state.
  // Barrier ops ignore their data, so it carries the barrier number for the
  // sync engine in place of the address, which does not reach the pipeline.
  amu_req_flit_t dec_flit;

  always_comb begin
    dec_flit = head_i;
    if (is_sync) begin
      dec_flit.data = '0;
      dec_flit.data[BARRIER_ID_W-1:0] = head_i.addr[BARRIER_ID_W-1:0];
      dec_flit.data[BARRIER_BAD_BIT] = head_i.addr >= addr_t'(BARRIERS);
    end
  end

  assign dec_valid_o = head_valid_i;
  assign dec_req_o.flit = dec_flit;
  assign dec_req_o.status = status;
  assign dec_req_o.line_op = is_line && (status == ST_OK);
  assign dec_req_o.sync_op = is_sync && (status == ST_OK);
  assign dec_req_o.line_addr = head_i.addr[ADDR_W-1:LINE_OFFSET_W];
  assign dec_req_o.word = head_i.addr[LINE_OFFSET_W-1:WORD_OFFSET_W];
  assign dec_req_o.lanes = dec_req_o.line_op ? lanes : '0;

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(DecValidKnown, dec_valid_o)
  `AMU_ASSERT(TailPushKnown, !$isunknown({tail_push_i, tail_pop_i}))
  `AMU_ASSERT(TailBehindHead, (tail_count_q != '0) |-> head_valid_i)
  `AMU_ASSERT(TailBounded, int'(tail_count_q) <= TAIL_DEPTH)
  `AMU_ASSERT(TailNoOverflow, tail_push_i |-> int'(tail_count_q) < TAIL_DEPTH || tail_pop_i)
  `AMU_ASSERT(TailNoUnderflow, tail_pop_i |-> tail_count_q != '0)
  `AMU_ASSERT(PushNeedsHead, tail_push_i |-> head_valid_i)
  `AMU_ASSERT(NoCreditReturnDecoded, dec_valid_o |-> (head_i.opcode != OP_CREDIT_RETURN))

  `AMU_COVER(QueuedRequestFails, dec_valid_o && (status == ST_ERR_FETCH))

endmodule
