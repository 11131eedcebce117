// Credit counter of one outbound home channel.
`include "amu_assert.svh"

module amu_coh_credit
  import amu_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic link_up_i,   // the peer zeroes its count while low
    input  logic credit_i,
    input  logic spend_i,
    output logic available_o
);

  credit_t count_q;
  credit_t count_d;
  logic    credit_in;

  // COUNT
  assign credit_in = link_up_i && credit_i && (count_q != '1 || spend_i);

  always_comb begin
    count_d = count_q + credit_t'(credit_in) - credit_t'(spend_i);
    if (!link_up_i) begin
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign available_o = count_q != '0;

  // ASSERTIONS
  `AMU_ASSERT(a_credit_no_underflow, spend_i |-> count_q != '0)
  `AMU_ASSERT(a_credit_no_overflow, (link_up_i && credit_i && !spend_i) |-> count_q != '1)
  `AMU_ASSERT_KNOWN(a_credit_in_known, credit_i)
  `AMU_ASSERT_KNOWN(a_credit_spend_known, spend_i)

endmodule
