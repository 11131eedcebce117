// Snoop fan-out at one SNP a cycle, and the matching and count of snoop answers.
module amu_hn_snoop
  import amu_hn_pkg::*;
#(
    // The package defaults are named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned REQ_TRACKERS = amu_hn_pkg::REQ_TRACKERS,
    parameter int unsigned WB_TRACKERS  = amu_hn_pkg::WB_TRACKERS,
    parameter int unsigned BI_TRACKERS  = amu_hn_pkg::BI_TRACKERS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // FAN-OUT
    input  hn_fanout_t     fanout_i,
    output logic           fanout_ready_o,
    input  node_vec_t      node_mask_i,
    // SNP CHANNEL
    input  logic           snp_credit_ok_i,
    output logic           snp_send_o,
    output logic           snp_valid_o,
    output hn_snp_flit_t   snp_flit_o,
    // SRSP CHANNEL
    input  logic           srsp_head_valid_i,
    input  hn_srsp_flit_t  srsp_head_i,
    output logic           srsp_pop_o,
    output line_addr_t     srsp_cam_line_o,
    input  hn_cam_result_t srsp_cam_i,
    // ANSWERS
    output hn_buf_wr_t     snp_wr_o,
    input  logic           snp_wr_ready_i,
    output hn_snp_done_t   snp_done_o,
    output hn_gack_t       gack_o,
    output hn_err_evt_t    err_o
);

  `include "amu_assert.svh"

  localparam int unsigned TRACKERS = REQ_TRACKERS + WB_TRACKERS + BI_TRACKERS;
  localparam int unsigned PTR_W = 1 + NODE_W;
  localparam int unsigned PICK_TREE = NODES;
  localparam int unsigned GROUP_SHIFT = $clog2(GROUP_NODES);
  localparam int unsigned PTR_INDEX_W = $clog2(PRECISE_PTRS);

  typedef logic [NODE_W:0] answer_count_t;

  typedef struct packed {
    trk_t           trk;
    hn_snp_kind_e   kind;
    line_addr_t     line_addr;
    hn_holders_t    targets;
    logic           exclude_valid;
    node_t exclude;
  } fanout_entry_t;

  // What the answer check needs of each tracker's fan-out
  typedef struct packed {
    hn_holders_t    targets;
    logic           exclude_valid;
    node_t exclude;
    logic           found_shared;
    logic           merge;
  } fanout_rec_t;

  function automatic hn_ptr_t pointer(logic [HOLDERS_W-1:0] bits, int unsigned index);
    return hn_ptr_t'(bits[index*PTR_W+:PTR_W]);
  endfunction

  // Positions up to the lowest set bit, by a tree of any-bits so the pick
  // stays log-depth.
  function automatic node_vec_t up_to_lowest(node_vec_t vec);
    logic      [2*PICK_TREE-1:1] any;
    logic      [2*PICK_TREE-1:1] enable;
    node_vec_t                   result;
    for (int k = 0; k < PICK_TREE; k++) begin
      any[PICK_TREE+k] = vec[k];
    end
    for (int k = PICK_TREE - 1; k >= 1; k--) begin
      any[k] = any[2*k] | any[2*k+1];
    end
    enable[1] = 1'b1;
    for (int k = 1; k < PICK_TREE; k++) begin
      enable[2*k]   = enable[k];
      enable[2*k+1] = enable[k] & !any[2*k];
    end
    for (int k = 0; k < PICK_TREE; k++) begin
      result[k] = enable[PICK_TREE+k];
    end
    return result;
  endfunction

  // Each index bit is an OR tree over the positions that have it set.
  function automatic node_t encode(node_vec_t onehot);
    node_t index;
    node_vec_t has_bit;
    for (int b = 0; b < NODE_W; b++) begin
      for (int k = 0; k < NODES; k++) begin
        has_bit[k] = k[b];
      end
      index[b] = (onehot & has_bit) != '0;
    end
    return index;
  endfunction

  // PER-TRACKER STATE
  fanout_rec_t                      rec         [MAX_TRACKERS];
  logic          [MAX_TRACKERS-1:0] busy;
  logic          [MAX_TRACKERS-1:0] all_sent;
  logic          [MAX_TRACKERS-1:0] got_data;
  answer_count_t                    outstanding [MAX_TRACKERS];
  logic          [PRECISE_PTRS-1:0] ptr_sent    [MAX_TRACKERS];
  logic          [PRECISE_PTRS-1:0] ptr_answered[MAX_TRACKERS];

  // FAN-OUT QUEUE
  logic                             queue_full;
  logic                             head_valid;
  fanout_entry_t                    head;
  fanout_entry_t                    push_entry;
  logic                             fanout_take;

  assign push_entry = '{
          trk: fanout_i.trk,
          kind: fanout_i.kind,
          line_addr: fanout_i.line_addr,
          targets: fanout_i.targets,
          exclude_valid: fanout_i.exclude_valid,
          exclude : fanout_i.exclude
      };

  assign fanout_ready_o = !queue_full;
  assign fanout_take = fanout_i.valid && !queue_full;

  // FAN-OUT BYPASS
  // A precise fan-out that finds the queue empty sends its first target in
  // its own cycle, to keep the first SNP in the cycle after the lookup
  // decides. It joins the queue only if targets are left. A coarse field
  // always goes through the queue, because its pick is too deep for this path.
  logic                     queue_empty;
  logic  [PRECISE_PTRS-1:0] new_ptrs;
  logic  [PRECISE_PTRS-1:0] new_first;
  logic  [PRECISE_PTRS-1:0] new_rest;
  logic  [ PTR_INDEX_W-1:0] new_index;
  node_t                    new_target;
  logic                     bypass_send;
  logic                     bypass_last;
  logic                     queue_push;

  always_comb begin
    for (int p = 0; p < PRECISE_PTRS; p++) begin
      new_ptrs[p] = pointer(fanout_i.targets.bits, p).valid &&
          !(fanout_i.exclude_valid && fanout_i.exclude == pointer(fanout_i.targets.bits, p).node);
    end
  end

  assign new_first = new_ptrs & ~(new_ptrs - 1'b1);
  assign new_rest  = new_ptrs & ~new_first;

  always_comb begin
    new_index = '0;
    for (int p = 0; p < PRECISE_PTRS; p++) begin
      if (new_first[p]) begin
        new_index = PTR_INDEX_W'(p);
      end
    end
  end

  assign new_target = pointer(fanout_i.targets.bits, int'(new_index)).node;
  assign bypass_send = fanout_take && queue_empty && !fanout_i.targets.coarse && new_ptrs != '0
                       && snp_credit_ok_i;
  assign bypass_last = bypass_send && new_rest == '0;
  assign queue_push = fanout_take && !bypass_last;

  logic issue_finish;

  amu_hn_snoop_queue #(
      .DEPTH(TRACKERS),
      .T    (fanout_entry_t)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (queue_push),
      .push_data_i (push_entry),
      .full_o      (queue_full),
      .empty_o     (queue_empty),
      .pop_i       (issue_finish),
      .head_valid_o(head_valid),
      .head_o      (head)
  );

  // TARGETS OF THE HEAD
  // A precise field lists its pointers at positions 0 to 3, a coarse one
  // lists every node of its set groups that NODE_MASK marks.
  node_vec_t  candidates;
  node_vec_t  remaining;
  node_vec_t  enable;
  node_vec_t  pick_onehot;
  node_t      pick;
  node_t      cursor_q;
  logic       any_target;
  logic       more_targets;
  node_t      head_ptr_node;
  group_vec_t head_groups;
  node_t      target;

  assign head_groups = head.targets.bits[GROUPS-1:0];

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      if (head.targets.coarse) begin
        candidates[n] = head_groups[n/GROUP_NODES] && node_mask_i[n]
                        && !(head.exclude_valid && head.exclude == node_t'(n));
      end else if (n < PRECISE_PTRS) begin
        candidates[n] = pointer(head.targets.bits, n).valid &&
            !(head.exclude_valid && head.exclude == pointer(head.targets.bits, n).node);
      end else begin
        candidates[n] = 1'b0;
      end
      remaining[n] = candidates[n] && node_t'(n) >= cursor_q;
    end
  end

  assign enable = up_to_lowest(remaining);
  assign pick_onehot = remaining & enable;
  assign pick = encode(pick_onehot);
  assign any_target = remaining != '0;
  assign more_targets = (remaining & ~enable) != '0;
  assign head_ptr_node = pointer(head.targets.bits, int'(pick[PTR_INDEX_W-1:0])).node;
  assign target = head.targets.coarse ? pick : head_ptr_node;

  // ISSUE
  // A head with nothing left to send leaves the queue only when no answer
  // ends a fan-out in the same cycle, so one done is given a cycle.
  logic         head_send;
  logic         snp_send;
  logic         answer_done;
  logic         issue_done;
  logic         snp_valid_q;
  hn_snp_flit_t snp_flit_q;

  assign head_send = head_valid && any_target && snp_credit_ok_i;
  assign snp_send = head_send || bypass_send;
  assign issue_finish = head_valid && (any_target ? head_send && !more_targets : !answer_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q    <= '0;
      snp_valid_q <= 1'b0;
    end else begin
      if (issue_finish) begin
        cursor_q <= '0;
      end else if (head_send) begin
        cursor_q <= pick + 1'b1;
      end else if (bypass_send && !bypass_last) begin
        cursor_q <= node_t'(new_index) + 1'b1;
      end
      snp_valid_q <= snp_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_send) begin
      snp_flit_q <= '{node: target, kind: head.kind, line_addr: head.line_addr};
    end else if (bypass_send) begin
      snp_flit_q <= '{node: new_target, kind: fanout_i.kind, line_addr: fanout_i.line_addr};
    end
  end

  assign snp_send_o  = snp_send;
  assign snp_valid_o = snp_valid_q;
  assign snp_flit_o  = snp_flit_q;

  // SRSP, FIRST STAGE
  // The head is looked up in the tracker's CAM and registered.
  logic           answer_valid_q;
  hn_srsp_flit_t  answer_q;
  hn_cam_result_t answer_cam_q;
  logic           answer_advance;
  logic           srsp_take;

  assign srsp_cam_line_o = srsp_head_i.line_addr;
  assign srsp_take = srsp_head_valid_i && (!answer_valid_q || answer_advance);
  assign srsp_pop_o = srsp_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else if (srsp_take) begin
      answer_valid_q <= 1'b1;
    end else if (answer_advance) begin
      answer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (srsp_take) begin
      answer_q     <= srsp_head_i;
      answer_cam_q <= srsp_cam_i;
    end
  end

  // SRSP, SECOND STAGE
  logic                           is_grant_ack;
  logic                           is_answer;
  logic                           is_data;
  trk_t                           answer_trk;
  fanout_rec_t                    answer_rec;
  logic                           snooping;
  logic        [PRECISE_PTRS-1:0] ptr_match;
  logic        [PRECISE_PTRS-1:0] ptr_first;
  group_vec_t                     answer_groups;
  logic                           coarse_match;
  logic                           expected;
  logic                           accept;
  logic                           write_data;
  logic                           shared_data_error;
  logic                           protocol;

  assign is_grant_ack = answer_q.kind == SRSP_GRANT_ACK;
  assign is_data = answer_q.kind == SRSP_SNP_RESP_DATA;
  assign is_answer = answer_q.kind == SRSP_SNP_RESP || is_data;
  assign answer_trk = answer_cam_q.trk;
  assign answer_rec = rec[answer_trk];
  assign snooping = answer_cam_q.hit && busy[answer_trk];

  always_comb begin
    for (int p = 0; p < PRECISE_PTRS; p++) begin
      ptr_match[p] = ptr_sent[answer_trk][p] && !ptr_answered[answer_trk][p] &&
          pointer(answer_rec.targets.bits, p).node == answer_q.node;
    end
  end

  assign ptr_first = ptr_match & ~(ptr_match - 1'b1);
  assign answer_groups = answer_rec.targets.bits[GROUPS-1:0];
  assign coarse_match = answer_groups[answer_q.node[NODE_W-1:GROUP_SHIFT]]
                        && node_mask_i[answer_q.node]
                        && !(answer_rec.exclude_valid && answer_rec.exclude == answer_q.node)
                        && outstanding[answer_trk] != '0;
  assign expected = snooping && (answer_rec.targets.coarse ? coarse_match : ptr_match != '0);

  // Data from a node found Shared is ignored, yet it still counts as that
  // node's answer, so the fan-out can end. Only such data with state Shared
  // is an error. A node whose WriteBack of the line is outstanding answers
  // every snoop with that data and state Invalid, also once it is listed
  // Shared after a SnpShared.
  assign accept = answer_valid_q && is_answer && expected;
  assign write_data = accept && is_data && !answer_rec.found_shared;
  assign shared_data_error = is_data && answer_rec.found_shared
                             && answer_q.state == SNP_LEFT_SHARED;
  assign protocol = answer_valid_q && (is_answer ? !expected || shared_data_error : !is_grant_ack);
  assign answer_advance = answer_valid_q && (!write_data || snp_wr_ready_i);

  assign snp_wr_o = '{
          valid: write_data,
          trk: answer_trk,
          merge: answer_rec.merge,
          data: answer_q.data
      };

  assign gack_o = '{
          valid: answer_valid_q && is_grant_ack,
          hit: answer_cam_q.hit,
          trk: answer_trk,
          node: answer_q.node,
          id: answer_q.id,
          line_addr: answer_q.line_addr
      };

  always_comb begin
    err_o = '{
        bits: '0,
        node: answer_q.node,
        id: answer_q.id,
        op: OP_SRSP,
        line_addr: answer_q.line_addr
    };
    err_o.bits[ERR_BIT_PROTOCOL] = protocol;
  end

  // DONE
  // An answer to the head's own fan-out can land in the cycle it leaves the
  // queue with nothing more to send, if NODE_MASK changed under a coarse one.
  logic answer_counted;
  logic answer_to_head;

  assign answer_counted = accept && answer_advance;
  assign answer_to_head = answer_counted && answer_trk == head.trk;
  assign answer_done = answer_counted && all_sent[answer_trk]
                       && outstanding[answer_trk] == answer_count_t'(1);
  assign issue_done = issue_finish && !any_target
                      && outstanding[head.trk] == answer_count_t'(answer_to_head);

  always_comb begin
    snp_done_o = '0;
    if (answer_done) begin
      snp_done_o = '{valid: 1'b1, trk: answer_trk, got_data: got_data[answer_trk] || write_data};
    end else if (issue_done) begin
      snp_done_o = '{
          valid: 1'b1,
          trk: head.trk,
          got_data: got_data[head.trk] || (answer_to_head && write_data)
      };
    end
  end

  // TRACKER RECORDS
  // A new fan-out of a tracker wins over an answer to its old one in the
  // same cycle, because that answer can only be a stray.
  for (genvar t = 0; t < MAX_TRACKERS; t++) begin : g_trk
    if (t < TRACKERS) begin : g_used
      logic                             fanout_here;
      logic                             send_here;
      logic                             answer_here;
      logic                             finish_here;
      logic                             done_here;
      fanout_rec_t                      rec_q;
      logic                             busy_q;
      logic                             all_sent_q;
      logic                             got_data_q;
      answer_count_t                    outstanding_q;
      logic          [PRECISE_PTRS-1:0] ptr_sent_q;
      logic          [PRECISE_PTRS-1:0] ptr_answered_q;

      assign fanout_here = fanout_take && fanout_i.trk == trk_t'(t);
      assign send_here   = head_send && head.trk == trk_t'(t);
      assign finish_here = issue_finish && head.trk == trk_t'(t);
      assign answer_here = answer_counted && answer_trk == trk_t'(t);
      assign done_here   = snp_done_o.valid && snp_done_o.trk == trk_t'(t);

      always_ff @(posedge clk_i) begin
        if (fanout_here) begin
          rec_q <= '{
              targets: fanout_i.targets,
              exclude_valid: fanout_i.exclude_valid,
              exclude : fanout_i.exclude,
              found_shared: fanout_i.found_state == SF_SHARED,
              merge: fanout_i.op == OP_WRITE_UNIQUE
          };
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          busy_q         <= 1'b0;
          all_sent_q     <= 1'b0;
          got_data_q     <= 1'b0;
          outstanding_q  <= '0;
          ptr_sent_q     <= '0;
          ptr_answered_q <= '0;
        end else if (fanout_here) begin
          busy_q         <= 1'b1;
          all_sent_q     <= bypass_last;
          got_data_q     <= 1'b0;
          outstanding_q  <= answer_count_t'(bypass_send);
          ptr_sent_q     <= bypass_send ? new_first : '0;
          ptr_answered_q <= '0;
        end else begin
          if (done_here) begin
            busy_q <= 1'b0;
          end
          if (finish_here) begin
            all_sent_q <= 1'b1;
          end
          if (answer_here && write_data) begin
            got_data_q <= 1'b1;
          end
          outstanding_q <= outstanding_q + answer_count_t'(send_here)
                           - answer_count_t'(answer_here);
          if (send_here && !rec_q.targets.coarse) begin
            ptr_sent_q[pick[PTR_INDEX_W-1:0]] <= 1'b1;
          end
          if (answer_here && !rec_q.targets.coarse) begin
            ptr_answered_q <= ptr_answered_q | ptr_first;
          end
        end
      end

      assign rec[t]          = rec_q;
      assign busy[t]         = busy_q;
      assign all_sent[t]     = all_sent_q;
      assign got_data[t]     = got_data_q;
      assign outstanding[t]  = outstanding_q;
      assign ptr_sent[t]     = ptr_sent_q;
      assign ptr_answered[t] = ptr_answered_q;
    end else begin : g_unused
      assign rec[t]          = '0;
      assign busy[t]         = 1'b0;
      assign all_sent[t]     = 1'b0;
      assign got_data[t]     = 1'b0;
      assign outstanding[t]  = '0;
      assign ptr_sent[t]     = '0;
      assign ptr_answered[t] = '0;
    end
  end

  // ASSERTIONS
  answer_count_t done_answers;

  assign done_answers = answer_count_t'(answer_counted && answer_trk == snp_done_o.trk);

  `AMU_ASSERT_KNOWN(FanoutValidKnown, fanout_i.valid)
  `AMU_ASSERT_KNOWN(SrspHeadValidKnown, srsp_head_valid_i)
  `AMU_ASSERT_KNOWN(SendKnown, snp_send_o)
  `AMU_ASSERT(FanoutNeverRefused, fanout_i.valid |-> fanout_ready_o)
  `AMU_ASSERT(FanoutTrackerIdle, fanout_take |-> !busy[fanout_i.trk])
  `AMU_ASSERT(FanoutTrackerInRange, fanout_take |-> int'(fanout_i.trk) < TRACKERS)
  `AMU_ASSERT(SendNeedsCredit, snp_send_o |-> snp_credit_ok_i)
  `AMU_ASSERT(SnpOneCycle, snp_send_o |=> snp_valid_o)
  `AMU_ASSERT(SnpOnlyAfterSend, snp_valid_o |-> $past(snp_send_o))
  `AMU_ASSERT(HeadIsBusy, head_valid |-> busy[head.trk] && !all_sent[head.trk])
  `AMU_ASSERT(ExcludedNeverSnooped, head_send |-> !(head.exclude_valid && target == head.exclude))
  `AMU_ASSERT(BypassNeverExcluded,
              bypass_send |-> !(fanout_i.exclude_valid && new_target == fanout_i.exclude))
  `AMU_ASSERT(BypassOnlyWhenIdle, bypass_send |-> !head_valid)
  `AMU_ASSERT(CursorAtStartWhenIdle, !head_valid |-> cursor_q == '0)
  `AMU_ASSERT(PopNeedsHead, srsp_pop_o |-> srsp_head_valid_i)
  `AMU_ASSERT(OneDoneSource, !(answer_done && issue_done))
  `AMU_ASSERT(DoneAfterEveryAnswer,
              snp_done_o.valid |-> outstanding[snp_done_o.trk] == done_answers)
  `AMU_ASSERT(DataWriteHeld, snp_wr_o.valid && !snp_wr_ready_i |=> $stable(snp_wr_o))
  `AMU_ASSERT(OutstandingNoWrap, answer_counted |-> outstanding[answer_trk] != '0)

  `AMU_COVER(CoarseFanout, snp_send && head.targets.coarse && more_targets)
  `AMU_COVER(BackToBackTrackers, head_send && !more_targets && $past(head_send))
  `AMU_COVER(BypassWithRest, bypass_send && !bypass_last)
  `AMU_COVER(DataFromShared, accept && is_data && answer_rec.found_shared)
  `AMU_COVER(DataFromSharedLeftInvalid,
             accept && is_data && answer_rec.found_shared && !shared_data_error)
  `AMU_COVER(AnswerNotExpected, answer_valid_q && is_answer && !expected)
  `AMU_COVER(DataWriteStalled, snp_wr_o.valid && !snp_wr_ready_i)

endmodule
