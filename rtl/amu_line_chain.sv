// Chain records per line and for the side chain, the two-stage table issue and the shadow of E1 to E5.
module amu_line_chain
  import amu_pkg::*;
#(
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES  = amu_pkg::LINES,
    /* verilator lint_on VARHIDDEN */
    parameter bit          FP_EN  = 1'b0,
    parameter int unsigned STAGES = 5
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // I2 REQUEST
    input  logic                    i2_valid_i,
    input  logic                    i2_side_i,                  // decode error or barrier op
    input  slot_t                   i2_slot_i,
    input  logic       [ LINES-1:0] i2_oh_i,                    // the slot as one bit on a hit
    input  amu_issue_t              i2_issue_i,
    input  logic                    i2_fast_ok_i,               // matched line held and open
    output logic                    i2_fast_o,
    // APPENDS
    input  logic       [ LINES-1:0] add_oh_i,                   // line takes the new entry
    input  logic                    err_add_i,                  // side chain takes the new entry
    input  entry_t                  alloc_entry_i,
    output logic                    link_o,
    output entry_t                  link_prev_o,
    output logic       [ LINES-1:0] nonempty_q_o,
    output logic       [ LINES-1:0] nonempty_d_o,
    // LINE STATE
    input  logic                    hold_i,                     // no E1 read next cycle
    output logic                    hold_yield_o,               // fast-path op took E1 in hold
    input  logic       [ LINES-1:0] open_q_i,                   // state lets the line issue
    input  logic       [ LINES-1:0] closed_q_i,
    input  logic       [ LINES-1:0] forced_q_i,
    input  logic       [ LINES-1:0] fill_pending_q_i,           // Filling, fill head not issued
    input  logic       [ LINES-1:0] failed_q_i,
    input  logic                    fill_grant_i,               // Grant into a fill buffer
    input  slot_t                   fill_grant_slot_i,
    input  fill_idx_t               fill_grant_idx_i,
    input  logic       [ LINES-1:0] granted_i,                  // fill_grant_i by line
    input  logic       [ LINES-1:0] snooped_i,                  // snoop classified, by line
    output logic       [ LINES-1:0] pop_oh_o,
    // HEAD READ
    output entry_t                  head_entry_o,
    input  amu_issue_t              head_issue_i,
    input  entry_t                  head_next_i,
    // EXECUTE
    output amu_issue_t              issue_o,
    output logic                    line_issue_o,
    output slot_t                   line_issue_slot_o,
    output logic                    line_issue_maybe_o,         // a line op may issue now
    output slot_t                   issue_slot_o,               // slot of the line op that issues
    output logic       [STAGES-1:0] stage_valid_o,
    output slot_t                   stage_slot_o      [STAGES]
);

  `include "amu_assert.svh"

  localparam int unsigned SLOT_IW = $clog2(LINES);
  localparam int unsigned YIELD_W = $clog2(HIT_YIELDS + 1);

  typedef logic [SLOT_IW-1:0] slot_idx_t;

  function automatic logic [LINES-1:0] slot_bit(input logic valid, input slot_idx_t idx);
    return valid ? (LINES)'(1) << idx : '0;
  endfunction

  // CHAIN RECORDS
  entry_t                 head_q                                                       [ LINES];
  entry_t                 head_d                                                       [ LINES];
  entry_t                 tail_q                                                       [ LINES];
  entry_t                 tail_d                                                       [ LINES];
  logic      [ LINES-1:0] nonempty_q;
  logic      [ LINES-1:0] nonempty_d;
  logic      [ LINES-1:0] single_q;  // exactly one entry in the chain
  logic      [ LINES-1:0] single_d;

  // Decode errors and barrier ops wait in a side chain of their own when E1
  // is taken. Barrier ops keep their arrival order through it.
  entry_t                 err_head_q;
  entry_t                 err_head_d;
  entry_t                 err_tail_q;
  entry_t                 err_tail_d;
  logic                   err_nonempty_q;
  logic                   err_nonempty_d;
  logic                   err_single_q;
  logic                   err_single_d;
  logic                   err_ready_q;
  logic                   err_ready_d;

  // Line ops in E1 to E5
  logic      [STAGES-1:0] shadow_valid_q;
  slot_idx_t              shadow_slot_q                                                [STAGES];

  // FP ADD HAZARD
  // The sum of an FP add exists only at the end of its E4, so an op that
  // overlaps it in slot, word and lane must not issue in the two cycles after
  // it. The table op is dropped in P2 and its line stays ready, and the I2 op
  // appends to its chain. The pick passes over a line whose FP add issued in
  // the last cycle while another line is ready, so that other lines fill the
  // cycles such an op would lose.
  logic                   p2_hazard;
  logic                   i2_hazard;
  logic      [ LINES-1:0] fadd_line;

  // ISSUE PICK (P1)
  // The pick bits are loaded from the records of this cycle, so they lag the
  // records by one cycle. P2 checks the record of its line again.
  logic      [ LINES-1:0] pick_oh;
  logic                   pick_err;
  logic                   pick_hold;  // snoop hold or yield, P2 keeps its pick
  logic                   p2_valid;
  logic                   p2_err;
  slot_t                  p2_slot_full;
  slot_idx_t              p2_slot;
  logic      [ LINES-1:0] p2_oh_q;
  logic      [ LINES-1:0] taken;  // P2 holds the last op, fill head or forced op
  logic      [ LINES-1:0] offer;  // chain not empty and the record lets the line issue

  assign taken = p2_oh_q & (single_q | fill_pending_q_i | forced_q_i);
  assign offer = nonempty_q & open_q_i;

  amu_issue_pick #(
      .LINES(LINES)
  ) u_issue_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hold_i     (pick_hold),
      .offer_i    (offer),
      .closed_i   (closed_q_i),
      .fill_i     (fill_pending_q_i),
      .taken_i    (taken),
      .granted_i  (granted_i),
      .snooped_i  (snooped_i),
      .defer_i    (fadd_line),
      .err_ready_i(err_ready_q),
      .pick_oh_o  (pick_oh),
      .pick_err_o (pick_err),
      .p2_valid_o (p2_valid),
      .p2_err_o   (p2_err),
      .p2_slot_o  (p2_slot_full)
  );

  assign p2_slot = slot_idx_t'(p2_slot_full);

  // P2 HEAD READ AND ISSUE
  // The line in P2 is also kept as one bit, which selects its records.
  entry_t     p2_tail;
  fill_idx_t  p2_fill_idx;
  logic       p2_go;
  logic       p2_line;
  logic       p2_fill;
  logic       p2_next_is_tail;
  amu_issue_t p2_issue;
  logic       i2_fast;
  logic       i2_fast_want;
  logic       e1_claim;
  logic       e1_firm;
  logic       e1_yield;
  logic       p2_yield;
  logic       hold_stop;  // the hold keeps the op in P2 this cycle
  logic       p2_reads;  // the op issued from P2 reads the line store in E1
  logic       line_issue;
  slot_t      issue_slot;

  // The pick saw the records of the cycle before, so an op whose line was
  // closed, released or given back since then is dropped here and stays at
  // its chain head. The fill head and the forced op pass a close.
  assign p2_go = p2_valid && !hold_stop && !p2_yield;
  assign p2_fill = |(p2_oh_q & fill_pending_q_i);
  assign p2_line = p2_go && !p2_err && (|(p2_oh_q & offer)) && !p2_hazard;
  assign p2_reads = p2_line && !p2_fill && !(|(p2_oh_q & failed_q_i));
  assign p2_next_is_tail = head_next_i == (p2_err ? err_tail_q : p2_tail);

  always_comb begin
    p2_tail = '0;
    for (int s = 0; s < LINES; s++) begin
      p2_tail = p2_tail | (p2_oh_q[s] ? tail_q[s] : '0);
    end
  end

  // FILL BUFFER OF THE LINE IN P2
  // Only the fill head needs its buffer, so each buffer keeps its slot from
  // the Grant until its head issues, instead of a buffer number per line.
  logic      [FILL_BUFS-1:0] fill_busy_q;
  slot_idx_t                 fill_slot_q [FILL_BUFS];
  logic      [FILL_BUFS-1:0] fill_match;

  always_comb begin
    for (int b = 0; b < FILL_BUFS; b++) begin
      fill_match[b] = fill_busy_q[b] && fill_slot_q[b] == p2_slot;
    end
    p2_fill_idx = '0;
    for (int b = 0; b < FILL_BUFS; b++) begin
      if (fill_match[b]) begin
        p2_fill_idx = fill_idx_t'(b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_busy_q <= '0;
    end else begin
      if (p2_line && p2_fill) begin
        fill_busy_q[p2_fill_idx] <= 1'b0;
      end
      if (fill_grant_i) begin
        fill_busy_q[fill_grant_idx_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_grant_i) begin
      fill_slot_q[fill_grant_idx_i] <= slot_idx_t'(fill_grant_slot_i);
    end
  end

  always_comb begin
    p2_issue            = head_issue_i;
    p2_issue.valid      = 1'b1;
    p2_issue.entry      = head_entry_o;
    p2_issue.slot       = p2_err ? '0 : p2_slot_full;
    p2_issue.from_table = 1'b1;
    p2_issue.payload    = '0;
    p2_issue.fill       = p2_line && p2_fill;
    p2_issue.fill_idx   = p2_fill ? p2_fill_idx : '0;
    if (p2_line && (|(p2_oh_q & failed_q_i))) begin
      p2_issue.status = ST_ERR_FETCH;
    end
  end

  // I2 FAST PATH
  // E1 is claimed by the op in P2, of any kind, and by the snoop hold. A
  // line op on the fast path takes E1 from either until they have given way
  // HIT_YIELDS cycles in a row, and the claim is then firm. P2 keeps its op
  // and P1 makes no pick while P2 yields. P1 picks into an empty P2 in the
  // hold as well. A line op that takes E1 in the hold reads in the next
  // cycle, so the snoop raises the hold again. A side-chain op takes E1 from
  // the op in P2 only as the first yield of a run and is not counted, so it
  // never uses up the yields that hits need. It reads nothing and may pass
  // the hold.
  //
  // The hold and the op in P2 take the cycles left to them in turn. Without
  // the turn a stream of release reads from reused snoop trackers could take
  // every such cycle and keep the op in P2, and the pick behind it, waiting
  // without bound.
  logic [YIELD_W-1:0] yield_run_q;
  logic               p2_turn_q;  // the hold kept this P2 op once already
  logic               side_yield_q;  // a side-chain op took E1 from P2 last cycle
  logic               side_may_pass;

  always_comb begin
    i2_fast_want = 1'b0;
    if (i2_valid_i) begin
      i2_fast_want = i2_side_i ? !err_nonempty_q
                               : (i2_fast_ok_i && !(|(i2_oh_i & nonempty_q)) && !i2_hazard);
    end
  end

  assign e1_claim = p2_valid || hold_i;
  assign e1_firm = yield_run_q == YIELD_W'(HIT_YIELDS);
  assign side_may_pass = !p2_valid || (yield_run_q == '0 && !side_yield_q);
  assign i2_fast = i2_fast_want && (i2_side_i ? side_may_pass : !(e1_claim && e1_firm));
  assign p2_yield = i2_fast && p2_valid;
  assign hold_stop = hold_i && !(p2_valid && p2_turn_q);
  assign e1_yield = i2_fast && !i2_side_i && e1_claim;
  assign pick_hold = (hold_stop && p2_valid) || p2_yield;
  assign hold_yield_o = hold_i && ((i2_fast && !i2_side_i) || p2_reads);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_run_q  <= '0;
      p2_turn_q    <= 1'b0;
      side_yield_q <= 1'b0;
    end else begin
      side_yield_q <= i2_fast && i2_side_i && p2_valid;
      if (e1_yield) begin
        yield_run_q <= yield_run_q + YIELD_W'(1);
      end else begin
        yield_run_q <= '0;
      end
      if (p2_go) begin
        p2_turn_q <= 1'b0;
      end else if (hold_i && p2_valid && !i2_fast) begin
        p2_turn_q <= 1'b1;
      end
    end
  end

  always_comb begin
    issue_o = '0;
    if (p2_line || (p2_go && p2_err)) begin
      issue_o = p2_issue;
    end else if (i2_fast) begin
      issue_o       = i2_issue_i;
      issue_o.entry = alloc_entry_i;
      issue_o.slot  = i2_side_i ? '0 : i2_slot_i;
    end
  end

  assign line_issue = p2_line || (i2_fast && !i2_side_i);
  assign i2_fast_o = i2_fast;
  assign line_issue_o = line_issue;

  // The slot of a line issue is chosen by the registered P2 valid, so the
  // snoop compare does not wait for the P2 decision. The shadow and the
  // classify's force take the slot of the op that issued, which differs in
  // a yield.
  assign line_issue_slot_o = (p2_valid && !p2_err) ? p2_slot_full : i2_slot_i;
  assign line_issue_maybe_o = (p2_valid && !p2_err) || (i2_valid_i && !i2_side_i);
  assign issue_slot = p2_yield ? i2_slot_i : line_issue_slot_o;
  assign issue_slot_o = issue_slot;
  assign pop_oh_o = p2_line ? p2_oh_q : '0;

  // P2 HEAD REGISTER
  // The head entry of the line going to P2 is taken here, so that P2 reads
  // the table from a flop. A line picked while its P2 op issues takes the
  // next entry read in this cycle. While P2 keeps its op, the line in P2 is
  // the one going to P2.
  logic   [LINES-1:0] next_p2_oh;
  logic               next_p2_err;
  entry_t             picked_head;
  logic               repick;
  entry_t             p2_head_q;
  entry_t             p2_head_d;

  assign next_p2_oh  = pick_hold ? p2_oh_q : pick_oh;
  assign next_p2_err = pick_hold ? (p2_valid && p2_err) : pick_err;

  always_comb begin
    picked_head = '0;
    for (int s = 0; s < LINES; s++) begin
      picked_head = picked_head | (next_p2_oh[s] ? head_q[s] : '0);
    end
  end

  assign repick = p2_line && (|(next_p2_oh & p2_oh_q));

  always_comb begin
    if (next_p2_err) begin
      p2_head_d = err_head_d;
    end else if (repick) begin
      p2_head_d = head_next_i;
    end else begin
      p2_head_d = picked_head;
    end
  end

  assign head_entry_o = p2_head_q;

  // CHAINS
  // Head and tail change only here. An append that meets the pop of the last
  // entry makes the new entry the head.
  always_comb begin
    for (int s = 0; s < LINES; s++) begin
      head_d[s] = head_q[s];
      tail_d[s] = tail_q[s];
      nonempty_d[s] = nonempty_q[s];
      single_d[s] = single_q[s];
      if (pop_oh_o[s]) begin
        if (single_q[s]) begin
          nonempty_d[s] = 1'b0;
          single_d[s]   = 1'b0;
        end else begin
          head_d[s]   = head_next_i;
          single_d[s] = p2_next_is_tail;
        end
      end
      if (add_oh_i[s]) begin
        tail_d[s] = alloc_entry_i;
        if (nonempty_d[s]) begin
          single_d[s] = 1'b0;
        end else begin
          head_d[s]     = alloc_entry_i;
          nonempty_d[s] = 1'b1;
          single_d[s]   = 1'b1;
        end
      end
    end
  end

  always_comb begin
    err_head_d = err_head_q;
    err_tail_d = err_tail_q;
    err_nonempty_d = err_nonempty_q;
    err_single_d = err_single_q;
    if (p2_go && p2_err) begin
      if (err_single_q) begin
        err_nonempty_d = 1'b0;
        err_single_d   = 1'b0;
      end else begin
        err_head_d   = head_next_i;
        err_single_d = p2_next_is_tail;
      end
    end
    if (err_add_i) begin
      err_tail_d = alloc_entry_i;
      if (err_nonempty_d) begin
        err_single_d = 1'b0;
      end else begin
        err_head_d     = alloc_entry_i;
        err_nonempty_d = 1'b1;
        err_single_d   = 1'b1;
      end
    end
  end

  // A request in I2 whose chain is not empty always appends, so the link reads flops only.
  assign link_o = i2_valid_i && (i2_side_i ? err_nonempty_q : (|(i2_oh_i & nonempty_q)));
  always_comb begin
    link_prev_o = '0;
    for (int s = 0; s < LINES; s++) begin
      link_prev_o = link_prev_o | (i2_oh_i[s] ? tail_q[s] : '0);
    end
    if (i2_side_i) begin
      link_prev_o = err_tail_q;
    end
  end
  assign nonempty_q_o = nonempty_q;
  assign nonempty_d_o = nonempty_d;

  // The error chain is one line, so its ready bit follows this cycle's events.
  assign err_ready_d  = err_nonempty_d && !(next_p2_err && err_single_d);

  // SHADOW OF E1 TO E5
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
      for (int k = 0; k < STAGES; k++) begin
        shadow_slot_q[k] <= '0;
      end
    end else begin
      shadow_valid_q[0] <= line_issue;
      shadow_slot_q[0]  <= slot_idx_t'(issue_slot);
      for (int k = 1; k < STAGES; k++) begin
        shadow_valid_q[k] <= shadow_valid_q[k-1];
        shadow_slot_q[k]  <= shadow_slot_q[k-1];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < STAGES; k++) begin
      stage_slot_o[k] = slot_t'(shadow_slot_q[k]);
    end
  end

  assign stage_valid_o = shadow_valid_q;

  // FP ADDS IN E1 AND E2
  if (FP_EN) begin : g_fadd_hazard
    localparam int unsigned FADD_STAGES = 2;

    logic       [FADD_STAGES-1:0] fadd_valid_q;
    slot_idx_t                    fadd_slot_q  [FADD_STAGES];
    word_idx_t                    fadd_word_q  [FADD_STAGES];
    lane_mask_t                   fadd_lanes_q [FADD_STAGES];
    logic                         fadd_issue;

    assign fadd_issue = line_issue && issue_o.opcode == OP_FADD && issue_o.status == ST_OK;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fadd_valid_q <= '0;
        for (int k = 0; k < FADD_STAGES; k++) begin
          fadd_slot_q[k]  <= '0;
          fadd_word_q[k]  <= '0;
          fadd_lanes_q[k] <= '0;
        end
      end else begin
        fadd_valid_q[0] <= fadd_issue;
        fadd_slot_q[0]  <= slot_idx_t'(issue_slot);
        fadd_word_q[0]  <= issue_o.word;
        fadd_lanes_q[0] <= issue_o.lanes;
        for (int k = 1; k < FADD_STAGES; k++) begin
          fadd_valid_q[k] <= fadd_valid_q[k-1];
          fadd_slot_q[k]  <= fadd_slot_q[k-1];
          fadd_word_q[k]  <= fadd_word_q[k-1];
          fadd_lanes_q[k] <= fadd_lanes_q[k-1];
        end
      end
    end

    assign fadd_line = slot_bit(fadd_valid_q[0], fadd_slot_q[0]);

    always_comb begin
      p2_hazard = 1'b0;
      i2_hazard = 1'b0;
      for (int k = 0; k < FADD_STAGES; k++) begin
        p2_hazard = p2_hazard || (fadd_valid_q[k] && fadd_slot_q[k] == p2_slot
            && fadd_word_q[k] == head_issue_i.word && (|(fadd_lanes_q[k] & head_issue_i.lanes)));
        i2_hazard = i2_hazard || (fadd_valid_q[k] && fadd_slot_q[k] == slot_idx_t'(i2_slot_i)
            && fadd_word_q[k] == i2_issue_i.word && (|(fadd_lanes_q[k] & i2_issue_i.lanes)));
      end
    end

`ifndef SYNTHESIS
    // Issue history kept apart from the hazard registers
    logic       [FADD_STAGES-1:0] past_fadd;
    slot_t                        past_slot    [FADD_STAGES];
    word_idx_t                    past_word    [FADD_STAGES];
    lane_mask_t                   past_lanes   [FADD_STAGES];
    logic                         overlap_past;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        past_fadd <= '0;
        for (int k = 0; k < FADD_STAGES; k++) begin
          past_slot[k]  <= '0;
          past_word[k]  <= '0;
          past_lanes[k] <= '0;
        end
      end else begin
        past_fadd     <= {past_fadd[0], fadd_issue};
        past_slot[0]  <= issue_o.slot;
        past_word[0]  <= issue_o.word;
        past_lanes[0] <= issue_o.lanes;
        past_slot[1]  <= past_slot[0];
        past_word[1]  <= past_word[0];
        past_lanes[1] <= past_lanes[0];
      end
    end

    always_comb begin
      overlap_past = 1'b0;
      for (int k = 0; k < FADD_STAGES; k++) begin
        overlap_past = overlap_past || (past_fadd[k] && past_slot[k] == issue_o.slot
            && past_word[k] == issue_o.word && (|(past_lanes[k] & issue_o.lanes)));
      end
    end

    `AMU_ASSERT(NoIssueOverFreshFadd, line_issue |-> !overlap_past)
    `AMU_COVER(FaddHeldInP2, p2_go && !p2_err && p2_hazard)
    `AMU_COVER(FaddHeldInI2, i2_valid_i && !i2_side_i && i2_fast_ok_i && i2_hazard)
    `AMU_COVER(FaddHeldOtherLineIssues, $past(p2_go && !p2_err && p2_hazard) && p2_line && $past(
               p2_slot) != p2_slot)
