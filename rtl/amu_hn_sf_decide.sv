// Snoop filter S4: the flow decision of a lookup and the new set word.
module amu_hn_sf_decide
  import amu_hn_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned SF_SETS = amu_hn_pkg::SF_SETS,
    parameter  int unsigned SF_WAYS = amu_hn_pkg::SF_WAYS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned SET_W   = $clog2(SF_SETS),
    localparam int unsigned WAY_W   = (SF_WAYS > 1) ? $clog2(SF_WAYS) : 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // S3 outputs, registered here
    input  hn_lookup_t                       s3_lookup_i,
    input  hn_sf_entry_t  [     SF_WAYS-1:0] s3_word_i,
    input  logic                             s3_hit_i,
    input  logic          [       WAY_W-1:0] s3_hit_way_i,
    input  hn_sf_entry_t                     s3_found_i,
    input  logic          [PRECISE_PTRS-1:0] s3_holder_match_i,     // pointers naming the requester
    input  logic                             s3_free_i,
    input  logic          [       WAY_W-1:0] s3_free_way_i,
    input  logic          [       WAY_W-1:0] s3_victim_way_i,
    input  line_addr_t                       s3_victim_line_i,
    input  hn_holders_t                      s3_victim_holders_i,
    // S4 state
    output logic          [       SET_W-1:0] s4_set_o,
    // result
    output hn_sf_result_t                    result_o,
    input  logic                             bi_avail_i,
    input  trk_t                             bi_trk_i,
    output logic                             victim_query_valid_o,
    output line_addr_t                       victim_query_line_o,
    input  logic                             victim_line_busy_i,
    // update to the write queue
    output logic                             upd_valid_o,
    output hn_sf_entry_t  [     SF_WAYS-1:0] upd_word_o,
    output hn_cnt_evt_t                      cnt_o
);

  `include "amu_assert.svh"

  localparam int unsigned GROUP_W = $clog2(GROUP_NODES);

  // S4 REGISTERS
  logic                            valid_q;
  trk_t                            trk_q;
  hn_op_e                          op_q;
  node_t                           node_q;
  line_addr_t                      line_q;
  hn_sf_entry_t [     SF_WAYS-1:0] word_q;
  logic                            hit_q;
  logic         [       WAY_W-1:0] hit_way_q;
  hn_sf_entry_t                    found_q;
  logic         [PRECISE_PTRS-1:0] holder_match_q;
  logic                            free_q;
  logic         [       WAY_W-1:0] free_way_q;
  logic         [       WAY_W-1:0] victim_way_q;
  line_addr_t                      victim_line_q;
  hn_holders_t                     victim_holders_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= s3_lookup_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_lookup_i.valid) begin
      trk_q <= s3_lookup_i.trk;
      op_q <= s3_lookup_i.op;
      node_q <= s3_lookup_i.node;
      line_q <= s3_lookup_i.line_addr;
      word_q <= s3_word_i;
      hit_q <= s3_hit_i;
      hit_way_q <= s3_hit_way_i;
      found_q <= s3_found_i;
      holder_match_q <= s3_holder_match_i;
      free_q <= s3_free_i;
      free_way_q <= s3_free_way_i;
      victim_way_q <= s3_victim_way_i;
      victim_line_q <= s3_victim_line_i;
      victim_holders_q <= s3_victim_holders_i;
    end
  end

  assign s4_set_o = line_q[SET_W-1:0];

  // HOLDER FIELDS
  hn_ptr_t     [PRECISE_PTRS-1:0] found_ptrs;
  logic        [PRECISE_PTRS-1:0] ptr_valid;
  group_vec_t                     found_groups;
  logic                           coarse;
  logic                           requester_holds;
  logic                           requester_only;
  logic                           found_unique;
  logic                           owner_requester;
  hn_holders_t                    holders_added;
  hn_holders_t                    holders_removed;
  hn_holders_t                    holders_requester;

  assign found_ptrs = found_q.holders.bits;
  assign coarse = found_q.holders.coarse;
  assign found_unique = hit_q && (found_q.state == SF_UNIQUE);
  assign requester_holds = !coarse && (holder_match_q != '0);
  assign requester_only = requester_holds && (ptr_valid == holder_match_q);
  assign owner_requester = found_unique && requester_holds;

  always_comb begin
    for (int ptr = 0; ptr < PRECISE_PTRS; ptr++) begin
      ptr_valid[ptr] = found_ptrs[ptr].valid;
    end
  end

  // Group bits of every holder, for a field that turns coarse
  // A coarse field's bits are not pointers, so they add no group here.
  always_comb begin
    found_groups = '0;
    for (int ptr = 0; ptr < PRECISE_PTRS; ptr++) begin
      if (!coarse && ptr_valid[ptr]) begin
        found_groups[found_ptrs[ptr].node[NODE_W-1:GROUP_W]] = 1'b1;
      end
    end
  end

  // Requester added in the lowest free pointer, or the field turns coarse
  always_comb begin
    hn_ptr_t    [PRECISE_PTRS-1:0] ptrs;
    group_vec_t                    groups;
    logic                          placed;

    ptrs = found_ptrs;
    groups = found_groups;
    groups[node_q[NODE_W-1:GROUP_W]] = 1'b1;
    placed = 1'b0;
    for (int ptr = 0; ptr < PRECISE_PTRS; ptr++) begin
      if (!ptr_valid[ptr] && !placed) begin
        ptrs[ptr] = '{valid: 1'b1, node: node_q};
        placed = 1'b1;
      end
    end

    if (coarse) begin
      holders_added = '{
          coarse: 1'b1,
          bits: HOLDERS_W'(found_q.holders.bits[GROUPS-1:0] | groups)
      };
    end else if (requester_holds) begin
      holders_added = found_q.holders;
    end else if (placed) begin
      holders_added = '{coarse: 1'b0, bits: ptrs};
    end else begin
      holders_added = '{coarse: 1'b1, bits: HOLDERS_W'(groups)};
    end
  end

  // Requester removed from a precise field, a coarse one unchanged
  always_comb begin
    hn_ptr_t [PRECISE_PTRS-1:0] ptrs;
    ptrs = found_ptrs;
    for (int ptr = 0; ptr < PRECISE_PTRS; ptr++) begin
      if (holder_match_q[ptr]) begin
        ptrs[ptr] = '0;
      end
    end
    holders_removed = coarse ? found_q.holders : '{coarse: 1'b0, bits: ptrs};
  end

  always_comb begin
    hn_ptr_t [PRECISE_PTRS-1:0] ptrs;
    ptrs = '0;
    ptrs[0] = '{valid: 1'b1, node: node_q};
    holders_requester = '{coarse: 1'b0, bits: ptrs};
  end

  // FLOW DECISION
  // Every update is decided here and never depends on a snoop answer.
  typedef enum logic [2:0] {
    NEW_NONE,         // set word unchanged
    NEW_KEEP,         // entry unchanged, marked used
    NEW_ADD,          // Shared with the requester added
    NEW_UNIQUE,       // Unique, the requester alone
    NEW_SHARED_KEEP,  // Shared with the holders found
    NEW_REMOVE,       // requester removed, freed when no holder is left
    NEW_FREE          // entry freed
  } new_entry_e;

  new_entry_e    new_entry;
  logic          need_way;
  logic          snoop;
  logic          snoop_all;  // every holder, else the holders but the requester
  logic          snoop_kind_shared;
  logic          mem_read;
  logic          owner_data;
  hn_gnt_state_e grant_state;
  logic          write_mem;
  logic          stale;

  always_comb begin
    new_entry = NEW_NONE;
    need_way = 1'b0;
    snoop = 1'b0;
    snoop_all = 1'b0;
    snoop_kind_shared = 1'b0;
    mem_read = 1'b0;
    owner_data = 1'b0;
    grant_state = GNT_INVALID;
    write_mem = 1'b0;
    stale = 1'b0;

    unique case (op_q)
      OP_READ_SHARED, OP_READ_UNIQUE: begin
        grant_state = GNT_UNIQUE;
        mem_read = 1'b1;
        if (!hit_q) begin
          need_way  = 1'b1;
          new_entry = NEW_UNIQUE;
        end else if (owner_requester) begin
          new_entry = NEW_KEEP;
        end else if (found_unique) begin
          snoop = 1'b1;
          mem_read = 1'b0;
          owner_data = 1'b1;
          if (op_q == OP_READ_SHARED) begin
            snoop_kind_shared = 1'b1;
            grant_state = GNT_SHARED;
            new_entry = NEW_ADD;
          end else begin
            new_entry = NEW_UNIQUE;
          end
        end else if (op_q == OP_READ_SHARED) begin
          grant_state = GNT_SHARED;
          new_entry   = NEW_ADD;
        end else begin
          snoop = !requester_only;
          new_entry = NEW_UNIQUE;
        end
      end

      OP_READ_ONCE: begin
        mem_read = 1'b1;
        if (found_unique && !owner_requester) begin
          snoop = 1'b1;
          snoop_kind_shared = 1'b1;
          mem_read = 1'b0;
          owner_data = 1'b1;
          new_entry = NEW_SHARED_KEEP;
        end
      end

      OP_WRITE_UNIQUE: begin
        if (hit_q) begin
          snoop = 1'b1;
          snoop_all = 1'b1;
          owner_data = found_unique;
          new_entry = NEW_FREE;
        end
      end

      OP_WRITE_BACK: begin
        if (owner_requester) begin
          write_mem = 1'b1;
          new_entry = NEW_FREE;
        end else begin
          stale = 1'b1;
        end
      end

      OP_EVICT, OP_RESTORE: begin
        if (hit_q && requester_holds) begin
          new_entry = NEW_REMOVE;
        end
      end

      default: ;
    endcase
  end

  // WAY CHOICE
  // A free way first, else the not-recently-used way chosen in S3. The victim
  // is queried here from its registered line, because the tracker's compare
  // with every tracker line does not fit in S3 behind the tag compare.
  logic             take_victim;
  logic             wait_way;
  logic [WAY_W-1:0] way;

  assign victim_query_valid_o = valid_q && need_way && !free_q;
  assign victim_query_line_o = victim_line_q;

  assign take_victim = victim_query_valid_o && !victim_line_busy_i && bi_avail_i;
  assign wait_way = victim_query_valid_o && !take_victim;

  always_comb begin
    if (!need_way) begin
      way = hit_way_q;
    end else if (free_q) begin
      way = free_way_q;
    end else begin
      way = victim_way_q;
    end
  end

  // NEW SET WORD
  hn_sf_entry_t entry;
  logic         mark_used;
  logic         remove_frees;

  assign remove_frees = !holders_removed.coarse && (holders_removed.bits == '0);

  always_comb begin
    entry = found_q;
    mark_used = 1'b0;
    unique case (new_entry)
      NEW_KEEP: begin
        mark_used = 1'b1;
      end
      NEW_ADD: begin
        entry.state = SF_SHARED;
        entry.holders = holders_added;
        mark_used = 1'b1;
      end
      NEW_UNIQUE: begin
        entry.state = SF_UNIQUE;
        entry.tag = line_q;
        entry.holders = holders_requester;
        mark_used = 1'b1;
      end
      NEW_SHARED_KEEP: begin
        entry.state = SF_SHARED;
      end
      NEW_REMOVE: begin
        entry.holders = holders_removed;
        if (remove_frees) begin
          entry = '0;
        end
      end
      NEW_FREE: begin
        entry = '0;
      end
      default: ;
    endcase
    if (mark_used) begin
      entry.used = 1'b1;
    end
  end

  // When every way would be used, the others are cleared
  always_comb begin
    logic all_used;
    upd_word_o = word_q;
    upd_word_o[way] = entry;
    all_used = 1'b1;
    for (int w = 0; w < SF_WAYS; w++) begin
      all_used &= upd_word_o[w].used;
    end
    if (mark_used && all_used) begin
      for (int w = 0; w < SF_WAYS; w++) begin
        if (WAY_W'(w) != way) begin
          upd_word_o[w].used = 1'b0;
        end
      end
    end
  end

  assign upd_valid_o = valid_q && (new_entry != NEW_NONE) && !wait_way;

  // RESULT
  always_comb begin
    result_o = '0;
    result_o.valid = valid_q;
    result_o.trk = trk_q;
    result_o.exclude = node_q;
    result_o.exclude_valid = (op_q != OP_WRITE_UNIQUE);
    result_o.hit = hit_q;
    result_o.found_state = hit_q ? found_q.state : SF_INVALID;
    if (wait_way) begin
      result_o.wait_way = 1'b1;
    end else begin
      result_o.snoop = snoop;
      result_o.snoop_kind = snoop_kind_shared ? SNP_SHARED : SNP_UNIQUE;
      if (snoop) begin
        result_o.targets = snoop_all ? found_q.holders : holders_removed;
      end
      result_o.mem_read = mem_read;
      result_o.owner_data = owner_data;
      result_o.grant_state = grant_state;
      result_o.write_mem = write_mem;
      result_o.stale = stale;
      result_o.victim = take_victim;
      if (take_victim) begin
        result_o.bi_trk = bi_trk_i;
        result_o.victim_line = victim_line_q;
        result_o.victim_holders = victim_holders_q;
        result_o.victim_state = word_q[victim_way_q].state;
      end
    end
  end

  // COUNTERS
  always_comb begin
    cnt_o = '0;
    cnt_o.lookup = valid_q;
    cnt_o.sf_miss = valid_q && !hit_q;
    cnt_o.back_inval = valid_q && take_victim;
    cnt_o.stale_wb = valid_q && stale;
  end

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(ValidKnown, valid_q)
  `AMU_ASSERT(ResultKnown, valid_q |-> !$isunknown(result_o))
  `AMU_ASSERT(QueryAnswerKnown, victim_query_valid_o |-> !$isunknown
                                ({victim_line_busy_i, bi_avail_i}))
  `AMU_ASSERT(WaitNoVictim, !(result_o.wait_way && result_o.victim))
  `AMU_ASSERT(VictimValid, take_victim |-> (word_q[victim_way_q].state != SF_INVALID))
  `AMU_ASSERT(UniqueOneHolder,
              upd_valid_o && (entry.state == SF_UNIQUE) |-> !entry.holders.coarse && $onehot
              (ptr_valid_of(entry.holders.bits)))
  `AMU_ASSERT(SharedHasHolder,
              upd_valid_o && (entry.state == SF_SHARED) |-> entry.holders.coarse || (ptr_valid_of(
              entry.holders.bits) != '0))
  `AMU_ASSERT(
      CoarseGroupsOnly,
      upd_valid_o && entry.holders.coarse |-> (entry.holders.bits[HOLDERS_W-1:GROUPS] == '0))
  `AMU_ASSERT(
      RestoreNoSnoop,
      valid_q && (op_q == OP_RESTORE) |-> !result_o.snoop && !result_o.victim && !result_o.wait_way)
  `AMU_COVER(VictimTaken, take_victim)
  `AMU_COVER(WaitForWay, wait_way)
  `AMU_COVER(TurnsCoarse, upd_valid_o && (new_entry == NEW_ADD) && !coarse && entry.holders.coarse)

  function automatic logic [PRECISE_PTRS-1:0] ptr_valid_of(logic [HOLDERS_W-1:0] bits);
    hn_ptr_t [PRECISE_PTRS-1:0] ptrs;
    ptrs = bits;
    for (int ptr = 0; ptr < PRECISE_PTRS; ptr++) begin
      ptr_valid_of[ptr] = ptrs[ptr].valid;
    end
  endfunction

endmodule
