// Inbound channel: the credits its peer holds, the front FIFO and the credit return.
module amu_hn_inbound #(
    parameter int unsigned DEPTH = 4,
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic link_up_i,
    input  logic valid_i,
    input  T     flit_i,
    output logic credit_o,
    output logic drop_o,        // flit sent without a credit
    output logic head_valid_o,
    output T     head_o,
    input  logic pop_i
);

  `include "amu_assert.svh"

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [COUNT_W-1:0] count_t;

  count_t held_q;  // credits the peer holds
  count_t held_d;
  count_t owed_q;  // free entries whose credit has not been returned
  count_t owed_d;
  count_t fifo_count;
  logic   credit_q;
  logic   credit_d;
  logic   accept;
  logic   pop;

  // ACCEPT OR DROP
  // A credit counts as held from the cycle credit_o shows it.
  assign accept = valid_i && (held_q != '0);
  assign drop_o = valid_i && (held_q == '0);
  assign pop    = pop_i && head_valid_o;

  // CREDIT RETURN
  // The counter starts at the full depth, so the first credits after link-up
  // are the initial grant. A pop is returned in the next cycle when nothing
  // older is owed.
  assign credit_d = link_up_i && ((owed_q != '0) || pop);
  assign owed_d   = owed_q + count_t'(pop) - count_t'(credit_d);
  assign held_d   = held_q + count_t'(credit_d) - count_t'(accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      owed_q   <= count_t'(DEPTH);
      credit_q <= 1'b0;
    end else begin
      held_q   <= held_d;
      owed_q   <= owed_d;
      credit_q <= credit_d;
    end
  end

  assign credit_o = credit_q;

  // FRONT FIFO
  amu_hn_fifo #(
      .DEPTH(DEPTH),
      .T    (T)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (accept),
      .push_data_i (flit_i),
      .pop_i       (pop),
      .head_valid_o(head_valid_o),
      .head_o      (head_o),
      .count_o     (fifo_count)
  );

  // ASSERTIONS
  // Every entry is exactly one of: credit at the peer, credit owed, flit queued.
  `AMU_ASSERT(CreditsConserved, int'(held_q) + int'(owed_q) + int'(fifo_count) == DEPTH)
  `AMU_ASSERT(HeldInRange, held_q <= count_t'(DEPTH))
  `AMU_ASSERT(OwedInRange, owed_q <= count_t'(DEPTH))
  `AMU_ASSERT(NoCreditBeforeLink, credit_o |-> $past(link_up_i))
  `AMU_ASSERT(PopHasHead, pop_i |-> head_valid_o)
  `AMU_ASSERT_KNOWN(ValidKnown, valid_i)
  `AMU_ASSERT(FlitKnown, valid_i |-> !$isunknown(flit_i))
  `AMU_ASSERT_KNOWN(CreditKnown, credit_o)

  `AMU_COVER(Dropped, drop_o && link_up_i)
  `AMU_COVER(PopReturnedAtOnce, pop && owed_q == '0)

endmodule
