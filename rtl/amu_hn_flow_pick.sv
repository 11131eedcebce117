// Round-robin pick of one request, starting above the one taken last.
module amu_hn_flow_pick #(
    parameter int unsigned WIDTH   = 8,
    parameter int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [  WIDTH-1:0] request_i,
    input  logic               taken_i,    // the pick was used this cycle
    output logic               valid_o,
    output logic [  WIDTH-1:0] onehot_o,
    output logic [INDEX_W-1:0] index_o
);

  `include "amu_assert.svh"

  logic [WIDTH-1:0] onehot;

  assign valid_o  = request_i != '0;
  assign onehot_o = onehot;

  if (WIDTH == 1) begin : g_single
    assign onehot  = request_i;
    assign index_o = '0;

    logic unused_taken;
    assign unused_taken = taken_i;
  end else begin : g_round_robin
    // Bit k is set when any bit from 0 to k is. Doubling shifts keep the
    // depth at log2 of the width.
    function automatic logic [WIDTH-1:0] prefix_or(input logic [WIDTH-1:0] vec);
      logic [WIDTH-1:0] acc;
      acc = vec;
      for (int shift = 1; shift < WIDTH; shift = shift * 2) begin
        acc = acc | (acc << shift);
      end
      return acc;
    endfunction

    function automatic logic [WIDTH-1:0] lowest(input logic [WIDTH-1:0] vec);
      return vec & ~(prefix_or(vec) << 1);
    endfunction

    logic [WIDTH-1:0] above_q;  // positions above the last pick
    logic [WIDTH-1:0] upper;

    // PICK
    assign upper  = request_i & above_q;
    assign onehot = (upper != '0) ? lowest(upper) : lowest(request_i);

    always_comb begin
      for (int bit_index = 0; bit_index < INDEX_W; bit_index++) begin
        logic [WIDTH-1:0] select;
        for (int k = 0; k < WIDTH; k++) begin
          select[k] = ((k >> bit_index) & 1) != 0;
        end
        index_o[bit_index] = |(onehot & select);
      end
    end

    // POINTER
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        above_q <= '0;
      end else if (taken_i && valid_o) begin
        above_q <= prefix_or(onehot) << 1;
      end
    end

    `AMU_COVER(PickWraps, valid_o && upper == '0 && above_q != '0)
  end

  // ASSERTIONS
  `AMU_ASSERT(PickOneHot, $onehot0(onehot_o))
  `AMU_ASSERT(PickIsRequested, (onehot_o & ~request_i) == '0)
  `AMU_ASSERT(PickWhenAny, valid_o == (onehot_o != '0))
  `AMU_ASSERT_KNOWN(TakenKnown, taken_i)

endmodule
