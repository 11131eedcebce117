// Pick bits per line and the first issue stage, with snooped lines and fills ahead of a round robin.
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
    input  logic  [LINES-1:0] offer_i,      // chain not empty and the record lets the line issue
    input  logic  [LINES-1:0] closed_i,     // a snoop closed the line
    input  logic  [LINES-1:0] fill_i,       // fill head waiting
    input  logic  [LINES-1:0] taken_i,      // P2 holds the last op, fill head or forced op
    input  logic  [LINES-1:0] granted_i,    // Grant taken this cycle, from its register
    input  logic  [LINES-1:0] snooped_i,    // snoop classified this cycle, from its tracker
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

  // PICK BITS
  // They are loaded from registered records and registered events only, so
  // they may lag the records by a cycle. A line whose last op, fill head or
  // forced op is in P2 is masked in the pick of that cycle and in the bits
  // loaded at its end, which covers the two cycles before its record shows
  // the pop. A Grant and a snoop classify come from registers, so they load
  // the fill and first bits at once and keep the snoop bound as it was.
  //
  // Snooped lines are served in batches. The first bits keep the lines of
  // the current batch until every one of them has gone, and only then take
  // the lines that waited meanwhile, so a line of a low slot snooped again
  // and again cannot hold back a line of a higher slot.
  logic [LINES-1:0] ready_q;
  logic [LINES-1:0] fill_ready_q;
  logic [LINES-1:0] first_q;
  logic [LINES-1:0] offered;
  logic [LINES-1:0] first_all;  // every snooped line that may issue
  logic [LINES-1:0] first_kept;
  logic [LINES-1:0] first_d;

  assign offered = offer_i & ~taken_i;
  assign first_all = offered & (closed_i | snooped_i);
  assign first_kept = first_q & first_all;
  assign first_d = (|first_kept) ? first_kept : first_all;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= '0;
      fill_ready_q <= '0;
      first_q      <= '0;
    end else begin
      ready_q      <= offered | granted_i;
      fill_ready_q <= (offered & fill_i) | granted_i;
      first_q      <= first_d;
    end
  end

  // PICK
  // The error chain takes the top position of the round robin. The round
  // robin serves lines that are not deferred first. At most one line is
  // deferred, so when no other line is ready it is taken without a search.
  //
  // Snooped lines and fills go first, but after PRIORITY_RUN such picks in
  // a row while another line waits, the round robin takes the next pick.
  // Beside a stream of hits only one cycle in 8 or 9 is left to the table,
  // and a steady supply of snoops and refetch fills would otherwise keep
  // every other line waiting.
  localparam int unsigned PRIORITY_RUN = 3;
  localparam int unsigned RUN_W = $clog2(PRIORITY_RUN + 1);

  logic [    N-1:0] request;
  logic [    N-1:0] preferred;
  logic [    N-1:0] above_q;  // positions after the last round-robin pick
  logic [    N-1:0] above_d;
  logic [    N-1:0] masked;
  logic [    N-1:0] first_vec;
  logic [    N-1:0] fill_vec;
  logic [    N-1:0] first_pick;
  logic [    N-1:0] fill_pick;
  logic [    N-1:0] masked_pick;
  logic [    N-1:0] preferred_pick;
  logic [    N-1:0] pick;
  logic [    N-1:0] pick_above;
  logic             round_robin;
  logic [    N-1:0] plain;  // ready and neither snooped nor a fill
  logic [RUN_W-1:0] priority_run_q;
  logic             rr_turn;

  assign request = {err_ready_i, ready_q & ~taken_i};
  assign preferred = request & ~{1'b0, defer_i};
  assign masked = preferred & above_q;
  assign first_vec = {1'b0, first_q & ~taken_i};
  assign fill_vec = {1'b0, fill_ready_q & ~taken_i};

  // SEARCHES
  // Only the round robin's update needs the positions above a bit, and it
  // needs no lowest bit.
  /* verilator lint_off PINCONNECTEMPTY */
  amu_lowest_one #(
      .WIDTH(N)
  ) u_first_search (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vec_i   (first_vec),
      .lowest_o(first_pick),
      .above_o ()
  );

  amu_lowest_one #(
      .WIDTH(N)
  ) u_fill_search (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vec_i   (fill_vec),
      .lowest_o(fill_pick),
      .above_o ()
  );

  amu_lowest_one #(
      .WIDTH(N)
  ) u_masked_search (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vec_i   (masked),
      .lowest_o(masked_pick),
      .above_o ()
  );

  amu_lowest_one #(
      .WIDTH(N)
  ) u_preferred_search (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vec_i   (preferred),
      .lowest_o(preferred_pick),
      .above_o ()
  );

  assign plain   = request & ~first_vec & ~fill_vec;
  assign rr_turn = priority_run_q == RUN_W'(PRIORITY_RUN) && (|plain);

  always_comb begin
    round_robin = 1'b1;
    if ((|first_vec) && !rr_turn) begin
      pick = first_pick;
      round_robin = 1'b0;
    end else if ((|fill_vec) && !rr_turn) begin
      pick = fill_pick;
      round_robin = 1'b0;
    end else if (|masked) begin
      pick = masked_pick;
    end else if (|preferred) begin
      pick = preferred_pick;
    end else begin
      pick = request;
    end
  end

  // The pick is one-hot, so its lowest bit is the pick itself.
  amu_lowest_one #(
      .WIDTH(N)
  ) u_above_search (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vec_i   (pick),
      .lowest_o(),
      .above_o (pick_above)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign above_d = (round_robin && (|request)) ? pick_above : above_q;

  assign pick_oh_o = hold_i ? '0 : pick[LINES-1:0];
  assign pick_err_o = !hold_i && pick[LINES];

  // P2 REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q        <= '0;
      priority_run_q <= '0;
      p2_valid_o     <= 1'b0;
      p2_err_o       <= 1'b0;
      p2_slot_o      <= '0;
    end else if (!hold_i) begin
      above_q <= above_d;
      if (!round_robin && (|plain)) begin
        priority_run_q <= priority_run_q + RUN_W'(1);
      end else begin
        priority_run_q <= '0;
      end
      p2_valid_o <= |request;
      p2_err_o   <= pick[LINES];
      p2_slot_o  <= onehot_to_slot(amu_pkg::LINES'(pick[LINES-1:0]));
    end
  end

  // ASSERTIONS
  `AMU_ASSERT(PickOneHot, $onehot0(pick))
  `AMU_ASSERT(OneDeferred, $onehot0(defer_i))
  `AMU_ASSERT(PickIsReady, (pick & ~request) == '0)
  `AMU_ASSERT(PickNotTaken, (pick_oh_o & taken_i) == '0)
  `AMU_ASSERT(FillIsReady, (fill_ready_q & ~ready_q) == '0)
  `AMU_ASSERT(FirstIsReady, (first_q & ~ready_q) == '0)
  `AMU_ASSERT(HoldKeepsP2, hold_i |=> $stable({p2_valid_o, p2_err_o, p2_slot_o}))
  `AMU_ASSERT(PickWhenAnyReady, (|request) |-> (|pick))
  `AMU_ASSERT(
      DeferredOnlyAlone,
      (|(pick &{1'b0, defer_i})) && (first_vec == '0) && (fill_vec == '0) |-> preferred == '0)
  `AMU_COVER(RoundRobinTurn, !hold_i && rr_turn && ((|first_vec) || (|fill_vec)))
  `AMU_COVER(SnoopedLineWaitsBatch, |(first_all & ~first_d))
  `AMU_COVER(DeferredPassedOver, (|(request &{1'b0, defer_i})) && (|(pick & preferred)))
  `AMU_COVER(TakenLineMasked, (|(ready_q & taken_i)))
  `AMU_ASSERT(GrantedLineQuiet, (granted_i & (offer_i | taken_i)) == '0)
  `AMU_COVER(SnoopedLineFirst, (|(offered & snooped_i & ~closed_i)))
  `AMU_ASSERT_KNOWN(P2ValidKnown, p2_valid_o)

endmodule
