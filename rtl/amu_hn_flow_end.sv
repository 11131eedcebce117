// End pick of the trackers, at most one a cycle, with GrantAck ends taken at once.
module amu_hn_flow_end #(
    parameter int unsigned TRACKERS = 8,
    parameter int unsigned INDEX_W  = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [TRACKERS-1:0] done_i,        // registered, nothing left to wait for
    input  logic                gack_end_i,    // the GrantAck of this cycle was the last wait
    input  logic [ INDEX_W-1:0] gack_index_i,
    output logic                end_valid_o,
    output logic [ INDEX_W-1:0] end_index_o
);

  `include "amu_assert.svh"

  logic               pick_valid;
  logic [INDEX_W-1:0] pick_index;
  logic               pick_first;
  logic               from_pick;
  logic               starved_q;

  /* verilator lint_off PINCONNECTEMPTY */
  amu_hn_flow_pick #(
      .WIDTH  (TRACKERS),
      .INDEX_W(INDEX_W)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(done_i),
      .taken_i  (from_pick),
      .valid_o  (pick_valid),
      .onehot_o (),
      .index_o  (pick_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A GrantAck end goes before the done bits, because the next request of
  // its line has a latency budget. A done tracker passed over in one cycle
  // goes first in the next, and the GrantAck's tracker then waits as done.
  assign pick_first  = starved_q || !gack_end_i;
  assign from_pick   = pick_valid && pick_first;
  assign end_valid_o = from_pick || gack_end_i;
  assign end_index_o = from_pick ? pick_index : gack_index_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starved_q <= 1'b0;
    end else begin
      starved_q <= pick_valid && !from_pick;
    end
  end

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(GackEndKnown, gack_end_i)
  `AMU_ASSERT(GackNotDone, gack_end_i |-> !done_i[gack_index_i])
  `AMU_ASSERT(NoStarvation, starved_q && pick_valid |-> from_pick)

  `AMU_COVER(GrantAckEnds, gack_end_i && !from_pick)
  `AMU_COVER(GrantAckWaits, gack_end_i && from_pick)

endmodule
