// Clock enable of every gated unit, held for the quiet cycles after its last work.
module amu_power_ctrl
  import amu_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          gate_en_i,  // CTRL.IDLE_GATE_EN
    input  amu_unit_vec_t work_i,     // from registered state only
    output amu_unit_vec_t unit_en_o
);

  `include "amu_assert.svh"

  localparam int unsigned QUIET_W = $clog2(IDLE_CYCLES + 1);

  typedef logic [QUIET_W-1:0] quiet_t;

  // QUIET COUNTERS
  // Work loads the counter, so the enable stays on for IDLE_CYCLES cycles
  // after the last cycle with work. The counters reset full, so every unit
  // is clocked through the reset and its quiet cycles after it, and a check
  // in a gated unit never spans a reset it did not see.
  quiet_t quiet_q[UNITS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int u = 0; u < UNITS; u++) begin
        quiet_q[u] <= quiet_t'(IDLE_CYCLES);
      end
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        if (work_i[u]) begin
          quiet_q[u] <= quiet_t'(IDLE_CYCLES);
        end else if (quiet_q[u] != '0) begin
          quiet_q[u] <= quiet_q[u] - quiet_t'(1);
        end
      end
    end
  end

  // ENABLES
  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      unit_en_o[u] = work_i[u] || (quiet_q[u] != '0) || !gate_en_i;
    end
  end

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(WorkKnown, work_i)
  `AMU_ASSERT_KNOWN(GateEnKnown, gate_en_i)
  `AMU_ASSERT(WorkEnables, (work_i & ~unit_en_o) == '0)
  `AMU_ASSERT(UngatedAllOn, !gate_en_i |-> unit_en_o == '1)

  for (genvar u = 0; u < UNITS; u++) begin : g_unit_checks
    `AMU_ASSERT(QuietAfterWork, work_i[u] |=> unit_en_o[u])
    `AMU_COVER(UnitGated, !unit_en_o[u])
    `AMU_COVER(UnitWakes, !$past(unit_en_o[u]) && unit_en_o[u])
  end

endmodule
