// Flop FIFO whose head is registered, so a push into an empty queue is at the head a cycle later.
module amu_hn_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type T = logic
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  T                           push_data_i,
    input  logic                       pop_i,
    output logic                       head_valid_o,
    output T                           head_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  `include "amu_assert.svh"

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  if (DEPTH < 2) begin : g_depth_check
    $error("amu_hn_fifo needs a depth of at least 2");
  end

  T       entry_q  [DEPTH];
  ptr_t   wr_ptr_q;
  ptr_t   rd_ptr_q;
  count_t count_q;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // STORAGE
  // Entries are not reset. Only the pointers and the count say what is valid.
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_q[wr_ptr_q] <= push_data_i;
    end
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + count_t'(push_i) - count_t'(pop_i);
    end
  end

  assign head_valid_o = count_q != '0;
  assign head_o       = entry_q[rd_ptr_q];
  assign count_o      = count_q;

  // ASSERTIONS
  `AMU_ASSERT(NoOverflow, push_i |-> count_q < count_t'(DEPTH))
  `AMU_ASSERT(NoUnderflow, pop_i |-> count_q != '0)
  `AMU_ASSERT(CountInRange, count_q <= count_t'(DEPTH))
  `AMU_ASSERT_KNOWN(PushKnown, push_i)
  `AMU_ASSERT_KNOWN(PopKnown, pop_i)
  `AMU_ASSERT(HeadKnown, head_valid_o |-> !$isunknown(head_o))

  `AMU_COVER(Full, count_q == count_t'(DEPTH))
  `AMU_COVER(PushIntoEmpty, push_i && count_q == '0)

endmodule
