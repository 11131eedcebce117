// Trackers waiting to start a snoop filter lookup, one pending bit each, picked one a cycle.
module amu_hn_lookup_queue #(
    parameter int unsigned TRACKERS = 88
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [TRACKERS-1:0] new_i,      // new trackers that became active in H2
    input  logic [TRACKERS-1:0] urgent_i,   // chain next, woken waiters
    input  logic [TRACKERS-1:0] restore_i,  // RESTORE lookups
    output logic                valid_o,
    output logic [TRACKERS-1:0] pick_o,
    output logic                restore_o,  // the pick is a RESTORE lookup
    input  logic                ready_i,
    output logic [TRACKERS-1:0] pending_o
);

  `include "amu_assert.svh"

  logic [TRACKERS-1:0] new_q;
  logic [TRACKERS-1:0] urgent_q;
  logic [TRACKERS-1:0] restore_q;
  logic [TRACKERS-1:0] first;  // urgent and restore lookups go ahead of new ones
  logic [TRACKERS-1:0] first_grant;
  logic [TRACKERS-1:0] new_grant;
  logic                hold_q;
  logic [TRACKERS-1:0] hold_pick_q;
  logic                take;
  logic [TRACKERS-1:0] taken;

  assign first = urgent_q | restore_q;

  amu_hn_rr_pick #(
      .WIDTH(TRACKERS)
  ) u_first_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (first),
      .grant_o(first_grant),
      .take_i (take && !hold_q && (|first))
  );

  amu_hn_rr_pick #(
      .WIDTH(TRACKERS)
  ) u_new_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (new_q),
      .grant_o(new_grant),
      .take_i (take && !hold_q && !(|first))
  );

  // A pick that was offered and not taken is offered again unchanged.
  always_comb begin
    if (hold_q) begin
      pick_o = hold_pick_q;
    end else if (|first) begin
      pick_o = first_grant;
    end else begin
      pick_o = new_grant;
    end
  end

  assign valid_o   = hold_q || (|first) || (|new_q);
  assign restore_o = |(pick_o & restore_q);
  assign take      = valid_o && ready_i;
  assign taken     = take ? pick_o : '0;
  assign pending_o = new_q | urgent_q | restore_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_q       <= '0;
      urgent_q    <= '0;
      restore_q   <= '0;
      hold_q      <= 1'b0;
      hold_pick_q <= '0;
    end else begin
      new_q       <= (new_q & ~taken) | new_i;
      urgent_q    <= (urgent_q & ~taken) | urgent_i;
      restore_q   <= (restore_q & ~taken) | restore_i;
      hold_q      <= valid_o && !ready_i;
      hold_pick_q <= pick_o;
    end
  end

  // ASSERTIONS
  `AMU_ASSERT(OncePending, ((new_i | urgent_i | restore_i) & pending_o) == '0)
  `AMU_ASSERT(SetsApart, (new_i & urgent_i) == '0 && ((new_i | urgent_i) & restore_i) == '0)
  `AMU_ASSERT(QueuesApart, (new_q & urgent_q) == '0 && ((new_q | urgent_q) & restore_q) == '0)
  `AMU_ASSERT(PickOneHot, $onehot0(pick_o))
  `AMU_ASSERT(PickPending, (pick_o & ~pending_o) == '0)
  `AMU_ASSERT(HeldPickStays, valid_o && !ready_i |=> valid_o && pick_o == $past(pick_o))

  `AMU_COVER(NewWaitsForUrgent, (|new_q) && (|first))
  `AMU_COVER(PickHeld, hold_q)

endmodule
