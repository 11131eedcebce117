// Credit counter of one outbound home channel.
`include "amu_assert.svh"

module amu_coh_credit
  import amu_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic link_up_i,    // the peer zeroes its count while low
    input  logic credit_i,
    input  logic spend_i,
    output logic available_o,
    output logic all_back_o    // every credit the peer has shown us is back
);

  credit_t count_q;
  credit_t count_d;
  credit_t count_kept;  // count if nothing is spent
  credit_t count_spent;  // count if one credit is spent
  logic    credit_in;

  // COUNT
  // The SRSP spend comes late from the snoop answer pick, so both counts are
  // formed ahead from the count and the credit input, and the spend picks
  // one. A spend always leaves room for a credit coming in.
  assign credit_in   = link_up_i && credit_i && (count_q != '1 || spend_i);
  assign count_kept  = count_q + credit_t'(link_up_i && credit_i && count_q != '1);
  assign count_spent = count_q + credit_t'(link_up_i && credit_i) - credit_t'(1);

  always_comb begin
    count_d = spend_i ? count_spent : count_kept;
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

  // PEAK
  // The peer's receive entries are not known here. The largest count held
  // since link-up stands for them, which is exact once the channel has been
  // idle with every credit back, as it is after the initial grant.
  credit_t peak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q <= '0;
    end else if (!link_up_i) begin
      peak_q <= '0;
    end else if (count_q > peak_q) begin
      peak_q <= count_q;
    end
  end

  assign all_back_o = count_q >= peak_q;

  // ASSERTIONS
  `AMU_ASSERT(a_credit_no_underflow, spend_i |-> count_q != '0)
  `AMU_ASSERT(a_credit_count_step,
              link_up_i |-> count_d == count_q + credit_t'(credit_in) - credit_t'(spend_i))
  `AMU_ASSERT(a_credit_no_overflow, (link_up_i && credit_i && !spend_i) |-> count_q != '1)
  `AMU_ASSERT_KNOWN(a_credit_in_known, credit_i)
  `AMU_ASSERT_KNOWN(a_credit_spend_known, spend_i)
  `AMU_ASSERT(a_credit_peak_kept, $past(link_up_i) && link_up_i |-> peak_q >= $past(peak_q))

endmodule
