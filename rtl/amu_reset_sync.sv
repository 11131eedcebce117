// Reset synchronizer: asserts asynchronously and releases on the second clock edge.
module amu_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic released_o  // copy of the release for a port, off the reset tree
);

  `include "amu_assert.svh"

  logic [1:0] sync_q;
  logic       released_q;

  // The release is built twice in the last stage. PREADY takes the copy, so
  // the output port does not hang on the buffered reset tree. The copy holds
  // itself once set, which keeps synthesis from merging it with the reset flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q     <= '0;
      released_q <= 1'b0;
    end else begin
      sync_q     <= {sync_q[0], 1'b1};
      released_q <= sync_q[0] || released_q;
    end
  end

  assign rst_no     = sync_q[1];
  assign released_o = released_q;

  // ASSERTIONS
  // The output flop is only set once the first one is, so release takes two edges.
  `AMU_ASSERT(ReleaseAfterFirstStage, rst_no |-> sync_q[0])
  `AMU_ASSERT(ReleaseStays, rst_no |=> rst_no)
  `AMU_ASSERT_KNOWN(OutputKnown, rst_no)
  `AMU_ASSERT(CopyMatches, released_o == rst_no, clk_i, rst_ni)

endmodule
