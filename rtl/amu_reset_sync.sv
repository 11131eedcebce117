// Reset synchronizer: asserts asynchronously and releases on the second clock edge.
module amu_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "amu_assert.svh"

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ASSERTIONS
  // The output flop is only set once the first one is, so release takes two edges.
  `AMU_ASSERT(ReleaseAfterFirstStage, rst_no |-> sync_q[0])
  `AMU_ASSERT(ReleaseStays, rst_no |=> rst_no)
  `AMU_ASSERT_KNOWN(OutputKnown, rst_no)

endmodule
