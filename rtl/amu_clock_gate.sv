// Integrated clock gate: the enable is latched while the clock is low.
module amu_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    output logic clk_o
);

  `include "amu_assert.svh"

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (1'b0),
      .GCLK(clk_o)
  );
`else
  // LATCH AND GATE
  logic en_q;

  always_latch begin
    if (!clk_i) begin
      en_q = en_i;
    end
  end

  assign clk_o = clk_i & en_q;

`endif

  // ASSERTIONS
  // The gate has no reset, and its enable comes from reset flops.
  `AMU_ASSERT_KNOWN(EnableKnown, en_i, clk_i, 1'b1)

endmodule
