// Snoop trackers from the CAM lookup to the answer, the release and the refetch.
module amu_snoop
  import amu_pkg::*;
#(
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES  = amu_pkg::LINES,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned STAGES = 5
) (
    input logic clk_i,
    input logic rst_ni,
    // LOOKUP
    input logic lookup_valid_i,  // the CAM serves a snoop this cycle
    input logic lookup_hit_i,
    input slot_t lookup_slot_i,
    input line_addr_t lookup_line_i,
    // LINE RECORDS
    input amu_line_state_e state_i[LINES],
    input logic [LINES-1:0] nonempty_i,
    input logic [LINES-1:0] forced_i,
    input logic [LINES-1:0] evict_dirty_i,
    input logic [STAGES-1:0] stage_valid_i,  // line ops in E1 to E5
    input slot_t stage_slot_i[STAGES],
    input logic issue_valid_i,  // line op issued this cycle
    input slot_t issued_slot_i,
    input logic issue_maybe_i,  // line op in P2 or I2, which may issue this cycle
    input slot_t issue_slot_i,
    input amu_line_evt_t line_evt_i,
    output slot_t query_slot_o,
    input logic fetch_known_i,  // its ReadUnique reached the home first
    // DIRECTORY UPDATES
    output logic pin_valid_o,  // no eviction of this line
    output slot_t pin_slot_o,
    output logic close_valid_o,
    output logic force_valid_o,  // one waiting op issues first
    output slot_t close_slot_o,
    output logic release_valid_o,  // invalidate, or refetch a chain
    output slot_t release_slot_o,
    input logic [LINES-1:0] chain_i,  // chain left on the line after this cycle
    output amu_fetch_req_t refetch_o,
    input logic refetch_taken_i,
    output logic hold_o,  // no E1 read next cycle
    input logic hold_yield_i,  // fast-path op took E1 in hold
    output snp_count_t busy_o,
    output logic proto_err_o,
    output amu_snp_pending_t pending_o,  // SnpResp to go for the line
    // COHERENT REQUESTER
    output amu_snp_answer_t answer_o,
    input logic srsp_credit_i,
    input logic srsp_flit_free_i,
    output amu_snp_read_t read_o,
    input logic read_gnt_i
);

  `include "amu_assert.svh"

  localparam int unsigned TRACKERS = SNP_CREDITS;
  localparam int unsigned SLOT_IW = $clog2(LINES);
  localparam int unsigned TRACKER_W = $clog2(TRACKERS);

  typedef logic [SLOT_IW-1:0] slot_idx_t;
  typedef logic [TRACKER_W-1:0] tracker_t;
  typedef logic [1:0] age_t;

  typedef enum logic [2:0] {
    SNP_FREE,
    SNP_CLASSIFY,  // looked up last cycle
    SNP_DRAIN,     // closed, waiting for its ops
    SNP_ANSWER,    // answer ready
    SNP_READ,      // SRSP credit taken, waiting for the line read
    SNP_SENT,      // answer on its way to SRSP, an owned line is given up
    SNP_REFETCH    // answered, its chain waits for the fetch port
  } snp_phase_e;

  // TRACKERS
  snp_phase_e [TRACKERS-1:0]               phase_q;
  snp_phase_e [TRACKERS-1:0]               phase_d;
  slot_t      [TRACKERS-1:0]               slot_q;
  line_addr_t [TRACKERS-1:0]               line_q;
  age_t       [TRACKERS-1:0]               age_q;
  age_t       [TRACKERS-1:0]               age_d;
  logic       [TRACKERS-1:0]               hit_q;
  logic       [TRACKERS-1:0]               data_q;  // SnpRespData
  logic       [TRACKERS-1:0]               data_d;
  logic       [TRACKERS-1:0]               owned_q;  // closed line, invalidated by the answer
  logic       [TRACKERS-1:0]               owned_d;
  logic       [TRACKERS-1:0][TRACKERS-1:0] older_q;  // [i][j]: i became ready before j
  logic       [TRACKERS-1:0][TRACKERS-1:0] older_d;

  // RELEASE READ
  logic                                    read_valid_q;
  tracker_t                                read_tracker_q;
  slot_t                                   read_slot_q;
  line_addr_t                              read_line_q;
  logic                                    hold_q;

  function automatic logic in_flight(input slot_t slot, input logic with_e5);
    logic found;
    found = 1'b0;
    for (int k = 0; k < STAGES; k++) begin
      if (stage_valid_i[k] && stage_slot_i[k] == slot && (with_e5 || k < STAGES - 1)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic evt_on(input slot_t slot);
    return line_evt_i.valid && line_evt_i.slot == slot;
  endfunction

  // ALLOCATION
  logic     [TRACKERS-1:0] free_vec;
  logic                    free_any;
  tracker_t                free_idx;

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int t = TRACKERS - 1; t >= 0; t--) begin
      free_vec[t] = phase_q[t] == SNP_FREE;
      if (free_vec[t]) begin
        free_any = 1'b1;
        free_idx = tracker_t'(t);
      end
    end
  end

  // CLASSIFY
  // The lookup is registered first, so this cycle decides from the records
  // as they stand after any issue of the lookup cycle. An op issued now still
  // counts as in flight at the close.
  logic            cls_valid;
  tracker_t        cls_idx;
  slot_t           cls_slot;
  amu_line_state_e cls_state;
  logic            cls_closable;
  logic            cls_held;
  logic            cls_busy;
  logic            cls_force;
  logic            cls_maybe;
  logic            cls_force_early;
  logic            cls_wait;
  logic            cls_fill_done;
  logic            cls_dirty;

  always_comb begin
    cls_valid = 1'b0;
    cls_idx   = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (phase_q[t] == SNP_CLASSIFY) begin
        cls_valid = 1'b1;
        cls_idx   = tracker_t'(t);
      end
    end
  end

  assign cls_slot = slot_q[cls_idx];
  assign cls_state = state_i[slot_idx_t'(cls_slot)];
  assign cls_held = cls_state inside {LINE_UNIQUE_CLEAN, LINE_UNIQUE_DIRTY};
  assign cls_closable = hit_q[cls_idx] && (cls_held || cls_state == LINE_FILLING);
  assign cls_busy = in_flight(cls_slot, 1'b1) || (issue_valid_i && issued_slot_i == cls_slot);
  assign cls_force = cls_closable && cls_held && !cls_busy && nonempty_i[slot_idx_t'(cls_slot)];
  assign cls_fill_done = evt_on(cls_slot) && line_evt_i.fill;
  // The answer decision takes an op that may issue now as issued, so it does
  // not wait for the issue decision. Such a snoop answers from the drain.
  assign cls_maybe = issue_maybe_i && issue_slot_i == cls_slot;
  assign cls_force_early = cls_closable && cls_held && !in_flight(
      cls_slot, 1'b1
  ) && nonempty_i[slot_idx_t'(cls_slot)];
  assign cls_wait = cls_force_early || cls_maybe || in_flight(
      cls_slot, 1'b0
  ) || (cls_state == LINE_FILLING && !cls_fill_done);
  assign cls_dirty = cls_state == LINE_UNIQUE_DIRTY || (evt_on(cls_slot) && line_evt_i.modified);

  assign query_slot_o = cls_slot;
  assign pin_valid_o = cls_valid && hit_q[cls_idx];
  assign pin_slot_o = cls_slot;
  assign close_valid_o = cls_valid && cls_closable;
  assign force_valid_o = cls_valid && cls_force;
  assign close_slot_o = cls_slot;
  assign proto_err_o = cls_valid && hit_q[cls_idx] && cls_state == LINE_FETCHING && fetch_known_i;

  // DRAIN AND READY
  // A closed line is released once no op of it is in E1 to E4, its forced op
  // has issued and its fill is written. An op in E5 writes in this cycle, so
  // a read from the next cycle sees it.
  logic [TRACKERS-1:0] become;  // answer ready from this cycle
  logic [TRACKERS-1:0] become_data;
  logic [TRACKERS-1:0] become_owned;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      slot_t           slot;
      amu_line_state_e state;
      slot = slot_q[t];
      state = state_i[slot_idx_t'(slot)];
      become[t] = 1'b0;
      become_data[t] = 1'b0;
      become_owned[t] = 1'b0;
      if (phase_q[t] == SNP_CLASSIFY) begin
        if (!hit_q[t]) begin
          become[t] = 1'b1;
        end else if (cls_closable) begin
          become[t] = !cls_wait;
          become_data[t] = cls_dirty;
          become_owned[t] = 1'b1;
        end else begin
          become[t] = 1'b1;
          become_data[t] = state == LINE_EVICTING && evict_dirty_i[slot_idx_t'(slot)];
        end
      end else if (phase_q[t] == SNP_DRAIN) begin
        become[t] = !in_flight(slot, 1'b0) && !forced_i[slot_idx_t'(slot)] &&
            !(state == LINE_FILLING && !(evt_on(slot) && line_evt_i.fill));
        become_data[t] = state == LINE_UNIQUE_DIRTY || (evt_on(slot) && line_evt_i.modified);
        become_owned[t] = 1'b1;
      end
    end
  end

  // ANSWER SELECTION
  // The oldest ready answer that can go now is taken. SnpResp needs an SRSP
  // credit and the flit register, SnpRespData a credit and the read port.
  // A SnpResp that gives up its line waits while a line read is granted,
  // because both would be given up in the next cycle.
  // A SnpRespData also waits while an older SnpResp is ready, so its read
  // grant and flight cannot hold that SnpResp back. The term reads the
  // ready state and the order, never this cycle's grant.
  logic     [TRACKERS-1:0] ready;
  logic     [TRACKERS-1:0] ready_data;
  logic     [TRACKERS-1:0] ready_owned;
  logic     [TRACKERS-1:0] resp_ahead;  // an older SnpResp is ready
  logic     [TRACKERS-1:0] eligible;
  logic     [TRACKERS-1:0] pick;
  logic                    read_free;
  logic                    read_done;
  logic                    pick_any;
  tracker_t                pick_idx;
  logic                    load_read;
  logic                    answer_owned;  // a SnpResp that gives up its line

  assign read_done = read_valid_q && read_gnt_i;
  assign read_free = !read_valid_q || read_gnt_i;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      ready[t] = phase_q[t] == SNP_ANSWER || become[t];
      ready_data[t] = (phase_q[t] == SNP_ANSWER) ? data_q[t] : become_data[t];
      ready_owned[t] = (phase_q[t] == SNP_ANSWER) ? owned_q[t] : become_owned[t];
    end
    for (int t = 0; t < TRACKERS; t++) begin
      resp_ahead[t] = 1'b0;
      for (int u = 0; u < TRACKERS; u++) begin
        if (u != t && ready[u] && !ready_data[u]) begin
          if (phase_q[u] == SNP_ANSWER && phase_q[t] == SNP_ANSWER) begin
            resp_ahead[t] |= older_q[u][t];
          end else if (phase_q[u] == SNP_ANSWER) begin
            resp_ahead[t] = 1'b1;
          end else if (phase_q[t] != SNP_ANSWER) begin
            resp_ahead[t] |= u < t;
          end
        end
      end
      eligible[t] = ready[t] && srsp_credit_i && (ready_data[t] ? read_free && !resp_ahead[t]
          : srsp_flit_free_i && !(ready_owned[t] && read_done));
    end
    for (int t = 0; t < TRACKERS; t++) begin
      logic passed;
      passed = 1'b0;
      for (int u = 0; u < TRACKERS; u++) begin
        if (u != t && eligible[u]) begin
          if (phase_q[u] == SNP_ANSWER && phase_q[t] == SNP_ANSWER) begin
            passed |= older_q[u][t];
          end else if (phase_q[u] == SNP_ANSWER) begin
            passed = 1'b1;
          end else if (phase_q[t] != SNP_ANSWER) begin
            passed |= u < t;
          end
        end
      end
      pick[t] = eligible[t] && !passed;
    end
    pick_any = |pick;
    pick_idx = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (pick[t]) begin
        pick_idx = tracker_t'(t);
      end
    end
  end

  assign load_read = pick_any && ready_data[pick_idx];
  assign answer_owned = pick_any && !ready_data[pick_idx] && ready_owned[pick_idx];

  assign answer_o.valid = pick_any;
  assign answer_o.data = ready_data[pick_idx];
  assign answer_o.line_addr = line_q[pick_idx];

  // RELEASE
  // A line is given up in the cycle after its answer is taken, or after its
  // read for SnpRespData, so a ReadUnique of the line reaches REQ after the
  // answer. The release is decoded from the phase registers alone, which
  // keeps the answer selection off the line record writes.
  logic     sent_any;
  tracker_t sent_idx;

  always_comb begin
    sent_any = 1'b0;
    sent_idx = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (phase_q[t] == SNP_SENT) begin
        sent_any = 1'b1;
        sent_idx = tracker_t'(t);
      end
    end
  end

  assign release_valid_o = sent_any && owned_q[sent_idx];
  assign release_slot_o  = slot_q[sent_idx];

  // REFETCH
  logic     refetch_any;
  tracker_t refetch_idx;

  always_comb begin
    refetch_any = 1'b0;
    refetch_idx = '0;
    for (int t = TRACKERS - 1; t >= 0; t--) begin
      if (phase_q[t] == SNP_REFETCH) begin
        refetch_any = 1'b1;
        refetch_idx = tracker_t'(t);
      end
    end
  end

  assign refetch_o.valid = refetch_any;
  assign refetch_o.slot = slot_q[refetch_idx];
  assign refetch_o.line_addr = line_q[refetch_idx];

  // PHASES
  // Each tracker reads the chain bit of its own slot, so the release does not
  // select it late in the cycle.
  logic [TRACKERS-1:0] tracker_chain;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      tracker_chain[t] = chain_i[slot_idx_t'(slot_q[t])];
    end
  end

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      phase_d[t] = phase_q[t];
      data_d[t]  = data_q[t];
      owned_d[t] = owned_q[t];
      age_d[t]   = (age_q[t] == 2'd3) ? age_q[t] : age_q[t] + 2'd1;
      older_d[t] = older_q[t];

      if (phase_q[t] == SNP_CLASSIFY) begin
        phase_d[t] = cls_closable ? SNP_DRAIN : SNP_ANSWER;
      end
      if (become[t]) begin
        phase_d[t] = SNP_ANSWER;
        data_d[t]  = become_data[t];
        owned_d[t] = become_owned[t];
        age_d[t]   = '0;
      end
      if (pick[t]) begin
        if (ready_data[t]) begin
          phase_d[t] = SNP_READ;
        end else if (ready_owned[t]) begin
          phase_d[t] = SNP_SENT;
        end else begin
          phase_d[t] = SNP_FREE;
        end
      end
      if (read_done && read_tracker_q == tracker_t'(t)) begin
        phase_d[t] = SNP_SENT;
      end
      if (phase_q[t] == SNP_SENT) begin
        phase_d[t] = (owned_q[t] && tracker_chain[t]) ? SNP_REFETCH : SNP_FREE;
      end
      if (refetch_taken_i && refetch_idx == tracker_t'(t)) begin
        phase_d[t] = SNP_FREE;
      end
      if (lookup_valid_i && free_idx == tracker_t'(t)) begin
        phase_d[t] = SNP_CLASSIFY;
      end
    end

    // An answer that becomes ready now is younger than every waiting one.
    for (int i = 0; i < TRACKERS; i++) begin
      for (int j = 0; j < TRACKERS; j++) begin
        if (i != j && (become[i] || become[j])) begin
          if (phase_q[i] == SNP_ANSWER) begin
            older_d[i][j] = 1'b1;
          end else if (phase_q[j] == SNP_ANSWER) begin
            older_d[i][j] = 1'b0;
          end else begin
            older_d[i][j] = i < j;
          end
        end
      end
    end
  end

  // ISSUE HOLD
  // Once the read that will be presented next cycle has waited 2 cycles,
  // issue holds, so E1 needs no read in the cycle after. A fast-path op may
  // still take E1 in the hold, up to HIT_YIELDS cycles in a row, and its read
  // refuses the release read once more, so the hold stays until a hold cycle
  // passes with no issue.
  logic read_stays;
  logic next_read;
  age_t next_age;
  logic hold_d;

  assign read_stays = read_valid_q && !read_gnt_i;
  assign next_read = read_stays || load_read;
  assign next_age = read_stays ? age_q[read_tracker_q]
      : (phase_q[pick_idx] == SNP_ANSWER) ? age_q[pick_idx] : '0;
  assign hold_d = next_read && next_age >= 2'd2 && !(hold_q && !hold_yield_i && read_stays);

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < TRACKERS; t++) begin
        phase_q[t] <= SNP_FREE;
        age_q[t]   <= '0;
        older_q[t] <= '0;
      end
      data_q         <= '0;
      owned_q        <= '0;
      hit_q          <= '0;
      read_valid_q   <= 1'b0;
      read_tracker_q <= '0;
      hold_q         <= 1'b0;
    end else begin
      for (int t = 0; t < TRACKERS; t++) begin
        phase_q[t] <= phase_d[t];
        age_q[t]   <= age_d[t];
        older_q[t] <= older_d[t];
      end
      data_q  <= data_d;
      owned_q <= owned_d;
      if (lookup_valid_i) begin
        hit_q[free_idx] <= lookup_hit_i;
      end
      if (read_free) begin
        read_valid_q <= load_read;
      end
      if (load_read) begin
        read_tracker_q <= pick_idx;
      end
      hold_q <= hold_d;
    end
  end

  // Slot and line are read only while the tracker is busy.
  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      slot_q[free_idx] <= lookup_slot_i;
      line_q[free_idx] <= lookup_line_i;
    end
    if (load_read) begin
      read_slot_q <= slot_q[pick_idx];
      read_line_q <= line_q[pick_idx];
    end
  end

  assign read_o.valid = read_valid_q;
  assign read_o.slot = read_slot_q;
  assign read_o.line_addr = read_line_q;
  assign hold_o = hold_q;

  // A ReadUnique of a line must not reach REQ in the cycle its SnpResp
  // reaches SRSP. Lines not given up by the answer can be fetched at any
  // time, so their ReadUnique waits while the answer is pending.
  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      pending_o[t].valid = phase_q[t] == SNP_CLASSIFY || (phase_q[t] == SNP_ANSWER && !owned_q[t]);
      pending_o[t].line_addr = line_q[t];
    end
  end

  always_comb begin
    busy_o = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      busy_o += snp_count_t'(phase_q[t] != SNP_FREE);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Hits can take the hold HIT_YIELDS times in a row, twice, around one turn
  // of the op in P2.
  localparam int unsigned READ_WAIT_MAX = 5 + 2 * HIT_YIELDS;

  logic [         4:0] read_wait_q;  // cycles the read was refused the port
  logic [TRACKERS-1:0] classify_vec;
  logic [TRACKERS-1:0] read_vec;
  logic [TRACKERS-1:0] sent_vec;
  logic [TRACKERS-1:0] drain_line_ok;
  logic                data_over_resp;  // SnpRespData picked past an older SnpResp

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      classify_vec[t] = phase_q[t] == SNP_CLASSIFY;
      read_vec[t] = phase_q[t] == SNP_READ;
      sent_vec[t] = phase_q[t] == SNP_SENT;
      drain_line_ok[t] = phase_q[t] != SNP_DRAIN || state_i[slot_idx_t'(slot_q[t])]
          inside {LINE_FILLING, LINE_UNIQUE_CLEAN, LINE_UNIQUE_DIRTY};
    end
  end

  // Ages are taken from the order update, not from the pick.
  always_comb begin
    data_over_resp = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      for (int u = 0; u < TRACKERS; u++) begin
        if (u != t && pick[t] && ready_data[t] && ready[u] && !ready_data[u] && older_d[u][t]) begin
          data_over_resp = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= '0;
    end else if (read_free) begin
      read_wait_q <= '0;
    end else if (read_wait_q != '1) begin
      read_wait_q <= read_wait_q + 5'd1;
    end
  end
`endif

  `AMU_ASSERT(SnoopTrackerFree, lookup_valid_i |-> free_any)
  `AMU_ASSERT(SnoopOneClassify, $onehot0(classify_vec))
  `AMU_ASSERT(SnoopOneRead, $onehot0(read_vec))
  `AMU_ASSERT(SnoopReadTracker, read_valid_q == (|read_vec))
  `AMU_ASSERT(SnoopReadMatches, read_valid_q |-> phase_q[read_tracker_q] == SNP_READ)
  `AMU_ASSERT(SnoopPickOneHot, $onehot0(pick))
  `AMU_ASSERT(SnoopOneSent, $onehot0(sent_vec))
  `AMU_ASSERT(SnoopSentAfterAnswer, sent_any |-> $past(read_done || answer_owned))
  `AMU_ASSERT(SnoopDrainHeld, &drain_line_ok)
  `AMU_ASSERT(SnoopReadIdle, read_valid_q |-> !in_flight(read_slot_q, 1'b1))
  `AMU_ASSERT(SnoopReleaseIdle, release_valid_o |-> !in_flight(release_slot_o, 1'b0))
  `AMU_ASSERT(SnoopReadWait, read_valid_q |-> 32'(read_wait_q) <= READ_WAIT_MAX)
  `AMU_ASSERT(SnoopDataBehindResp, !data_over_resp)
  `AMU_ASSERT(SnoopHeldReadGranted, hold_q && !hold_yield_i && read_stays |=> read_done)
  `AMU_ASSERT(SnoopRefetchChain, refetch_o.valid |-> nonempty_i[slot_idx_t'(refetch_o.slot)])
  `AMU_ASSERT_KNOWN(SnoopAnswerKnown, answer_o.valid)
  `AMU_ASSERT_KNOWN(SnoopReadKnown, read_o.valid)
  `AMU_ASSERT_KNOWN(SnoopHoldKnown, hold_o)

  `AMU_ASSERT(IssueWasExpected, issue_valid_i |-> issue_maybe_i)
  `AMU_ASSERT(ForceOnlyWhenExpected, cls_valid && cls_force |-> cls_force_early)
  `AMU_COVER(SnoopForced, force_valid_o)
  `AMU_COVER(
      SnoopDrainsForDroppedIssue,
      cls_valid && cls_closable && cls_maybe && !cls_force_early && !(issue_valid_i && issued_slot_i == cls_slot))
  `AMU_COVER(SnoopForcesYieldedOp, cls_valid && cls_force && cls_maybe)
  `AMU_COVER(SnoopFillingClosed, close_valid_o && cls_state == LINE_FILLING)
  `AMU_COVER(SnoopReleaseRefetch, release_valid_o && chain_i[slot_idx_t'(release_slot_o)])
  `AMU_COVER(SnoopHold, hold_o)
  `AMU_COVER(SnoopHoldAgain, hold_q && hold_d)
  `AMU_COVER(SnoopTwoReadsQueued,
             read_valid_q && ready[0] && ready_data[0] && phase_q[0] == SNP_ANSWER)

endmodule
