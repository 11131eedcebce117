// Line directory with the tag CAM, request intake, line states, slot allocation and eviction.
module amu_line_dir
  import amu_pkg::*;
#(
    // The package defaults are named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES = amu_pkg::LINES,
    parameter int unsigned EVICT_LOW_WATER = amu_pkg::EVICT_LOW_WATER,
    /* verilator lint_on VARHIDDEN */
    parameter bit FP_EN = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // REQUEST INTAKE
    input  logic                         dec_valid_i,
    input  amu_dec_req_t                 dec_req_i,
    output logic                         dec_ready_o,
    // ENTRY ALLOCATION
    input  logic                         entry_avail_i,      // one entry free
    input  logic                         entry_avail2_i,     // two entries free
    input  entry_t                       alloc_entry_i,
    output logic                         alloc_o,
    output amu_issue_t                   alloc_issue_o,
    output logic                         link_o,
    output entry_t                       link_prev_o,
    // HEAD READ
    output entry_t                       head_entry_o,
    input  amu_issue_t                   head_issue_i,
    input  entry_t                       head_next_i,
    // EXECUTE
    output amu_issue_t                   issue_o,
    input  amu_line_evt_t                line_evt_i,
    // COHERENT REQUESTER
    output amu_fetch_req_t               fetch_o,
    input  amu_grant_evt_t               grant_i,
    output amu_fail_line_t               fail_line_o,
    output amu_evict_req_t               evict_o,
    input  logic                         evict_ready_i,
    input  amu_wb_ack_evt_t              wb_ack_i,
    // WAIT MONITOR AND DRAIN
    // Keyed lines are never evicted, and the drain evicts every idle line.
    input  logic             [LINES-1:0] keyed_i,
    output amu_slot_evt_t                release_o,
    input  logic                         drain_i,
    // SNOOPS
    input  amu_snp_lookup_t              snp_lookup_i,       // CAM lookup this cycle
    input  logic                         snp_same_line_i,    // lookup line is the head request's
    output snp_count_t                   snp_busy_o,
    output slot_t                        snp_query_slot_o,
    input  logic                         snp_fetch_known_i,
    output logic                         snp_proto_err_o,
    output amu_snp_pending_t             snp_pending_o,
    output amu_snp_answer_t              snp_answer_o,
    input  logic                         srsp_credit_i,
    input  logic                         srsp_flit_free_i,
    output amu_snp_read_t                snp_read_o,
    input  logic                         snp_read_gnt_i,
    // STATUS
    output logic                         busy_o,
    output logic                         held_o
);

  `include "amu_assert.svh"

  localparam int unsigned SLOT_IW = $clog2(LINES);
  localparam int unsigned COUNT_W = $clog2(LINES + 1);
  localparam int unsigned STAGES = 5;  // E1 to E5

  typedef logic [SLOT_IW-1:0] slot_idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  // PARAMETER CHECKS
  if (LINES < 8 || LINES > amu_pkg::LINES || (LINES & (LINES - 1)) != 0) begin : g_lines_check
    $error("amu_line_dir LINES must be a power of two from 8 to %0d", amu_pkg::LINES);
  end
  if (EVICT_LOW_WATER < 2 || EVICT_LOW_WATER > LINES / 2) begin : g_water_check
    $error("amu_line_dir EVICT_LOW_WATER must be from 2 to LINES/2");
  end

  function automatic logic [LINES-1:0] slot_bit(input logic valid, input slot_idx_t idx);
    return valid ? (LINES)'(1) << idx : '0;
  endfunction

  function automatic logic is_held(input amu_line_state_e state);
    return (state == LINE_UNIQUE_CLEAN) || (state == LINE_UNIQUE_DIRTY);
  endfunction

  // LINE RECORDS
  amu_line_state_e state_q[LINES];
  amu_line_state_e state_d[LINES];
  logic [LINES-1:0] use_q;
  logic [LINES-1:0] use_d;
  logic [LINES-1:0] closed_q;  // a snoop closed the line
  logic [LINES-1:0] closed_d;
  logic [LINES-1:0] forced_q;  // one waiting op of a closed line may issue
  logic [LINES-1:0] forced_d;
  logic [LINES-1:0] evict_dirty_q;  // Evicting with a WriteBack
  logic [LINES-1:0] evict_dirty_d;
  logic [LINES-1:0] failed_q;  // Grant with error, entries answered ST_ERR_FETCH
  logic [LINES-1:0] failed_d;
  logic [LINES-1:0] fill_sent_q;  // head op of the fill has issued
  logic [LINES-1:0] fill_sent_d;

  // Slot allocation and eviction bookkeeping
  logic alloc_avail_q;
  logic alloc_avail_d;
  slot_idx_t alloc_slot_q;
  slot_idx_t alloc_slot_d;
  count_t spare_q;  // Invalid plus Evicting slots
  count_t spare_d;
  count_t held_count_q;  // UniqueClean plus UniqueDirty slots
  count_t held_count_d;
  logic release_q;  // the release of the cycle before, for the counts
  slot_idx_t release_slot_q;
  logic refetch_valid_q;
  logic refetch_valid_d;
  slot_idx_t refetch_slot_q;
  slot_idx_t refetch_slot_d;

  logic [LINES-1:0] held;
  logic [LINES-1:0] dirty;

  // Chains and issue
  logic [LINES-1:0] nonempty_q;
  logic [LINES-1:0] nonempty_d;
  logic [LINES-1:0] pop_oh;
  logic line_issue;
  slot_t line_issue_slot;
  logic line_issue_maybe;  // a line op in P2 or I2 may issue
  slot_t line_issued_slot;
  logic [STAGES-1:0] stage_valid;
  slot_t stage_slot[STAGES];
  logic hold;  // no E1 read next cycle, for a snoop read
  logic hold_yield;

  logic busy_q;

  // SNOOP TRACKERS
  logic snp_pin_valid;
  slot_t snp_pin_slot;
  logic snp_close;
  logic snp_force;
  slot_t snp_close_slot;
  logic snp_release;
  slot_t snp_release_slot;
  amu_fetch_req_t snp_refetch;
  logic snp_refetch_taken;
  logic [LINES-1:0] close_oh;
  logic [LINES-1:0] force_oh;
  logic [LINES-1:0] release_oh;
  logic [LINES-1:0] classify_oh;
  logic snoop_first;  // the classify loads the first bit of its line

  // I1 CAM SEARCH
  // The snoop lookup has its own search port. A line op in I1 to the snooped
  // line waits out the lookup cycle, so that I2's re-read sees the close.
  logic [LINES-1:0] line_valid;
  logic [LINES-1:0] cam_hit;
  slot_idx_t cam_slot;
  logic [LINES-1:0] snp_hit;
  slot_idx_t snp_slot;
  logic snp_wait;
  logic i1_same_as_i2;
  logic i1_hit;
  slot_idx_t i1_slot;
  amu_issue_t i1_issue;
  logic i1_take;

  // I2 registers
  logic i2_valid_q;
  logic i2_line_op_q;
  logic i2_hit_q;
  slot_idx_t i2_slot_q;
  logic [LINES-1:0] i2_oh_q;  // i2_slot_q as one bit on a hit
  line_addr_t i2_line_q;
  amu_issue_t i2_issue_q;

  // I2 decisions
  logic i2_side;
  logic i2_match;
  logic i2_fast_ok;
  logic i2_fast;
  logic i2_append;
  logic i2_err_append;
  logic i2_miss;
  logic i2_alloc;
  logic i2_stall;
  logic i2_go;
  slot_idx_t i2_res_slot;
  logic [LINES-1:0] i2_res_oh;
  logic [LINES-1:0] i1_oh;
  logic [LINES-1:0] i2_pin;
  logic [LINES-1:0] alloc_oh;

  // A failed line no longer matches, so new requests fetch it again.
  always_comb begin
    for (int s = 0; s < LINES; s++) begin
      line_valid[s] = (state_q[s] != LINE_INVALID) && !failed_q[s];
    end
  end

  amu_tag_cam #(
      .LINES(LINES)
  ) u_tag_cam (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .key_i       (dec_req_i.line_addr),
      .valid_i     (line_valid),
      .hit_o       (cam_hit),
      .snp_key_i   (snp_lookup_i.line_addr),
      .snp_hit_o   (snp_hit),
      .write_oh_i  (alloc_oh),
      .write_line_i(i2_line_q)
  );

  assign cam_slot = slot_idx_t'(onehot_to_slot(amu_pkg::LINES'(cam_hit)));
  assign snp_slot = slot_idx_t'(onehot_to_slot(amu_pkg::LINES'(snp_hit)));

  // Two back-to-back misses to one line must share the slot that I2 is taking now.
  assign i1_same_as_i2 = i2_valid_q && !i2_side && (i2_line_q == dec_req_i.line_addr);
  assign i1_hit = i1_same_as_i2 || (|cam_hit);
  assign i1_slot = i1_same_as_i2 ? i2_res_slot : cam_slot;
  assign i1_oh = i1_same_as_i2 ? i2_res_oh : cam_hit;

  always_comb begin
    i1_issue = '0;
    i1_issue.valid = 1'b1;
    i1_issue.word = dec_req_i.word;
    i1_issue.lanes = dec_req_i.lanes;
    i1_issue.opcode = dec_req_i.flit.opcode;
    i1_issue.size = dec_req_i.flit.size;
    i1_issue.status = dec_req_i.status;
    i1_issue.payload = '{
        src: dec_req_i.flit.src,
        txn: dec_req_i.flit.txn,
        operand: dec_req_i.flit.data,
        compare: dec_req_i.flit.compare
    };
  end

  // An I2 request keeps its entry reserved, so intake needs a second free one.
  // The same-line compare was made from registers a cycle ahead (amu_ports),
  // to keep a 42-bit compare off the intake handshake.
  assign snp_wait = snp_lookup_i.valid && snp_same_line_i && dec_req_i.line_op;
  assign dec_ready_o = !snp_wait && (!i2_valid_q || !i2_stall)
      && (i2_valid_q ? entry_avail2_i : entry_avail_i);
  assign i1_take = dec_valid_i && dec_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i2_valid_q   <= 1'b0;
      i2_line_op_q <= 1'b0;
      i2_hit_q     <= 1'b0;
      i2_slot_q    <= '0;
      i2_oh_q      <= '0;
      i2_line_q    <= '0;
      i2_issue_q   <= '0;
    end else if (i1_take) begin
      i2_valid_q   <= 1'b1;
      i2_line_op_q <= dec_req_i.line_op;
      i2_hit_q     <= i1_hit;
      i2_slot_q    <= i1_slot;
      i2_oh_q      <= i1_oh;
      i2_line_q    <= dec_req_i.line_addr;
      i2_issue_q   <= i1_issue;
    end else if (i2_go) begin
      i2_valid_q <= 1'b0;
    end
  end

  // I2 RE-READ AND DECISION
  // The record is read again because a grant, WbAck or eviction may have
  // changed it since the search. The read selects by the one-hot slot, which
  // keeps the decode of the slot number off the fast-path decision.
  // A hit whose line took its Grant with error after the search joins the
  // failed chain. The request was on the port before that Grant, so it fails.
  assign i2_side = !i2_line_op_q;
  assign i2_match = i2_hit_q && (|(i2_oh_q & (line_valid | failed_q)));

  assign i2_fast_ok = i2_side || (i2_match && (|(i2_oh_q & held & ~closed_q)));

  assign i2_append = i2_valid_q && !i2_side && i2_match && !i2_fast;
  assign i2_err_append = i2_valid_q && i2_side && !i2_fast;
  assign i2_miss = i2_valid_q && !i2_side && !i2_match;

  // A pending refetch owns the fetch port this cycle, so a miss waits.
  assign i2_alloc = i2_miss && alloc_avail_q && !refetch_valid_q && !snp_refetch.valid;
  assign i2_stall = i2_miss && !i2_alloc;
  assign i2_go = i2_valid_q && !i2_stall;
  assign i2_res_slot = i2_match ? i2_slot_q : alloc_slot_q;
  assign i2_res_oh = i2_match ? i2_oh_q : slot_bit(1'b1, alloc_slot_q);
  assign i2_pin = (i2_valid_q && !i2_side) ? i2_oh_q : '0;

  assign alloc_o = i2_go;
  always_comb begin
    alloc_issue_o       = i2_issue_q;
    alloc_issue_o.entry = alloc_entry_i;
  end


  // Events of this cycle
  logic [LINES-1:0] append_oh;
  logic [LINES-1:0] touch_oh;
  logic [LINES-1:0] grant_oh;
  logic [LINES-1:0] evt_oh;
  logic [LINES-1:0] wb_oh;
  logic [LINES-1:0] evict_oh;
  logic [LINES-1:0] cleanup_oh;
  logic             wb_refetch;
  logic             cleanup;

  // CHAINS AND ISSUE
  logic [LINES-1:0] open_q;
  logic [LINES-1:0] fill_pending_q;

  amu_line_chain #(
      .LINES (LINES),
      .FP_EN (FP_EN),
      .STAGES(STAGES)
  ) u_line_chain (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .i2_valid_i        (i2_valid_q),
      .i2_side_i         (i2_side),
      .i2_slot_i         (slot_t'(i2_slot_q)),
      .i2_oh_i           (i2_oh_q),
      .i2_issue_i        (i2_issue_q),
      .i2_fast_ok_i      (i2_fast_ok),
      .i2_fast_o         (i2_fast),
      .add_oh_i          (alloc_oh | append_oh),
      .err_add_i         (i2_err_append),
      .alloc_entry_i     (alloc_entry_i),
      .link_o            (link_o),
      .link_prev_o       (link_prev_o),
      .nonempty_q_o      (nonempty_q),
      .nonempty_d_o      (nonempty_d),
      .hold_i            (hold),
      .hold_yield_o      (hold_yield),
      .open_q_i          (open_q),
      .closed_q_i        (closed_q),
      .forced_q_i        (forced_q),
      .fill_pending_q_i  (fill_pending_q),
      .failed_q_i        (failed_q),
      .fill_grant_i      (grant_i.valid && !grant_i.error),
      .fill_grant_slot_i (grant_i.slot),
      .fill_grant_idx_i  (grant_i.fill_idx),
      .granted_i         (grant_i.error ? '0 : grant_oh),
      .snooped_i         (snoop_first ? classify_oh : '0),
      .pop_oh_o          (pop_oh),
      .head_entry_o      (head_entry_o),
      .head_issue_i      (head_issue_i),
      .head_next_i       (head_next_i),
      .issue_o           (issue_o),
      .line_issue_o      (line_issue),
      .line_issue_slot_o (line_issue_slot),
      .line_issue_maybe_o(line_issue_maybe),
      .issue_slot_o      (line_issued_slot),
      .stage_valid_o     (stage_valid),
      .stage_slot_o      (stage_slot)
  );

  // SNOOPS
  // The chain bit is read only for the line a snoop gives up. That line is
  // closed, so none of its ops issues and the fast path never takes a request
  // for it. Its chain after this cycle is therefore the chain now or the
  // request in I2, both from flops, which keeps the fast-path decision out of
  // the tracker phases.
  logic [LINES-1:0] snp_chain;

  assign snp_chain = nonempty_q | i2_pin;

  amu_snoop #(
      .LINES (LINES),
      .STAGES(STAGES)
  ) u_snoop (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_valid_i  (snp_lookup_i.valid),
      .lookup_hit_i    (|snp_hit),
      .lookup_slot_i   (slot_t'(snp_slot)),
      .lookup_line_i   (snp_lookup_i.line_addr),
      .state_i         (state_q),
      .nonempty_i      (nonempty_q),
      .forced_i        (forced_q),
      .evict_dirty_i   (evict_dirty_q),
      .stage_valid_i   (stage_valid),
      .stage_slot_i    (stage_slot),
      .issue_valid_i   (line_issue),
      .issued_slot_i   (line_issued_slot),
      .issue_maybe_i   (line_issue_maybe),
      .issue_slot_i    (line_issue_slot),
      .line_evt_i      (line_evt_i),
      .query_slot_o    (snp_query_slot_o),
      .fetch_known_i   (snp_fetch_known_i),
      .pin_valid_o     (snp_pin_valid),
      .pin_slot_o      (snp_pin_slot),
      .close_valid_o   (snp_close),
      .force_valid_o   (snp_force),
      .close_slot_o    (snp_close_slot),
      .release_valid_o (snp_release),
      .release_slot_o  (snp_release_slot),
      .chain_i         (snp_chain),
      .refetch_o       (snp_refetch),
      .refetch_taken_i (snp_refetch_taken),
      .hold_o          (hold),
      .hold_yield_i    (hold_yield),
      .busy_o          (snp_busy_o),
      .proto_err_o     (snp_proto_err_o),
      .pending_o       (snp_pending_o),
      .answer_o        (snp_answer_o),
      .srsp_credit_i   (srsp_credit_i),
      .srsp_flit_free_i(srsp_flit_free_i),
      .read_o          (snp_read_o),
      .read_gnt_i      (snp_read_gnt_i)
  );

  // The pin, close and force share the classify slot and one decoder.
  assign classify_oh = slot_bit(1'b1, slot_idx_t'(snp_pin_slot));

  // A classify that will set the forced op gives its line the first bit at
  // once, from registers only. A line with an op in flight or one that may
  // issue now is left to its record, so it wastes no pick.
  always_comb begin
    snoop_first = snp_pin_valid && !(line_issue_maybe && line_issue_slot == snp_pin_slot);
    for (int k = 0; k < STAGES; k++) begin
      if (stage_valid[k] && stage_slot[k] == snp_pin_slot) begin
        snoop_first = 1'b0;
      end
    end
  end
  assign close_oh = snp_close ? classify_oh : '0;
  assign force_oh = snp_force ? classify_oh : '0;
  assign release_oh = slot_bit(snp_release, slot_idx_t'(snp_release_slot));

  assign release_o.valid = snp_release;
  assign release_o.slot = snp_release_slot;

  // EVICTOR
  // A line is not evicted under a request in I2, a chain or a close. The
  // evictor checks its candidates against the ops in flight itself.
  logic [LINES-1:0] evict_ok;
  logic [LINES-1:0] use_clear;
  amu_evict_req_t evict_take;  // the line is Evicting from this cycle
  amu_evict_req_t evict_q;

  always_comb begin
    for (int s = 0; s < LINES; s++) begin
      held[s]  = is_held(state_q[s]);
      dirty[s] = state_q[s] == LINE_UNIQUE_DIRTY;
    end
    evict_ok = held & ~nonempty_q & ~closed_q & ~i2_pin & ~keyed_i;
  end

  amu_evictor #(
      .LINES(LINES)
  ) u_evictor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (drain_i || (spare_q < count_t'(EVICT_LOW_WATER))),
      .evict_ok_i   (evict_ok),
      .stage_valid_i(stage_valid),
      .stage_slot_i (stage_slot),
      .use_i        (use_q),
      .dirty_i      (dirty),
      .tag_wr_i     (i2_alloc),
      .tag_wr_slot_i(slot_t'(alloc_slot_q)),
      .tag_wr_line_i(i2_line_q),
      .i1_valid_i   (dec_valid_i),
      .i1_line_i    (dec_req_i.line_addr),
      .snp_valid_i  (snp_lookup_i.valid),
      .snp_line_i   (snp_lookup_i.line_addr),
      .evict_ready_i(evict_ready_i),
      .pin_valid_i  (snp_pin_valid),
      .pin_slot_i   (snp_pin_slot),
      .use_clear_o  (use_clear),
      .evict_o      (evict_take)
  );

  // EVICTION REQUEST
  // The request reaches the coherent requester a cycle after its line turns
  // Evicting, which keeps the snoop pin and the candidate check off the
  // writeback queue. The evictor was told ready only if a writeback id
  // stays free for it in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_q <= '0;
    end else begin
      evict_q <= evict_take;
    end
  end

  assign evict_o = evict_q;

  // EVENTS OF THIS CYCLE
  assign alloc_oh = slot_bit(i2_alloc, alloc_slot_q);
  assign append_oh = i2_append ? i2_oh_q : '0;
  assign touch_oh = alloc_oh | append_oh | ((i2_fast && !i2_side) ? i2_oh_q : '0);
  assign grant_oh = slot_bit(grant_i.valid, slot_idx_t'(grant_i.slot));

  // Requests still queued at the port for a failed line fail with it.
  assign fail_line_o.valid = grant_i.valid && grant_i.error;
  assign fail_line_o.line_addr = grant_i.line_addr;
  assign evt_oh = slot_bit(line_evt_i.valid, slot_idx_t'(line_evt_i.slot));
  assign wb_oh = slot_bit(wb_ack_i.valid, slot_idx_t'(wb_ack_i.slot));
  assign evict_oh = slot_bit(evict_take.valid, slot_idx_t'(evict_take.slot));

  // FAILED LINE RELEASE
  // The last ERR_FETCH op of a failed line leaves E5 with nothing behind it.
  logic last_in_flight;

  always_comb begin
    last_in_flight = stage_valid[STAGES-1];
    for (int k = 0; k < STAGES - 1; k++) begin
      if (stage_valid[k] && stage_slot[k] == stage_slot[STAGES-1]) begin
        last_in_flight = 1'b0;
      end
    end
  end

  assign cleanup_oh = slot_bit(
      last_in_flight, slot_idx_t'(stage_slot[STAGES-1])
  ) & failed_q & ~nonempty_q;
  assign cleanup = |cleanup_oh;

  // An Evicting line is never popped, so only an append can fill its chain now.
  assign wb_refetch = wb_ack_i.valid && (nonempty_q[slot_idx_t'(wb_ack_i.slot)]
      || (i2_append && (i2_slot_q == slot_idx_t'(wb_ack_i.slot))));

  // LINE STATE
  always_comb begin
    for (int s = 0; s < LINES; s++) begin
      state_d[s] = state_q[s];
      failed_d[s] = failed_q[s];
      fill_sent_d[s] = fill_sent_q[s];
      closed_d[s] = closed_q[s] || close_oh[s];
      forced_d[s] = forced_q[s] || force_oh[s];
      evict_dirty_d[s] = evict_dirty_q[s];
      use_d[s] = (use_q[s] && !use_clear[s]) || touch_oh[s];

      if (alloc_oh[s]) begin
        state_d[s] = LINE_FETCHING;
        failed_d[s] = 1'b0;
        fill_sent_d[s] = 1'b0;
        closed_d[s] = 1'b0;
        forced_d[s] = 1'b0;
      end

      if (grant_oh[s]) begin
        if (grant_i.error) begin
          failed_d[s] = 1'b1;
        end else begin
          state_d[s] = LINE_FILLING;
          fill_sent_d[s] = 1'b0;
        end
      end

      if (pop_oh[s] && fill_pending_q[s]) begin
        fill_sent_d[s] = 1'b1;
      end
      if (pop_oh[s]) begin
        forced_d[s] = 1'b0;
      end

      if (evt_oh[s]) begin
        if (line_evt_i.fill) begin
          state_d[s] = line_evt_i.modified ? LINE_UNIQUE_DIRTY : LINE_UNIQUE_CLEAN;
          fill_sent_d[s] = 1'b0;
        end else if (line_evt_i.modified) begin
          state_d[s] = LINE_UNIQUE_DIRTY;
        end
      end

      if (evict_oh[s]) begin
        state_d[s] = LINE_EVICTING;
        evict_dirty_d[s] = dirty[s];
      end

      // Requests that chained on the line while it was written back fetch it again.
      if (wb_oh[s]) begin
        state_d[s] = nonempty_d[s] ? LINE_FETCHING : LINE_INVALID;
      end

      if (cleanup_oh[s]) begin
        state_d[s]  = LINE_INVALID;
        failed_d[s] = 1'b0;
      end

      // The snoop answer gives the line up. Requests that chained on it
      // since the close fetch it again. An op in E5 may still write the slot
      // in this cycle, which is harmless once the line is gone.
      if (release_oh[s]) begin
        state_d[s] = nonempty_d[s] ? LINE_FETCHING : LINE_INVALID;
        fill_sent_d[s] = 1'b0;
        closed_d[s] = 1'b0;
        forced_d[s] = 1'b0;
      end
    end
  end

  // ISSUE OFFERS
  // A line may issue when it is Filling with its fill head waiting, or held or
  // failed, and not closed unless its forced op or fill head is waiting.
  always_comb begin
    for (int s = 0; s < LINES; s++) begin
      fill_pending_q[s] = (state_q[s] == LINE_FILLING) && !fill_sent_q[s];
      open_q[s] = (!closed_q[s] || forced_q[s] || fill_pending_q[s])
          && (held[s] || fill_pending_q[s] || failed_q[s]);
    end
  end

  // SLOT ALLOCATION
  // The next free slot is chosen from the registered states, away from the
  // one I2 may be taking now.
  logic [LINES-1:0] invalid_now;
  logic [LINES-1:0] refetching;
  logic [LINES-1:0] alloc_cand;

  /* verilator lint_off PINCONNECTEMPTY */
  amu_lowest_one #(
      .WIDTH(LINES)
  ) u_free_search (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .vec_i   (invalid_now & ~slot_bit(alloc_avail_q, alloc_slot_q)),
      .lowest_o(alloc_cand),
      .above_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    for (int s = 0; s < LINES; s++) begin
      invalid_now[s] = state_q[s] == LINE_INVALID;
      refetching[s]  = state_q[s] == LINE_FETCHING;
    end
    alloc_avail_d = alloc_avail_q;
    alloc_slot_d  = alloc_slot_q;
    if (i2_alloc || !alloc_avail_q) begin
      alloc_avail_d = |alloc_cand;
      alloc_slot_d  = slot_idx_t'(onehot_to_slot(amu_pkg::LINES'(alloc_cand)));
    end
  end

  // COUNTS
  // The release is decided late, so it counts its slot as free at once and
  // takes it back a cycle later if a chain left on it made it fetch again.
  // The count can only run one high for a cycle, which delays an eviction.
  assign spare_d = spare_q + count_t'(evict_take.valid) + count_t'(cleanup)
      + count_t'(snp_release) - count_t'(release_q && refetching[release_slot_q])
      - count_t'(i2_alloc) - count_t'(wb_refetch);

  assign held_count_d = held_count_q + count_t'(line_evt_i.valid && line_evt_i.fill)
      - count_t'(evict_take.valid) - count_t'(snp_release);

  assign refetch_valid_d = wb_refetch;
  assign refetch_slot_d = slot_idx_t'(wb_ack_i.slot);

  // REFETCH TAG COPY
  // The tag of every acknowledged line is read here, a cycle ahead of its
  // refetch. An Evicting line is never the slot being allocated, so the copy
  // is never stale.
  line_addr_t refetch_line;

  amu_ram_1r1w #(
      .DEPTH     (LINES),
      .WIDTH     (LINE_ADDR_W),
      .LANE_W    (LINE_ADDR_W),
      .FLOP_ARRAY(LINES * LINE_ADDR_W <= 4096)
  ) u_refetch_tag_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (wb_ack_i.valid),
      .rd_addr_i   (slot_idx_t'(wb_ack_i.slot)),
      .rd_data_o   (refetch_line),
      .wr_en_i     (i2_alloc),
      .wr_addr_i   (alloc_slot_q),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (i2_line_q)
  );

  // FETCH
  // A miss drives its slot and line whether it allocates or not, so the late
  // allocation decision reaches only the valid bit.
  always_comb begin
    fetch_o = '0;
    if (refetch_valid_q) begin
      fetch_o.valid     = 1'b1;
      fetch_o.slot      = slot_t'(refetch_slot_q);
      fetch_o.line_addr = refetch_line;
    end else if (snp_refetch.valid) begin
      fetch_o = snp_refetch;
    end else begin
      fetch_o.valid     = i2_alloc;
      fetch_o.slot      = slot_t'(alloc_slot_q);
      fetch_o.line_addr = i2_line_q;
    end
  end

  assign snp_refetch_taken = snp_refetch.valid && !refetch_valid_q;

  // STATUS
  // Line states are taken from the registers, which delays the status by one
  // cycle and keeps the snoop release off this path. A line turns busy only
  // under an entry in use or from a held state, so idle never rises early.
  logic             busy_d;
  logic [LINES-1:0] busy_line;

  always_comb begin
    for (int s = 0; s < LINES; s++) begin
      busy_line[s] = state_q[s] inside {LINE_FETCHING, LINE_FILLING, LINE_EVICTING};
    end
    busy_d = i1_take || (i2_valid_q && !i2_go) || refetch_valid_d || (|busy_line);
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < LINES; s++) begin
        state_q[s] <= LINE_INVALID;
      end
      use_q           <= '0;
      closed_q        <= '0;
      forced_q        <= '0;
      evict_dirty_q   <= '0;
      failed_q        <= '0;
      fill_sent_q     <= '0;
      alloc_avail_q   <= 1'b0;
      alloc_slot_q    <= '0;
      spare_q         <= count_t'(LINES);
      held_count_q    <= '0;
      release_q       <= 1'b0;
      release_slot_q  <= '0;
      refetch_valid_q <= 1'b0;
      refetch_slot_q  <= '0;
      busy_q          <= 1'b0;
    end else begin
      for (int s = 0; s < LINES; s++) begin
        state_q[s] <= state_d[s];
      end
      use_q           <= use_d;
      closed_q        <= closed_d;
      forced_q        <= forced_d;
      evict_dirty_q   <= evict_dirty_d;
      failed_q        <= failed_d;
      fill_sent_q     <= fill_sent_d;
      alloc_avail_q   <= alloc_avail_d;
      alloc_slot_q    <= alloc_slot_d;
      spare_q         <= spare_d;
      held_count_q    <= held_count_d;
      release_q       <= snp_release;
      release_slot_q  <= slot_idx_t'(snp_release_slot);
      refetch_valid_q <= refetch_valid_d;
      refetch_slot_q  <= refetch_slot_d;
      busy_q          <= busy_d;
    end
  end

  // The eviction request still in its register keeps both units clocked.
  assign busy_o = busy_q || evict_q.valid;
  assign held_o = held_count_q != '0;


  // ASSERTIONS
`ifndef SYNTHESIS
  logic      [LINES-1:0] fetching_has_chain;
  logic      [LINES-1:0] fail_only_fetching;
  logic      [LINES-1:0] wb_pending_match;
  logic      [LINES-1:0] closed_held;
  slot_idx_t             release_idx;
  slot_idx_t             issue_idx;
  logic                  release_closed;
  logic                  release_held;
  count_t                spare_count;
  count_t                held_total;
  logic      [LINES-1:0] inflight;  // line op in E1 to E5

  assign release_idx = slot_idx_t'(snp_release_slot);
  assign issue_idx = slot_idx_t'(issue_o.slot);
  assign release_closed = closed_q[release_idx] || close_oh[release_idx];
  assign release_held = held[release_idx] || (evt_oh[release_idx] && line_evt_i.fill);

  always_comb begin
    spare_count = '0;
    held_total = '0;
    wb_pending_match = '0;
    inflight = '0;
    for (int k = 0; k < STAGES; k++) begin
      inflight = inflight | slot_bit(stage_valid[k], slot_idx_t'(stage_slot[k]));
    end
    for (int s = 0; s < LINES; s++) begin
      fetching_has_chain[s] = (state_q[s] != LINE_FETCHING) || failed_q[s] || nonempty_q[s];
      fail_only_fetching[s] = !failed_q[s] || (state_q[s] == LINE_FETCHING);
      wb_pending_match[s] = (state_q[s] == LINE_EVICTING) && (u_tag_cam.tag_q[s] == fetch_o.line_addr);
      closed_held[s] = !closed_q[s] || held[s] || state_q[s] == LINE_FILLING;
      if (state_q[s] == LINE_INVALID || state_q[s] == LINE_EVICTING) begin
        spare_count = spare_count + count_t'(1);
      end
      if (held[s]) begin
        held_total = held_total + count_t'(1);
      end
    end
  end

  `AMU_ASSERT(CamOneHit, dec_valid_i |-> $onehot0(cam_hit))
  `AMU_ASSERT(DecOkHasClass,
              dec_valid_i && dec_req_i.status == ST_OK |-> dec_req_i.line_op != dec_req_i.sync_op)
  `AMU_ASSERT(DecErrHasNoClass,
              dec_valid_i && dec_req_i.status != ST_OK |-> !dec_req_i.line_op && !dec_req_i.sync_op)
  `AMU_ASSERT(DecLineAddr,
              dec_valid_i |-> dec_req_i.line_addr == dec_req_i.flit.addr[ADDR_W-1:LINE_OFFSET_W])
  `AMU_ASSERT(DecAcceptHasEntry, i1_take |-> entry_avail_i)
  `AMU_ASSERT(I2OneHotSlot, i2_valid_q |-> i2_oh_q == slot_bit(i2_hit_q, i2_slot_q))
  `AMU_ASSERT(I2HeldWhileStalled, i2_stall |=> i2_valid_q && $stable(i2_line_q) && $stable
                                  (i2_issue_q))
  `AMU_ASSERT(FetchingHasChain, &fetching_has_chain)
  `AMU_ASSERT(FailedOnlyFetching, &fail_only_fetching)
  `AMU_ASSERT(FailedAppendNotCleaned, i2_append && failed_q[i2_slot_q] |-> !cleanup_oh[i2_slot_q])
  `AMU_ASSERT(SpareCount,
              spare_q - count_t'(release_q && refetching[release_slot_q]) == spare_count)
  `AMU_ASSERT(AllocSlotInvalid, alloc_avail_q |-> state_q[alloc_slot_q] == LINE_INVALID)
  `AMU_ASSERT(IssueToHeldLine,
              line_issue && issue_o.status == ST_OK |-> held[issue_idx] || issue_o.fill)
  `AMU_ASSERT(FillWithHead, issue_o.valid && issue_o.fill |-> line_issue && !failed_q[issue_idx])
  `AMU_ASSERT(FilledLineQuiet, line_issue && state_q[issue_idx] == LINE_FILLING |-> issue_o.fill)
  `AMU_ASSERT(AllocChainEmpty, i2_alloc |-> !nonempty_q[alloc_slot_q])
  `AMU_ASSERT(EvictHeldIdle, evict_take.valid |-> evict_ok[slot_idx_t'(evict_take.slot)])
  `AMU_ASSERT(EvictNotPinned, evict_take.valid |-> !i2_pin[slot_idx_t'(evict_take.slot)])
  `AMU_ASSERT(EvictNotInFlight, evict_take.valid |-> !inflight[slot_idx_t'(evict_take.slot)])
  `AMU_ASSERT(HeldCount, held_count_q == held_total)
  `AMU_ASSERT(EvictWhenReady, evict_take.valid |-> evict_ready_i)
  `AMU_ASSERT(EvictRequestEvicting,
              evict_o.valid |-> state_q[slot_idx_t'(evict_o.slot)] == LINE_EVICTING)
  `AMU_ASSERT(EvictRequestDirty,
              evict_o.valid |-> evict_o.dirty == evict_dirty_q[slot_idx_t'(evict_o.slot)])
  `AMU_ASSERT(
      GrantToFetching,
      grant_i.valid |-> state_q[slot_idx_t'(grant_i.slot)] == LINE_FETCHING && !failed_q[slot_idx_t'(grant_i.slot)])
  `AMU_ASSERT(GrantLineIsTag,
              grant_i.valid |-> grant_i.line_addr == u_tag_cam.tag_q[slot_idx_t'(grant_i.slot)])
  `AMU_ASSERT(WbAckToEvicting,
              wb_ack_i.valid |-> state_q[slot_idx_t'(wb_ack_i.slot)] == LINE_EVICTING)
  `AMU_ASSERT(
      FillEventToFilling,
      line_evt_i.valid && line_evt_i.fill |-> state_q[slot_idx_t'(line_evt_i.slot)] == LINE_FILLING && fill_sent_q[slot_idx_t'(line_evt_i.slot)])
  `AMU_ASSERT(WriteToHeldLine,
              line_evt_i.valid && !line_evt_i.fill |-> held[slot_idx_t'(line_evt_i.slot)])
  `AMU_ASSERT(NoFetchDuringWriteBack, fetch_o.valid |-> !(|wb_pending_match))
  `AMU_ASSERT(RefetchMatchesChain, wb_refetch == |(wb_oh & nonempty_d))
  `AMU_ASSERT(RefetchLineIsTag, refetch_valid_q |-> refetch_line == u_tag_cam.tag_q[refetch_slot_q])
  `AMU_ASSERT(EvictLineIsTag,
              evict_o.valid |-> evict_o.line_addr == u_tag_cam.tag_q[slot_idx_t'(evict_o.slot)])
  `AMU_ASSERT(RefetchIsFetching, refetch_valid_q |-> state_q[refetch_slot_q] == LINE_FETCHING)
  `AMU_ASSERT(SnoopRefetchIsFetching,
              snp_refetch.valid |-> state_q[slot_idx_t'(snp_refetch.slot)] == LINE_FETCHING)
  `AMU_ASSERT(ForcedOnlyClosed, (forced_q & ~closed_q) == '0)
  `AMU_ASSERT(ClosedOnlyHeld, &closed_held)
  `AMU_ASSERT(ClosedIssueLetThrough,
              line_issue && closed_q[issue_idx] |-> forced_q[issue_idx] || issue_o.fill)
  `AMU_ASSERT(NoFastToClosed, i2_fast && !i2_side |-> !closed_q[i2_slot_q])
  `AMU_ASSERT(CloseOpenLine, snp_close |-> !closed_q[slot_idx_t'(snp_close_slot)])
  `AMU_ASSERT(ReleaseClosedHeld, snp_release |-> release_closed && release_held)
  `AMU_ASSERT(ReleaseChainNext, snp_release |-> snp_chain[release_idx] == nonempty_d[release_idx])
  `AMU_ASSERT(EvictNotClosed, evict_take.valid |-> !closed_q[slot_idx_t'(evict_take.slot)])
  `AMU_ASSERT(EvictNotSnoopPinned,
              evict_take.valid && snp_pin_valid |-> evict_take.slot != snp_pin_slot)
  `AMU_ASSERT(
      NoFetchOfLookedUpLine,
      snp_lookup_i.valid && dec_valid_i && dec_req_i.line_op && dec_req_i.line_addr == snp_lookup_i.line_addr |-> !dec_ready_o)
  `AMU_ASSERT(
      ClassifiedLineNotInI2,
      snp_pin_valid && i2_valid_q && !i2_side && i2_match |-> i2_slot_q != slot_idx_t'(snp_pin_slot))
  `AMU_ASSERT_KNOWN(DecReadyKnown, dec_ready_o)
  `AMU_ASSERT_KNOWN(IssueValidKnown, issue_o.valid)
  `AMU_ASSERT_KNOWN(FetchValidKnown, fetch_o.valid)
  `AMU_ASSERT_KNOWN(EvictValidKnown, evict_take.valid)

  `AMU_COVER(RefetchAfterWriteBack, wb_refetch)
  `AMU_COVER(MissStalled, i2_stall)
`endif

endmodule
