// Lowest set bit of a vector and the prefix OR below it.
module amu_hn_lowest_one #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,     // assertions only
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] vec_i,
    output logic [WIDTH-1:0] lowest_o,
    output logic [WIDTH-1:0] upto_o     // set from the lowest set bit upwards
);

  `include "amu_assert.svh"

  // Kogge-Stone prefix OR, log2(WIDTH) levels
  function automatic logic [WIDTH-1:0] prefix_or(input logic [WIDTH-1:0] vec);
    logic [WIDTH-1:0] acc;
    acc = vec;
    for (int span = 1; span < WIDTH; span = span * 2) begin
      acc = acc | (acc << span);
    end
    return acc;
  endfunction

  assign upto_o   = prefix_or(vec_i);
  assign lowest_o = vec_i & ~(upto_o << 1);

  // ASSERTIONS
  `AMU_ASSERT(LowestOneHot, $onehot0(lowest_o))
  `AMU_ASSERT(LowestIsSet, (lowest_o & ~vec_i) == '0)
  `AMU_ASSERT(LowestWhenAny, (vec_i == '0) == (lowest_o == '0))

endmodule
