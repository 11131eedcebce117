// Receiver of one outbound channel of the unit, with its credits and free choices.
module amu_formal_peer #(
    parameter int unsigned ENTRIES = 2
) (
    input  logic clk_i,
    input  logic link_seen_i,  // link-up was high in the previous cycle
    input  logic eager_i,      // return every credit and free every entry at once
    input  logic valid_i,      // beat from the unit
    input  logic credit_i,     // free choice
    input  logic pop_i,        // free choice
    output logic overrun_o,    // the unit sent without holding a credit
    output logic starved_o     // the unit holds no credit
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  typedef logic [COUNT_W-1:0] count_t;

  count_t free_q = count_t'(ENTRIES);  // free and not yet credited
  count_t held_q = '0;  // credits the unit holds
  count_t used_q = '0;  // entries holding a beat

  logic   credit_ok;
  logic   pop_ok;

  assign credit_ok = link_seen_i && (free_q != '0);
  assign pop_ok = used_q != '0;
  assign overrun_o = valid_i && (held_q == '0);
  assign starved_o = held_q == '0;

  // CHOICES
  always_comb begin
    peer_credit_legal : assume (!credit_i || credit_ok);
    peer_pop_legal : assume (!pop_i || pop_ok);
    if (eager_i) begin
      peer_credit_eager : assume (credit_i == credit_ok);
      peer_pop_eager : assume (pop_i == pop_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    free_q <= free_q - count_t'(credit_i) + count_t'(pop_i);
    held_q <= held_q + count_t'(credit_i) - count_t'(valid_i && !overrun_o);
    used_q <= used_q + count_t'(valid_i && !overrun_o) - count_t'(pop_i);
  end

endmodule
