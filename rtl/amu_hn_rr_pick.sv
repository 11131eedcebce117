// Round-robin pick of one request, starting above the last one taken.
module amu_hn_rr_pick #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] req_i,
    output logic [WIDTH-1:0] grant_o,
    input  logic             take_i    // grant_o was taken this cycle
);

  `include "amu_assert.svh"

  logic [WIDTH-1:0] above_q;  // positions above the last grant taken
  logic [WIDTH-1:0] upper_lowest;
  logic [WIDTH-1:0] upper_upto;
  logic [WIDTH-1:0] any_lowest;
  logic [WIDTH-1:0] any_upto;
  logic [WIDTH-1:0] grant_upto;

  amu_hn_lowest_one #(
      .WIDTH(WIDTH)
  ) u_upper (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vec_i   (req_i & above_q),
      .lowest_o(upper_lowest),
      .upto_o  (upper_upto)
  );

  amu_hn_lowest_one #(
      .WIDTH(WIDTH)
  ) u_any (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vec_i   (req_i),
      .lowest_o(any_lowest),
      .upto_o  (any_upto)
  );

  assign grant_o    = (|(req_i & above_q)) ? upper_lowest : any_lowest;
  assign grant_upto = (|(req_i & above_q)) ? upper_upto : any_upto;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (take_i) begin
      above_q <= grant_upto << 1;
    end
  end

  // ASSERTIONS
  `AMU_ASSERT(TakeGranted, take_i |-> (|grant_o))
  `AMU_ASSERT(GrantOneHot, $onehot0(grant_o))

endmodule
