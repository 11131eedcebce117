// SNP channel: snoop capture, SNP credits and the check of the snoop bound.
`include "amu_assert.svh"

module amu_snoop_queue
  import amu_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               link_up_i,
    input  logic               home_snp_valid_i,
    input  amu_home_snp_flit_t home_snp_flit_i,
    output logic               home_snp_credit_o,
    output amu_snp_lookup_t    lookup_o,                // looked up in the CAM this cycle
    input  snp_count_t         tracked_i,               // snoops held by the line directory
    output logic               overrun_o,               // beat without a credit
    output logic               idle_o,
    // SRSP PORT, for the bound check
    input  logic               srsp_answer_i,           // snoop answer valid on SRSP
    input  line_addr_t         srsp_line_i,
    input  logic               srsp_credit_available_i
);

  // Snoop valid on SNP in cycle s is answered on SRSP by cycle s + SNOOP_BOUND,
  // plus one cycle for each cycle in which we hold no SRSP credit.
  localparam int unsigned SNOOP_BOUND = 256;
  localparam int unsigned COUNT_W = $bits(snp_count_t);

  // CAPTURE
  // The directory looks up a captured snoop in the next cycle, always, so one
  // register is the whole queue. The snoop then waits in a tracker.
  logic                   beat;
  logic                   take;
  snp_count_t             held_q;  // credits given to the home, credit_q too
  snp_count_t             held_d;
  logic                   credit_d;
  logic                   credit_q;
  logic       [COUNT_W:0] committed;
  logic                   capture_valid_q;
  line_addr_t             capture_line_q;

  assign beat = link_up_i && home_snp_valid_i;
  assign take = beat && held_q > snp_count_t'(credit_q);
  assign overrun_o = beat && held_q <= snp_count_t'(credit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      capture_line_q <= home_snp_flit_i.line_addr;
    end
  end

  assign lookup_o.valid = capture_valid_q;
  assign lookup_o.line_addr = capture_line_q;

  // CREDITS
  // A credit stands for a tracker, so it comes back when a tracker is freed.
  // The home can spend it from the cycle after it is driven, so a beat in that
  // cycle is not taken on it.
  assign committed = {1'b0, held_q} + (COUNT_W + 1)'(capture_valid_q) + {1'b0, tracked_i};
  assign credit_d = link_up_i && committed < (COUNT_W + 1)'(SNP_CREDITS);

  always_comb begin
    held_d = held_q + snp_count_t'(credit_d) - snp_count_t'(take);
    if (!link_up_i) begin
      held_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      credit_q <= 1'b0;
    end else begin
      held_q   <= held_d;
      credit_q <= credit_d;
    end
  end

  assign home_snp_credit_o = credit_q;
  assign idle_o = !capture_valid_q && tracked_i == '0;

  // ASSERTIONS
  `AMU_ASSERT(a_snp_committed_range, committed <= (COUNT_W + 1)'(SNP_CREDITS))
  `AMU_ASSERT(a_snp_held_range, held_q <= snp_count_t'(SNP_CREDITS))
  `AMU_ASSERT_KNOWN(a_snp_valid_known, home_snp_valid_i)
  `AMU_ASSERT_KNOWN(a_snp_credit_known, home_snp_credit_o)

`ifndef SYNTHESIS
  // Bookkeeping for checks only: one record per snoop from its SNP beat to
  // its answer on SRSP, matched by line, since the home has at most one snoop
  // per line outstanding.
  logic                                 check_valid_q    [SNP_CREDITS];
  line_addr_t                           check_line_q     [SNP_CREDITS];
  int                                   check_age_q      [SNP_CREDITS];
  int                                   check_waits_q    [SNP_CREDITS];
  logic                                 check_free_found;
  logic       [$clog2(SNP_CREDITS)-1:0] check_free;
  logic                                 check_answer;
  logic                                 check_matched;

  assign check_answer = srsp_answer_i;

  always_comb begin
    check_free_found = 1'b0;
    check_free = '0;
    check_matched = 1'b0;
    for (int k = SNP_CREDITS - 1; k >= 0; k--) begin
      if (!check_valid_q[k]) begin
        check_free_found = 1'b1;
        check_free = ($clog2(SNP_CREDITS))'(k);
      end
      if (check_answer && check_valid_q[k] && check_line_q[k] == srsp_line_i) begin
        check_matched = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < SNP_CREDITS; k++) begin
        check_valid_q[k] <= 1'b0;
        check_age_q[k]   <= 0;
        check_waits_q[k] <= 0;
      end
    end else if (!link_up_i) begin
      for (int k = 0; k < SNP_CREDITS; k++) begin
        check_valid_q[k] <= 1'b0;
      end
    end else begin
      for (int k = 0; k < SNP_CREDITS; k++) begin
        check_age_q[k] <= check_age_q[k] + 1;
        if (!srsp_credit_available_i) begin
          check_waits_q[k] <= check_waits_q[k] + 1;
        end
        if (check_answer && check_valid_q[k] && check_line_q[k] == srsp_line_i) begin
          check_valid_q[k] <= 1'b0;
        end
      end
      if (take && check_free_found) begin
        check_valid_q[check_free] <= 1'b1;
        check_line_q[check_free]  <= home_snp_flit_i.line_addr;
        check_age_q[check_free]   <= 1;
        check_waits_q[check_free] <= int'(!srsp_credit_available_i);
      end
    end
  end

  // Credits the home can spend, counted from the port signals alone
  int spendable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spendable_q <= 0;
    end else begin
      spendable_q <= spendable_q + int'(home_snp_credit_o) - int'(take);
    end
  end

  `AMU_ASSERT(a_snp_taken_on_spendable_credit, beat |-> take == (spendable_q > 0))
  `AMU_ASSERT(a_snp_check_room, take |-> check_free_found)
  `AMU_ASSERT(a_snp_answer_expected, check_answer |-> check_matched)

  for (genvar k = 0; k < SNP_CREDITS; k++) begin : g_bound
    `AMU_ASSERT(a_snoop_bound,
                check_valid_q[k] |-> check_age_q[k] <= int'(SNOOP_BOUND) + check_waits_q[k])
  end
`endif

endmodule
