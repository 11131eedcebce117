// Credit counter of one outbound channel.
module amu_hn_credit
  import amu_hn_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic link_up_i,   // the peer returns credits only once it sees link-up
    input  logic credit_i,
    input  logic send_i,
    output logic credit_ok_o
);

  `include "amu_assert.svh"

  credit_t count_q;
  credit_t count_d;
  logic    gain;

  // COUNT
  assign gain = link_up_i && credit_i;

  always_comb begin
    count_d = count_q + credit_t'(gain) - credit_t'(send_i);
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

  assign credit_ok_o = count_q != '0;

  // ASSERTIONS
  `AMU_ASSERT(SendHasCredit, send_i |-> count_q != '0)
  `AMU_ASSERT(NoOverflow, gain && !send_i |-> count_q < credit_t'(MAX_PEER_CREDITS))
  `AMU_ASSERT_KNOWN(CreditKnown, credit_i)
  `AMU_ASSERT_KNOWN(SendKnown, send_i)

  `AMU_COVER(LastCreditSpent, send_i && !gain && count_q == credit_t'(1))
  `AMU_COVER(PeerMaximum, count_q == credit_t'(MAX_PEER_CREDITS))

endmodule
