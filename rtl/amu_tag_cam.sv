// Tag CAM of the line directory, a request and a snoop search port and one write per cycle.
module amu_tag_cam
  import amu_pkg::*;
#(
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES = amu_pkg::LINES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  line_addr_t             key_i,
    input  logic       [LINES-1:0] valid_i,      // slot holds a line that may match
    output logic       [LINES-1:0] hit_o,
    input  line_addr_t             snp_key_i,
    output logic       [LINES-1:0] snp_hit_o,
    input  logic       [LINES-1:0] write_oh_i,   // slot allocated this cycle
    input  line_addr_t             write_line_i
);

  `include "amu_assert.svh"

  // Tags are qualified by the line state and are not reset. They are a packed
  // vector written by a decoded enable, so that synthesis keeps them in flops
  // rather than inferring a memory.
  line_addr_t [LINES-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < LINES; s++) begin
      if (write_oh_i[s]) begin
        tag_q[s] <= write_line_i;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < LINES; s++) begin
      hit_o[s] = valid_i[s] && (tag_q[s] == key_i);
      snp_hit_o[s] = valid_i[s] && (tag_q[s] == snp_key_i);
    end
  end

  // ASSERTIONS
  `AMU_ASSERT(WriteOneSlot, $onehot0(write_oh_i))
  `AMU_ASSERT(WriteFreeSlot, (write_oh_i & valid_i) == '0)
  `AMU_ASSERT_KNOWN(WriteKnown, write_oh_i)

endmodule
