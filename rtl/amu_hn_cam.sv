// Line-address CAM of the trackers, with search ports for H1, snoop answers and victims.
module amu_hn_cam
  import amu_hn_pkg::*;
#(
    parameter int unsigned TRACKERS = 88
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // WRITES
    input  logic       [TRACKERS-1:0] alloc_we_i,     // H2 allocation
    input  line_addr_t                alloc_line_i,
    input  logic       [TRACKERS-1:0] bi_we_i,        // victim line moved to a BI tracker
    input  line_addr_t                bi_line_i,
    output line_addr_t [TRACKERS-1:0] line_o,
    // H1 SEARCH
    input  logic       [TRACKERS-1:0] tail_i,         // chain tails
    input  line_addr_t                h1_line_i,
    output logic       [TRACKERS-1:0] h1_hit_o,
    // ANSWER SEARCH
    input  logic       [TRACKERS-1:0] active_i,
    input  line_addr_t                srsp_line_i,
    output logic       [TRACKERS-1:0] srsp_hit_o,
    // VICTIM SEARCH
    input  logic       [TRACKERS-1:0] alloc_i,        // every allocated tracker
    input  line_addr_t                victim_line_i,
    output logic       [TRACKERS-1:0] victim_hit_o
);

  `include "amu_assert.svh"

  // Lines are qualified by the tracker state and are not reset.
  line_addr_t [TRACKERS-1:0] line_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < TRACKERS; t++) begin
      if (alloc_we_i[t]) begin
        line_q[t] <= alloc_line_i;
      end else if (bi_we_i[t]) begin
        line_q[t] <= bi_line_i;
      end
    end
  end

  assign line_o = line_q;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      h1_hit_o[t]     = tail_i[t] && line_q[t] == h1_line_i;
      srsp_hit_o[t]   = active_i[t] && line_q[t] == srsp_line_i;
      victim_hit_o[t] = alloc_i[t] && line_q[t] == victim_line_i;
    end
  end

  // ASSERTIONS
  `AMU_ASSERT(AllocWriteOne, $onehot0(alloc_we_i))
  `AMU_ASSERT(BiWriteOne, $onehot0(bi_we_i))
  `AMU_ASSERT(WritesApart, (alloc_we_i & bi_we_i) == '0)
  `AMU_ASSERT(WriteFreeTracker, ((alloc_we_i | bi_we_i) & alloc_i) == '0)
  `AMU_ASSERT(OneTailPerLine, $onehot0(h1_hit_o))
  `AMU_ASSERT(OneActivePerLine, $onehot0(srsp_hit_o))

endmodule
