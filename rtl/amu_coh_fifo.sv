// Small first-in first-out queue in flops.
`include "amu_assert.svh"

module amu_coh_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type T = logic
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  T                           push_data_i,
    input  logic                       pop_i,
    output T                           head_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  T       mem_q    [DEPTH];
  ptr_t   wr_ptr_q;
  ptr_t   rd_ptr_q;
  count_t count_q;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // STORAGE
  // Every entry runs on its own clock gate, opened by a push to it.
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic entry_clk;
    T     entry_q;

    amu_clock_gate u_clock_gate (
        .clk_i(clk_i),
        .en_i (push_i && wr_ptr_q == ptr_t'(i)),
        .clk_o(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= push_data_i;
    end

    assign mem_q[i] = entry_q;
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

  assign head_o  = mem_q[rd_ptr_q];
  assign count_o = count_q;

  // ASSERTIONS
  `AMU_ASSERT(a_fifo_no_overflow, push_i |-> (count_q < count_t'(DEPTH)) || pop_i)
  `AMU_ASSERT(a_fifo_no_underflow, pop_i |-> count_q != '0)
  `AMU_ASSERT(a_fifo_count_range, count_q <= count_t'(DEPTH))
  `AMU_ASSERT_KNOWN(a_fifo_push_known, push_i)
  `AMU_ASSERT_KNOWN(a_fifo_pop_known, pop_i)

endmodule
