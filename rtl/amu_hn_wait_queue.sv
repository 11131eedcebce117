// Lookups that found no way, kept oldest first in a collapsing queue.
module amu_hn_wait_queue
  import amu_hn_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned SET_W   = 11
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  trk_t             push_trk_i,
    input  logic [SET_W-1:0] push_set_i,
    input  logic             wake_i,       // one waiter may look up again
    input  logic             wake_any_i,   // a BI tracker ended: any set
    input  logic [SET_W-1:0] wake_set_i,
    output logic             woken_o,
    output trk_t             woken_trk_o,
    output logic             full_o
);

  `include "amu_assert.svh"

  logic [ENTRIES-1:0] valid_q;
  trk_t               trk_q                                  [ENTRIES];
  logic [  SET_W-1:0] set_q                                  [ENTRIES];

  // WAKE PICK
  // Entry 0 is the oldest, so the lowest match is the oldest waiter of the set.
  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] remove;
  logic [ENTRIES-1:0] shift;  // entry takes the one above it

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      match[e] = wake_i && valid_q[e] && (wake_any_i || set_q[e] == wake_set_i);
    end
  end

  amu_hn_lowest_one #(
      .WIDTH(ENTRIES)
  ) u_oldest (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vec_i   (match),
      .lowest_o(remove),
      .upto_o  (shift)
  );

  always_comb begin
    woken_trk_o = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      woken_trk_o = woken_trk_o | (remove[e] ? trk_q[e] : '0);
    end
  end

  assign woken_o = |remove;
  assign full_o  = valid_q[ENTRIES-1];

  // COLLAPSE AND PUSH
  logic [ENTRIES-1:0] above_valid;
  trk_t               above_trk   [ENTRIES];
  logic [  SET_W-1:0] above_set   [ENTRIES];
  logic [ENTRIES-1:0] kept;
  logic [ENTRIES-1:0] push_at;
  logic [ENTRIES-1:0] valid_d;
  trk_t               trk_d       [ENTRIES];
  logic [  SET_W-1:0] set_d       [ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES - 1; e++) begin
      above_valid[e] = valid_q[e+1];
      above_trk[e]   = trk_q[e+1];
      above_set[e]   = set_q[e+1];
    end
    above_valid[ENTRIES-1] = 1'b0;
    above_trk[ENTRIES-1]   = trk_q[ENTRIES-1];
    above_set[ENTRIES-1]   = set_q[ENTRIES-1];

    for (int e = 0; e < ENTRIES; e++) begin
      kept[e]  = shift[e] ? above_valid[e] : valid_q[e];
      trk_d[e] = shift[e] ? above_trk[e] : trk_q[e];
      set_d[e] = shift[e] ? above_set[e] : set_q[e];
    end

    push_at[0] = push_i && !kept[0];
    for (int e = 1; e < ENTRIES; e++) begin
      push_at[e] = push_i && !kept[e] && kept[e-1];
    end

    valid_d = kept | push_at;
    for (int e = 0; e < ENTRIES; e++) begin
      if (push_at[e]) begin
        trk_d[e] = push_trk_i;
        set_d[e] = push_set_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        trk_q[e] <= '0;
        set_q[e] <= '0;
      end
    end else begin
      valid_q <= valid_d;
      for (int e = 0; e < ENTRIES; e++) begin
        trk_q[e] <= trk_d[e];
        set_q[e] <= set_d[e];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ENTRIES-1:0] push_twice;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      push_twice[e] = push_i && valid_q[e] && trk_q[e] == push_trk_i;
    end
  end

  `AMU_ASSERT(NoPushWhenFull, push_i |-> !full_o || woken_o)
  `AMU_ASSERT(PushPlaced, push_i |-> (|push_at))
  `AMU_ASSERT(WaitOnce, push_twice == '0)
  `AMU_ASSERT(Contiguous, (valid_q & (valid_q + 1'b1)) == '0)

  `AMU_COVER(WakeAndPush, push_i && woken_o)
  `AMU_COVER(WakeSkipsOtherSet, woken_o && !remove[0] && valid_q[0])
`endif

endmodule
