// First issue stage, picking one ready line with snooped lines and fills ahead of a round robin.
module amu_issue_pick
  import amu_pkg::*;
#(
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES = amu_pkg::LINES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              hold_i,       // no pick, and P2 keeps its pick
    input  logic  [LINES-1:0] ready_i,      // registered ready vector
    input  logic  [LINES-1:0] first_i,      // ready lines a snoop waits on
    input  logic  [LINES-1:0] fill_i,       // ready lines whose fill head waits
    input  logic  [LINES-1:0] defer_i,      // lines taken only when no other line is ready
    input  logic              err_ready_i,  // decode errors waiting
    output logic  [LINES-1:0] pick_oh_o,    // line picked this cycle
    output logic              pick_err_o,   // error chain picked this cycle
    output logic              p2_valid_o,   // registered pick, P2 stage
    output logic              p2_err_o,
    output slot_t             p2_slot_o
);

  `include "amu_assert.svh"

  localparam int unsigned N = LINES + 1;
  localparam int unsigned SLOT_IW = $clog2(LINES);

  typedef logic [SLOT_IW-1:0] slot_idx_t;

  function automatic logic [N-1:0] at_or_below(input logic [N-1:0] vec);
    logic [N-1:0] below;
    below = vec;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return below;
  endfunction


  // PICK
  // The error chain takes the top position of the round robin. The six
  // searches run side by side, and the top bit of each prefix tells whether
  // its vector has any bit set. The round robin serves lines that are not
  // deferred first.
  logic [N-1:0] request;
  logic [N-1:0] preferred;
  logic [N-1:0] above_q;  // positions after the last round-robin pick
  logic [N-1:0] above_d;
  logic [N-1:0] masked;
  logic [N-1:0] masked_preferred;
  logic [N-1:0] first_vec;
  logic [N-1:0] fill_vec;
  logic [N-1:0] masked_below;
  logic [N-1:0] request_below;
  logic [N-1:0] masked_preferred_below;
  logic [N-1:0] preferred_below;
  logic [N-1:0] first_below;
  logic [N-1:0] fill_below;
  logic [N-1:0] pick;

  assign request = {err_ready_i, ready_i};
  assign preferred = request & ~{1'b0, defer_i};
  assign masked = request & above_q;
  assign masked_preferred = preferred & above_q;
  assign first_vec = {1'b0, first_i};
  assign fill_vec = {1'b0, fill_i};
  assign masked_below = at_or_below(masked);
  assign request_below = at_or_below(request);
  assign masked_preferred_below = at_or_below(masked_preferred);
  assign preferred_below = at_or_below(preferred);
  assign first_below = at_or_below(first_vec);
  assign fill_below = at_or_below(fill_vec);

  always_comb begin
    above_d = above_q;
    if (first_below[N-1]) begin
      pick = first_vec & ~(first_below << 1);
    end else if (fill_below[N-1]) begin
      pick = fill_vec & ~(fill_below << 1);
    end else if (masked_preferred_below[N-1]) begin
      pick    = masked_preferred & ~(masked_preferred_below << 1);
      above_d = masked_preferred_below << 1;
    end else if (preferred_below[N-1]) begin
      pick    = preferred & ~(preferred_below << 1);
      above_d = preferred_below << 1;
    end else if (masked_below[N-1]) begin
      pick    = masked & ~(masked_below << 1);
      above_d = masked_below << 1;
    end else begin
      pick = request & ~(request_below << 1);
      if (request_below[N-1]) begin
        above_d = request_below << 1;
      end
    end
  end

  assign pick_oh_o  = hold_i ? '0 : pick[LINES-1:0];
  assign pick_err_o = !hold_i && pick[LINES];

  // P2 REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q    <= '0;
      p2_valid_o <= 1'b0;
      p2_err_o   <= 1'b0;
      p2_slot_o  <= '0;
    end else if (!hold_i) begin
      above_q    <= above_d;
      p2_valid_o <= request_below[N-1];
      p2_err_o   <= pick[LINES];
      p2_slot_o  <= onehot_to_slot(amu_pkg::LINES'(pick[LINES-1:0]));
    end
  end

  // ASSERTIONS
  `AMU_ASSERT(PickOneHot, $onehot0(pick))
  `AMU_ASSERT(PickIsReady, (pick & ~request) == '0)
  `AMU_ASSERT(FillIsReady, (fill_i & ~ready_i) == '0)
  `AMU_ASSERT(FirstIsReady, (first_i & ~ready_i) == '0)
  `AMU_ASSERT(HoldKeepsP2, hold_i |=> $stable({p2_valid_o, p2_err_o, p2_slot_o}))
  `AMU_ASSERT(PickWhenAnyReady, (|request) |-> (|pick))
  `AMU_ASSERT(
      DeferredOnlyAlone,
      (|(pick &{1'b0, defer_i})) && !first_below[N-1] && !fill_below[N-1] |-> preferred == '0)
  `AMU_COVER(DeferredPassedOver, (|(request &{1'b0, defer_i})) && (|(pick & preferred)))
  `AMU_ASSERT_KNOWN(P2ValidKnown, p2_valid_o)

endmodule