`endif
  end else begin : g_no_fadd_hazard
    assign p2_hazard = 1'b0;
    assign i2_hazard = 1'b0;
    assign fadd_line = '0;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < LINES; s++) begin
        head_q[s] <= '0;
        tail_q[s] <= '0;
      end
      nonempty_q     <= '0;
      single_q       <= '0;
      err_head_q     <= '0;
      err_tail_q     <= '0;
      err_nonempty_q <= 1'b0;
      err_single_q   <= 1'b0;
      err_ready_q    <= 1'b0;
      p2_head_q      <= '0;
      p2_oh_q        <= '0;
    end else begin
      for (int s = 0; s < LINES; s++) begin
        head_q[s] <= head_d[s];
        tail_q[s] <= tail_d[s];
      end
      nonempty_q     <= nonempty_d;
      single_q       <= single_d;
      err_head_q     <= err_head_d;
      err_tail_q     <= err_tail_d;
      err_nonempty_q <= err_nonempty_d;
      err_single_q   <= err_single_d;
      err_ready_q    <= err_ready_d;
      p2_head_q      <= p2_head_d;
      p2_oh_q        <= next_p2_oh;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LINES-1:0] chain_ok;
  logic [LINES-1:0] p2_oh;  // line in P2 from the slot number
  logic [     31:0] p2_drop_count_q;  // P2 picks dropped, read by the testbench
  logic             p2_drop;

  assign p2_oh   = slot_bit(p2_valid && !p2_err, p2_slot);
  assign p2_drop = p2_go && !p2_err && !p2_line;

  always_comb begin
    for (int s = 0; s < LINES; s++) begin
      chain_ok[s] = single_q[s] ? (nonempty_q[s] && head_q[s] == tail_q[s])
                                : (!nonempty_q[s] || head_q[s] != tail_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_drop_count_q <= '0;
    end else if (p2_drop) begin
      p2_drop_count_q <= p2_drop_count_q + 32'd1;
    end
  end

  `AMU_ASSERT(ChainHeadTail, &chain_ok)
  `AMU_ASSERT(ErrChainHeadTail, !err_single_q || (err_nonempty_q && err_head_q == err_tail_q))
  `AMU_ASSERT(P2OneHot, p2_oh_q == p2_oh)
  `AMU_ASSERT(ReadyHasChain, (u_issue_pick.ready_q & ~nonempty_q) == '0)
  `AMU_ASSERT(P2LineHasChain, p2_valid && !p2_err |-> nonempty_q[p2_slot])
  `AMU_ASSERT(BypassNotLast, repick |-> !(|taken))
  `AMU_ASSERT(DroppedOpStaysHead, p2_drop |=> head_q[$past(p2_slot)] == $past(p2_head_q))
  `AMU_ASSERT(DroppedOpPickedFirst, p2_drop && (|(next_p2_oh & p2_oh_q)) |=> p2_head_q == $past
                                    (p2_head_q))
  `AMU_ASSERT(FillHeadNotDropped, p2_go && !p2_err && p2_fill |-> p2_line)
  `AMU_ASSERT(ForcedNotDroppedForClose,
              p2_go && !p2_err && (|(p2_oh_q & forced_q_i)) && !p2_hazard |-> p2_line)
  `AMU_ASSERT(OneFillPerSlot, $onehot0(fill_match))
  `AMU_ASSERT(FillHeadHasBuffer, p2_line && p2_fill |-> (|fill_match))
  `AMU_ASSERT(ErrReadyMatchesRecords,
              err_ready_q == (err_nonempty_q && !(p2_valid && p2_err && err_single_q)))
  `AMU_ASSERT(P2HeadIsLineHead,
              p2_valid && !p2_err |-> nonempty_q[p2_slot] && p2_head_q == head_q[p2_slot])
  `AMU_ASSERT(P2HeadIsErrHead, p2_valid && p2_err |-> err_nonempty_q && p2_head_q == err_head_q)
  `AMU_ASSERT(PopErrNonEmpty, p2_go && p2_err |-> err_nonempty_q)
  `AMU_ASSERT(OneIssue, !(p2_go && i2_fast))
  `AMU_ASSERT(HoldIssueOnTurn, hold_i && issue_o.valid |-> i2_fast || p2_turn_q)
  `AMU_ASSERT(LineIssueSlot,
              line_issue && !p2_yield |-> line_issue_maybe_o && line_issue_slot_o == issue_o.slot)
  `AMU_ASSERT(IssueSlotTrue, line_issue |-> issue_slot == issue_o.slot)
  `AMU_ASSERT(YieldLimit, e1_yield |-> yield_run_q < YIELD_W'(HIT_YIELDS))
  `AMU_ASSERT(FirmClaimWins, e1_claim && e1_firm && !i2_side_i |-> !i2_fast)
  `AMU_ASSERT(SideOpFirstYield,
              i2_fast && i2_side_i && p2_valid |-> yield_run_q == '0 && !side_yield_q)
  `AMU_ASSERT(YieldKeepsP2, p2_yield |=> p2_valid && p2_oh_q == $past(p2_oh_q)
                            && p2_head_q == $past(p2_head_q))
  `AMU_ASSERT(FastOnlyWithEmptyChain,
              i2_fast && !i2_side_i |-> !nonempty_q[slot_idx_t'(i2_slot_i)] && i2_fast_ok_i)
  `AMU_ASSERT(LinkOnAppend, link_o == ((|(add_oh_i & nonempty_q)) || (err_add_i && err_nonempty_q)))
  `AMU_ASSERT(AddOneLine, $onehot0(add_oh_i) && !(err_add_i && (|add_oh_i)))
  `AMU_ASSERT_KNOWN(IssueValidKnown, issue_o.valid)
  `AMU_ASSERT_KNOWN(P2HeadKnown, p2_head_q)

  `AMU_COVER(AppendMeetsLastPop, |(pop_oh_o & add_oh_i & single_q))
  `AMU_COVER(HitTakesE1, p2_yield && !i2_side_i)
  `AMU_COVER(ForcedOpYields, p2_yield && (|(p2_oh_q & forced_q_i)))
  `AMU_COVER(SideOpYields, p2_yield && p2_err)
  `AMU_COVER(SideOpPassesHold, hold_i && i2_fast && i2_side_i)
  `AMU_COVER(HitTakesHold, hold_i && i2_fast && !i2_side_i)
  `AMU_COVER(HoldFirm, hold_i && e1_firm && i2_fast_want)
  `AMU_COVER(P2TurnInHold, hold_i && p2_go)
  `AMU_COVER(SameLinePickedTwice, p2_line && pick_oh[p2_slot])
  `AMU_COVER(DroppedLinePickedAgain, p2_drop && pick_oh[p2_slot])
  `AMU_COVER(ClosedPickDropped, p2_drop && closed_q_i[p2_slot] && !p2_hazard)
  `AMU_COVER(HoldWithLineInP2, hold_i && p2_valid && !p2_err)
  `AMU_COVER(HoldWithLoneErrWaiting, hold_i && p2_valid && !p2_err && err_single_q)
`endif

endmodule
