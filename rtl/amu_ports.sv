// Always-on port logic: link-up, credit counters and the front buffers of the request and snoop channels.
module amu_ports
  import amu_pkg::*;
#(
    // The top-level size shadows the package default on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned FILL_BUFS = amu_pkg::FILL_BUFS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                drain_i,
    input  logic                coh_en_i,             // coherent requester clocked this cycle
    output logic                fab_link_up_o,
    output logic                home_link_up_o,
    // REQUEST CHANNEL AND FRONT BUFFER
    input  logic                fab_req_valid_i,
    input  amu_req_flit_t       fab_req_flit_i,
    output logic                fab_req_credit_o,
    output logic                req_taken_o,          // the port flit is taken in
    output logic                head_valid_o,
    output amu_req_flit_t       head_o,
    output logic                head_failed_o,
    input  logic                head_pop_i,
    input  amu_fail_line_t      fail_line_i,
    input  req_count_t          tail_count_i,         // ingress FIFO entries behind the head
    input  amu_req_flit_t       tail_head_i,
    input  logic                tail_head_failed_i,
    output logic                tail_push_o,
    output logic                tail_pop_o,
    output logic                credits_home_o,       // all request credits back, FIFO empty
    // RESPONSE CHANNEL CREDITS
    input  logic                fab_rsp_credit_i,
    input  logic                rsp_spend_i,
    output logic                rsp_credit_o,
    // HOME OUTBOUND CREDITS
    input  logic                home_req_credit_i,
    input  logic                req_spend_i,
    output logic                req_credit_o,
    input  logic                home_wb_credit_i,
    input  logic                wb_spend_i,
    output logic                wb_credit_o,
    input  logic                home_srsp_credit_i,
    input  logic                srsp_spend_i,
    output logic                srsp_credit_o,
    output logic                home_credits_back_o,
    // HOME INBOUND CHANNELS
    input  logic                home_gnt_valid_i,
    output logic                home_gnt_credit_o,
    input  gnt_count_t          gnt_used_i,           // fill buffers or GrantAck entries in use
    output logic                gnt_take_o,
    input  logic                home_rsp_valid_i,
    output logic                home_rsp_credit_o,
    output logic                rsp_take_o,
    input  logic                home_snp_valid_i,
    input  amu_home_snp_flit_t  home_snp_flit_i,
    output logic                home_snp_credit_o,
    output amu_snp_lookup_t     snp_lookup_o,
    output logic                snp_same_line_o,      // lookup line is the head's, head valid
    input  snp_count_t          snp_tracked_i,
    // Snoop answers on SRSP, for the check of the snoop bound
    input  logic                home_srsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  amu_home_srsp_flit_t home_srsp_flit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                proto_err_o
);

  `include "amu_assert.svh"

  localparam int unsigned DEPTH = REQ_CREDITS;
  localparam int unsigned RSP_COUNT_W = $clog2(HRSP_CREDITS + 1);
  localparam int unsigned GNT_COUNT_W = $bits(gnt_count_t);
  localparam int unsigned GNT_CREDITS = FILL_BUFS;

  typedef logic [RSP_COUNT_W-1:0] rsp_count_t;

  // LINK-UP
  // Both links rise one cycle after the internal reset releases.
  logic fab_link_up_q;
  logic home_link_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fab_link_up_q  <= 1'b0;
      home_link_up_q <= 1'b0;
    end else begin
      fab_link_up_q  <= 1'b1;
      home_link_up_q <= 1'b1;
    end
  end

  assign fab_link_up_o  = fab_link_up_q;
  assign home_link_up_o = home_link_up_q;

  // REQUEST FRONT BUFFER
  // The head of the ingress FIFO is the front buffer. It takes the port flit
  // when the FIFO is empty, so the flit is held while the rest is gated.
  logic          overrun;
  logic          taken;
  logic          credit_return;
  logic          full;
  req_count_t    credits_q;  // freed entries whose credit has not been returned
  logic          push;
  logic          pop;
  logic          pop_q;  // entry freed last cycle, not yet in credits_q
  logic          credit_q;  // credit on the port, not yet the fabric's
  logic          head_free;
  logic          head_load;
  req_count_t    occupancy;
  logic          head_valid_q;
  logic          head_valid_d;
  amu_req_flit_t head_q;
  amu_req_flit_t head_d;
  logic          head_failed_q;
  logic          head_failed_d;
  logic          port_fails;
  logic          head_fails;

  assign occupancy = req_count_t'(head_valid_q) + tail_count_i;
  assign full = occupancy == req_count_t'(DEPTH);

  // A flit sent while the fabric holds no credit is dropped as a protocol
  // error and never counted by the barriers. The fabric can spend a credit
  // only from the cycle after it is driven, so credit_q still counts as ours.
  assign overrun = fab_req_valid_i && ((credits_q + req_count_t'(pop_q) + req_count_t'(credit_q)
                   + occupancy) >= req_count_t'(DEPTH));
  assign taken = fab_req_valid_i && !overrun;
  assign credit_return = taken && (fab_req_flit_i.opcode == OP_CREDIT_RETURN);
  assign push = taken && !credit_return;
  assign req_taken_o = taken;
  assign pop = head_valid_q && head_pop_i;

  // The head takes the oldest tail entry, or the port flit when the tail is empty.
  assign head_free = !head_valid_q || pop;
  assign tail_pop_o = head_free && (tail_count_i != '0);
  assign tail_push_o = push && !(head_free && (tail_count_i == '0));
  assign head_load = tail_pop_o || push;

  function automatic logic fails(line_addr_t line_addr);
    return fail_line_i.valid && (line_addr == fail_line_i.line_addr);
  endfunction

  assign port_fails = fails(fab_req_flit_i.addr[ADDR_W-1:LINE_OFFSET_W]);
  assign head_fails = fails(head_q.addr[ADDR_W-1:LINE_OFFSET_W]);

  always_comb begin
    head_valid_d  = head_valid_q;
    head_d        = head_q;
    head_failed_d = head_failed_q | head_fails;
    if (head_free) begin
      head_valid_d = head_load;
      if (tail_pop_o) begin
        head_d        = tail_head_i;
        head_failed_d = tail_head_failed_i;
      end else begin
        head_d        = fab_req_flit_i;
        head_failed_d = port_fails;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q  <= 1'b0;
      head_q        <= '0;
      head_failed_q <= 1'b0;
    end else begin
      head_valid_q  <= head_valid_d;
      head_failed_q <= head_failed_d;
      if (head_free && head_load) begin
        head_q <= head_d;
      end
    end
  end

  assign head_valid_o  = head_valid_q;
  assign head_o        = head_q;
  assign head_failed_o = head_failed_q;

  // REQUEST CREDITS
  // The counter starts full, so the first credits after link-up are the
  // initial grant. A drain keeps every credit that comes back.
  // credits_q, pop_q and credit_q are declared with the front buffer, which reads them.
  // A popped entry is counted from pop_q, a cycle late, to keep the I2 stall
  // and dec_ready_o out of the counter and the credit output.
  req_count_t credits_d;
  req_count_t freed;
  logic       credit_d;

  assign freed = req_count_t'(pop_q) + req_count_t'(credit_return);
  assign credit_d = fab_link_up_q && !drain_i && ((credits_q != '0) || (freed != '0));
  assign credits_d = credits_q + freed - req_count_t'(credit_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q     <= 1'b0;
      credits_q <= req_count_t'(DEPTH);
      credit_q  <= 1'b0;
    end else begin
      pop_q     <= pop;
      credits_q <= credits_d;
      credit_q  <= credit_d;
    end
  end

  assign fab_req_credit_o = credit_q;
  assign credits_home_o   = (credits_q == req_count_t'(DEPTH)) && (occupancy == '0);

  // RESPONSE CREDITS
  credit_t rsp_credits_q;
  logic    rsp_gain;

  assign rsp_gain = fab_rsp_credit_i && fab_link_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credits_q <= '0;
    end else begin
      rsp_credits_q <= rsp_credits_q + credit_t'(rsp_gain) - credit_t'(rsp_spend_i);
    end
  end

  assign rsp_credit_o = rsp_credits_q != '0;

  // HOME OUTBOUND CREDITS
  logic req_back;
  logic wb_back;
  logic srsp_back;

  amu_coh_credit u_req_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (home_link_up_q),
      .credit_i   (home_req_credit_i),
      .spend_i    (req_spend_i),
      .available_o(req_credit_o),
      .all_back_o (req_back)
  );

  amu_coh_credit u_wb_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (home_link_up_q),
      .credit_i   (home_wb_credit_i),
      .spend_i    (wb_spend_i),
      .available_o(wb_credit_o),
      .all_back_o (wb_back)
  );

  amu_coh_credit u_srsp_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (home_link_up_q),
      .credit_i   (home_srsp_credit_i),
      .spend_i    (srsp_spend_i),
      .available_o(srsp_credit_o),
      .all_back_o (srsp_back)
  );

  assign home_credits_back_o = req_back && wb_back && srsp_back;

  // GNT CHANNEL
  // A GNT credit stands for a fill buffer entry and a GrantAck queue entry, so
  // it is returned once both are free. The home can spend it from the cycle after it is driven.
  gnt_count_t                 gnt_held_q;  // credits given to the home, gnt_credit_q too
  gnt_count_t                 gnt_held_d;
  logic       [GNT_COUNT_W:0] gnt_committed;
  logic                       gnt_credit_d;
  logic                       gnt_credit_q;
  logic                       gnt_beat;
  logic                       gnt_overrun;

  assign gnt_beat = home_link_up_q && home_gnt_valid_i;
  assign gnt_take_o = gnt_beat && gnt_held_q > gnt_count_t'(gnt_credit_q);
  assign gnt_overrun = gnt_beat && gnt_held_q <= gnt_count_t'(gnt_credit_q);
  assign gnt_committed = {1'b0, gnt_held_q} + {1'b0, gnt_used_i};
  assign gnt_credit_d = home_link_up_q && gnt_committed < (GNT_COUNT_W + 1)'(GNT_CREDITS);

  always_comb begin
    gnt_held_d = gnt_held_q + gnt_count_t'(gnt_credit_d) - gnt_count_t'(gnt_take_o);
    if (!home_link_up_q) begin
      gnt_held_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_held_q   <= '0;
      gnt_credit_q <= 1'b0;
    end else begin
      gnt_held_q   <= gnt_held_d;
      gnt_credit_q <= gnt_credit_d;
    end
  end

  assign home_gnt_credit_o = gnt_credit_q;

  // RSP CHANNEL
  // Every RSP beat is consumed in its own cycle, so its credit is free at once.
  // As on GNT, a credit can be spent from the cycle after it is driven.
  rsp_count_t rsp_held_q;  // credits given to the home, rsp_credit_q too
  rsp_count_t rsp_held_d;
  logic       rsp_credit_d;
  logic       rsp_credit_q;
  logic       rsp_beat;
  logic       rsp_overrun;

  assign rsp_beat = home_link_up_q && home_rsp_valid_i;
  assign rsp_take_o = rsp_beat && rsp_held_q > rsp_count_t'(rsp_credit_q);
  assign rsp_overrun = rsp_beat && rsp_held_q <= rsp_count_t'(rsp_credit_q);
  assign rsp_credit_d = home_link_up_q && rsp_held_q < rsp_count_t'(HRSP_CREDITS);

  always_comb begin
    rsp_held_d = rsp_held_q + rsp_count_t'(rsp_credit_d) - rsp_count_t'(rsp_take_o);
    if (!home_link_up_q) begin
      rsp_held_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_held_q   <= '0;
      rsp_credit_q <= 1'b0;
    end else begin
      rsp_held_q   <= rsp_held_d;
      rsp_credit_q <= rsp_credit_d;
    end
  end

  assign home_rsp_credit_o = rsp_credit_q;

  // SNP CHANNEL
  // The capture register is the snoop front buffer.
  logic snp_overrun;
  /* verilator lint_off UNUSEDSIGNAL */
  logic snp_idle;  // the power control reads the lookup and the trackers itself
  /* verilator lint_on UNUSEDSIGNAL */

  amu_snoop_queue u_snoop_queue (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .link_up_i              (home_link_up_q),
      .home_snp_valid_i       (home_snp_valid_i),
      .home_snp_flit_i        (home_snp_flit_i),
      .home_snp_credit_o      (home_snp_credit_o),
      .lookup_o               (snp_lookup_o),
      .tracked_i              (snp_tracked_i),
      .overrun_o              (snp_overrun),
      .idle_o                 (snp_idle),
      .srsp_answer_i          (home_srsp_valid_i && home_srsp_flit_i.kind != SRSP_GRANT_ACK),
      .srsp_line_i            (home_srsp_flit_i.line_addr),
      .srsp_credit_available_i(srsp_credit_o)
  );

  // SNOOPED LINE AGAINST THE HEAD
  // The directory makes a line op to the snooped line wait in its lookup
  // cycle. The snoop line is compared in its capture cycle with every value
  // the head can hold next, and the registered pop selects in the lookup
  // cycle, so no 42-bit compare reaches head_pop_i. The port flit's compare
  // runs from a chip input into a flop, which the 20 % input delay allows.
  line_addr_t snp_line;
  line_addr_t head_line;
  line_addr_t tail_line;
  line_addr_t port_line;
  logic       snp_next_same;  // a head loaded in this cycle matches
  logic       snp_free_same_q;
  logic       snp_kept_same_q;

  assign snp_line = home_snp_flit_i.line_addr;
  assign head_line = head_q.addr[ADDR_W-1:LINE_OFFSET_W];
  assign tail_line = tail_head_i.addr[ADDR_W-1:LINE_OFFSET_W];
  assign port_line = fab_req_flit_i.addr[ADDR_W-1:LINE_OFFSET_W];
  assign snp_next_same = (tail_count_i != '0) ? snp_line == tail_line : push && snp_line == port_line;

  always_ff @(posedge clk_i) begin
    snp_free_same_q <= snp_next_same;
    snp_kept_same_q <= head_valid_q ? snp_line == head_line : snp_next_same;
  end

  assign snp_same_line_o = pop_q ? snp_free_same_q : snp_kept_same_q;

  // PROTOCOL ERRORS
  // A GNT or RSP beat that arrives while the coherent requester is gated
  // answers nothing outstanding, because a fetch or writeback keeps it
  // clocked, so it is counted here.
  logic proto_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_err_q <= 1'b0;
    end else begin
      proto_err_q <= overrun || gnt_overrun || rsp_overrun || snp_overrun
                     || ((gnt_take_o || rsp_take_o) && !coh_en_i);
    end
  end

  assign proto_err_o = proto_err_q;

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(ReqValidKnown, fab_req_valid_i)
  `AMU_ASSERT(ReqFlitKnown, fab_req_valid_i |-> !$isunknown(fab_req_flit_i))
  `AMU_ASSERT(HeadPopKnown, head_valid_q |-> !$isunknown(head_pop_i))
  `AMU_ASSERT_KNOWN(CreditKnown, fab_req_credit_o)
  `AMU_ASSERT_KNOWN(CreditsHomeKnown, credits_home_o)
  `AMU_ASSERT_KNOWN(GntValidKnown, home_gnt_valid_i)
  `AMU_ASSERT_KNOWN(RspValidKnown, home_rsp_valid_i)
  `AMU_ASSERT_KNOWN(InboundCreditsKnown, {home_gnt_credit_o, home_rsp_credit_o})

  // Credit protocol: only a flit on a credit the fabric holds is taken in.
  `AMU_ASSERT(TakenHasRoom, push |-> !full)
  `AMU_ASSERT(TakenHasCredit,
              taken |-> int'(credits_q) + int'(pop_q) + int'(credit_q) + int'(occupancy) < DEPTH)
  `AMU_ASSERT(CreditsBounded,
              int'(credits_q) + int'(pop_q) + int'(credit_q) + int'(occupancy) <= DEPTH)
  `AMU_ASSERT(TakenOnlyLinkedUp, taken |-> fab_link_up_q)
  `AMU_ASSERT(CreditOnlyLinkedUp, fab_req_credit_o |-> $past(fab_link_up_q) && !$past(drain_i))
  `AMU_ASSERT(RspCreditNotNegative, rsp_spend_i |-> rsp_credits_q != '0)
  `AMU_ASSERT(RspCreditNoOverflow, rsp_gain && !rsp_spend_i |-> rsp_credits_q != '1)

  // Front buffer
  `AMU_ASSERT(TailBehindHead, (tail_count_i != '0) |-> head_valid_q)
  `AMU_ASSERT(TailBounded, int'(tail_count_i) < DEPTH)
  `AMU_ASSERT(
      SnoopSameLineExact,
      snp_lookup_o.valid |-> snp_same_line_o == (head_valid_q && snp_lookup_o.line_addr == head_line))
  `AMU_ASSERT(HeadHeldUntilPop, head_valid_q && !head_pop_i |=> head_valid_q && $stable(head_q))
  `AMU_ASSERT(NoCreditReturnHeld, head_valid_q |-> (head_q.opcode != OP_CREDIT_RETURN))
  `AMU_ASSERT(HomeMeansEmpty, credits_home_o |-> !head_valid_q)
  `AMU_ASSERT(HomeMeansNoFreedEntry, credits_home_o |-> !pop_q)

  // Home inbound channels
  `AMU_ASSERT(GntHeldRange, gnt_held_q <= gnt_count_t'(GNT_CREDITS))
  `AMU_ASSERT(GntCommittedRange, gnt_committed <= (GNT_COUNT_W + 1)'(GNT_CREDITS))
  `AMU_ASSERT(RspHeldRange, rsp_held_q <= rsp_count_t'(HRSP_CREDITS))

`ifndef SYNTHESIS
  // Credits each peer can spend, counted from the port signals alone. A credit
  // is the peer's from the cycle after it is driven.
  int fabric_spendable_q;
  int gnt_spendable_q;
  int rsp_spendable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fabric_spendable_q <= 0;
      gnt_spendable_q    <= 0;
      rsp_spendable_q    <= 0;
    end else begin
      fabric_spendable_q <= fabric_spendable_q + int'(fab_req_credit_o) - int'(taken);
      gnt_spendable_q    <= gnt_spendable_q + int'(home_gnt_credit_o) - int'(gnt_take_o);
      rsp_spendable_q    <= rsp_spendable_q + int'(home_rsp_credit_o) - int'(rsp_take_o);
    end
  end

  `AMU_ASSERT(ReqTakenOnSpendableCredit, fab_req_valid_i |-> taken == (fabric_spendable_q > 0))
  `AMU_ASSERT(GntTakenOnSpendableCredit, gnt_beat |-> gnt_take_o == (gnt_spendable_q > 0))
  `AMU_ASSERT(RspTakenOnSpendableCredit, rsp_beat |-> rsp_take_o == (rsp_spendable_q > 0))
`endif

  `AMU_COVER(FifoFull, full)
  `AMU_COVER(FlitWithoutCredit, overrun)
  `AMU_COVER(BypassIntoHead, push && !head_valid_q)
  `AMU_COVER(PopAndCreditReturn, pop_q && credit_return)
  `AMU_COVER(BeatWhileGated, (gnt_take_o || rsp_take_o) && !coh_en_i)

endmodule
