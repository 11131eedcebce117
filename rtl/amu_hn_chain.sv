// Tracker pools and per-line chains: allocation, H1 link register, activation and release.
module amu_hn_chain
  import amu_hn_pkg::*;
#(
    parameter int unsigned TRACKERS = 88
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // H1
    input  logic                      h1_valid_i,
    input  line_addr_t                h1_line_i,
    input  logic       [TRACKERS-1:0] h1_hit_i,        // CAM hits on chain tails
    // H2
    input  logic                      alloc_valid_i,
    input  trk_t                      alloc_trk_i,
    input  line_addr_t                alloc_line_i,
    output logic                      start_o,         // new tracker is its line's active one
    // BACK-INVALIDATION
    input  logic                      bi_valid_i,
    input  trk_t                      bi_trk_i,
    input  line_addr_t                bi_line_i,
    // END
    input  logic                      end_valid_i,
    input  trk_t                      end_trk_i,
    output logic                      activate_o,      // the ended tracker's next is active
    output trk_t                      activate_trk_o,
    // STATE
    output logic       [TRACKERS-1:0] alloc_o,
    output logic       [TRACKERS-1:0] alloc_next_o,
    output logic       [TRACKERS-1:0] tail_o,
    output logic       [TRACKERS-1:0] active_o,
    output trk_t       [TRACKERS-1:0] next_o
);

  `include "amu_assert.svh"

  function automatic logic [TRACKERS-1:0] trk_bit(input logic valid, input trk_t trk);
    return valid ? (TRACKERS)'(1) << trk : '0;
  endfunction

  function automatic logic has(input logic [TRACKERS-1:0] vec, input trk_t trk);
    return |(vec & trk_bit(1'b1, trk));
  endfunction

  function automatic trk_t encode(input logic [TRACKERS-1:0] onehot);
    trk_t result;
    result = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      result = result | (onehot[t] ? trk_t'(t) : '0);
    end
    return result;
  endfunction

  // TRACKER STATE
  logic [TRACKERS-1:0] alloc_q;
  logic [TRACKERS-1:0] alloc_d;
  logic [TRACKERS-1:0] tail_q;
  logic [TRACKERS-1:0] tail_d;
  logic [TRACKERS-1:0] active_q;
  logic [TRACKERS-1:0] active_d;
  trk_t [TRACKERS-1:0] next_q;

  // H1 LINK
  // The CAM sees neither the H2 allocation nor the victim moved in this
  // cycle, so H1 compares its line with both. The H2 tracker is the newer
  // tail when the CAM also hits.
  logic                same_h2;
  logic                same_bi;
  logic                link_valid_q;
  logic                link_valid_d;
  trk_t                link_trk_q;
  trk_t                link_trk_d;

  assign same_h2 = alloc_valid_i && alloc_line_i == h1_line_i;
  assign same_bi = bi_valid_i && bi_line_i == h1_line_i;
  assign link_valid_d = h1_valid_i && (same_h2 || same_bi || (|h1_hit_i));

  always_comb begin
    if (same_h2) begin
      link_trk_d = alloc_trk_i;
    end else if (same_bi) begin
      link_trk_d = bi_trk_i;
    end else begin
      link_trk_d = encode(h1_hit_i);
    end
  end

  // H2 CHAIN OR START
  // A tail that ended in the cycle before or ends now leaves the line free,
  // so the new tracker starts instead of linking to it.
  logic [TRACKERS-1:0] end_bit;
  logic [TRACKERS-1:0] link_bit;
  logic                link_live;
  logic                chain;

  assign end_bit   = trk_bit(end_valid_i, end_trk_i);
  assign link_bit  = trk_bit(1'b1, link_trk_q);
  assign link_live = |(link_bit & alloc_q & ~end_bit);
  assign chain     = alloc_valid_i && link_valid_q && link_live;
  assign start_o   = alloc_valid_i && !chain;

  // END AND NEXT
  always_comb begin
    activate_trk_o = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      activate_trk_o = activate_trk_o | (end_bit[t] ? next_q[t] : '0);
    end
  end

  assign activate_o = |(end_bit & alloc_q & ~tail_q);

  // UPDATE
  logic [TRACKERS-1:0] new_bit;
  logic [TRACKERS-1:0] start_bit;
  logic [TRACKERS-1:0] next_bit;
  logic [TRACKERS-1:0] bi_bit;
  logic [TRACKERS-1:0] linked_bit;

  assign new_bit    = trk_bit(alloc_valid_i, alloc_trk_i);
  assign start_bit  = trk_bit(start_o, alloc_trk_i);
  assign next_bit   = trk_bit(activate_o, activate_trk_o);
  assign bi_bit     = trk_bit(bi_valid_i, bi_trk_i);
  assign linked_bit = trk_bit(chain, link_trk_q);

  assign alloc_d    = (alloc_q & ~end_bit) | new_bit | bi_bit;
  assign tail_d     = (tail_q & ~end_bit & ~linked_bit) | new_bit | bi_bit;
  assign active_d   = (active_q & ~end_bit) | start_bit | next_bit | bi_bit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q      <= '0;
      tail_q       <= '0;
      active_q     <= '0;
      link_valid_q <= 1'b0;
      link_trk_q   <= '0;
      for (int t = 0; t < TRACKERS; t++) begin
        next_q[t] <= '0;
      end
    end else begin
      alloc_q      <= alloc_d;
      tail_q       <= tail_d;
      active_q     <= active_d;
      link_valid_q <= link_valid_d;
      link_trk_q   <= link_trk_d;
      for (int t = 0; t < TRACKERS; t++) begin
        if (linked_bit[t]) begin
          next_q[t] <= alloc_trk_i;
        end
      end
    end
  end

  assign alloc_o = alloc_q;
  assign alloc_next_o = alloc_d;
  assign tail_o = alloc_q & tail_q;
  assign active_o = alloc_q & active_q;
  assign next_o = next_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TRACKERS-1:0] next_ok;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      next_ok[t] = !alloc_q[t] || tail_q[t] ||
          (has(alloc_q, next_q[t]) && !has(active_q, next_q[t]));
    end
  end

  `AMU_ASSERT(ChainNextAllocated, &next_ok)
  `AMU_ASSERT(ActiveAllocated, (active_q & ~alloc_q) == '0)
  `AMU_ASSERT(AllocFreeTracker, alloc_valid_i |-> has(~alloc_q, alloc_trk_i))
  `AMU_ASSERT(BiFreeTracker, bi_valid_i |-> has(~alloc_q, bi_trk_i))
  `AMU_ASSERT(AllocApart, alloc_valid_i && bi_valid_i |-> alloc_trk_i != bi_trk_i)
  `AMU_ASSERT(EndAllocated, end_valid_i |-> has(alloc_q, end_trk_i))
  `AMU_ASSERT(EndActive, end_valid_i |-> has(active_q, end_trk_i))
  `AMU_ASSERT(LinkToTail, alloc_valid_i && link_valid_q && link_live |-> has(tail_o, link_trk_q))
  `AMU_ASSERT(VictimNotInH2, bi_valid_i && alloc_valid_i |-> bi_line_i != alloc_line_i)

  `AMU_COVER(ChainOnEndingTail, alloc_valid_i && link_valid_q && (|(link_bit & alloc_q & end_bit)))
  `AMU_COVER(ChainOnEndedTail, alloc_valid_i && link_valid_q && !(|(link_bit & alloc_q)))
  `AMU_COVER(LinkFromH2, h1_valid_i && same_h2)
  `AMU_COVER(ChainActivated, activate_o)
`endif

endmodule
