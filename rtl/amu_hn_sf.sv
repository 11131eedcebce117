// Snoop filter of the home node: banked set RAMs and the lookup pipeline.
module amu_hn_sf
  import amu_hn_pkg::*;
#(
    // The package defaults are named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned SF_SETS = amu_hn_pkg::SF_SETS,
    parameter int unsigned SF_WAYS = amu_hn_pkg::SF_WAYS,
    parameter int unsigned SF_BANKS = amu_hn_pkg::SF_BANKS,
    parameter int unsigned BI_TRACKERS = amu_hn_pkg::BI_TRACKERS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned SET_W = $clog2(SF_SETS)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    output logic                        sweep_done_o,
    input  hn_lookup_t                  lookup_i,
    output logic                        lookup_ready_o,
    output hn_sf_result_t               result_o,
    input  logic                        bi_avail_i,
    input  trk_t                        bi_trk_i,
    output logic                        victim_query_valid_o,
    output line_addr_t                  victim_query_line_o,
    input  logic                        victim_line_busy_i,
    output hn_cnt_evt_t                 cnt_o
);

  `include "amu_assert.svh"

  localparam int unsigned BANK_W = $clog2(SF_BANKS);
  localparam int unsigned BANK_DEPTH = SF_SETS / SF_BANKS;
  localparam int unsigned ADDR_W = SET_W - BANK_W;
  localparam int unsigned WAY_W = (SF_WAYS > 1) ? $clog2(SF_WAYS) : 1;
  localparam int unsigned WORD_W = SF_WAYS * SF_ENTRY_W;
  // A bank is read only while its queue has room, and a cycle without a read
  // writes one entry, so the single update of each cycle always finds room.
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef hn_sf_entry_t [SF_WAYS-1:0] set_word_t;

  // PARAMETER CHECKS
  if (SF_BANKS < 2 || (1 << BANK_W) != SF_BANKS) begin : g_banks_check
    $error("amu_hn_sf needs a power of two of at least 2 banks");
  end
  if ((1 << SET_W) != SF_SETS || BANK_DEPTH < 2) begin : g_sets_check
    $error("amu_hn_sf needs a power of two of sets, at least 2 per bank");
  end
  if (BI_TRACKERS < 1) begin : g_bi_check
    $error("amu_hn_sf needs at least one BI tracker");
  end

  // RESET SWEEP
  logic  sweep_done_q;
  addr_t sweep_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
      sweep_addr_q <= '0;
    end else if (!sweep_done_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == addr_t'(BANK_DEPTH - 1)) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  assign sweep_done_o = sweep_done_q;

  // PIPELINE REGISTERS
  logic                      s2_valid_q;
  trk_t                      s2_trk_q;
  hn_op_e                    s2_op_q;
  node_t                     s2_node_q;
  line_addr_t                s2_line_q;
  logic                      s3_valid_q;
  trk_t                      s3_trk_q;
  hn_op_e                    s3_op_q;
  node_t                     s3_node_q;
  line_addr_t                s3_line_q;
  logic       [   SET_W-1:0] s4_set;
  set_word_t                 s3_ram_word_q;
  bank_t                     s3_bank;
  addr_t                     s3_addr;
  logic       [ COUNT_W-1:0] queue_count   [SF_BANKS];
  logic       [  WORD_W-1:0] bank_rd_data  [SF_BANKS];
  logic       [SF_BANKS-1:0] fwd_hit;
  logic       [  WORD_W-1:0] fwd_data      [SF_BANKS];
  logic                      upd_valid;
  set_word_t                 upd_word;

  // S1 BANK ARBITRATION
  // A lookup of the set that the lookup in S2 reads waits a cycle, so that a
  // lookup in S3 never needs the update being made in S4 alongside it.
  logic       [   SET_W-1:0] lookup_set;
  bank_t                     lookup_bank;
  logic                      queue_room;
  logic                      same_set;
  logic                      accept;

  assign s3_bank = s3_line_q[BANK_W-1:0];
  assign lookup_set = lookup_i.line_addr[SET_W-1:0];
  assign lookup_bank = lookup_set[BANK_W-1:0];

  assign queue_room = queue_count[lookup_bank] != COUNT_W'(QUEUE_DEPTH);
  assign same_set = s2_valid_q && (s2_line_q[SET_W-1:0] == lookup_set);
  assign lookup_ready_o = sweep_done_q && queue_room && !same_set;
  assign accept = lookup_i.valid && lookup_ready_o;

  // S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= accept;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s2_trk_q  <= lookup_i.trk;
      s2_op_q   <= lookup_i.op;
      s2_node_q <= lookup_i.node;
      s2_line_q <= lookup_i.line_addr;
    end
  end

  // S2 RAM DATA REGISTERED
  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_trk_q <= s2_trk_q;
      s3_op_q <= s2_op_q;
      s3_node_q <= s2_node_q;
      s3_line_q <= s2_line_q;
      s3_ram_word_q <= bank_rd_data[s2_line_q[BANK_W-1:0]];
    end
  end

  // BANKS
  assign s3_addr = s3_line_q[SET_W-1:BANK_W];

  for (genvar bank = 0; bank < SF_BANKS; bank++) begin : g_bank
    amu_hn_sf_bank #(
        .DEPTH      (BANK_DEPTH),
        .WIDTH      (WORD_W),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .sweep_i     (!sweep_done_q),
        .sweep_addr_i(sweep_addr_q),
        .rd_i        (accept && (lookup_bank == bank_t'(bank))),
        .rd_addr_i   (lookup_set[SET_W-1:BANK_W]),
        .rd_data_o   (bank_rd_data[bank]),
        .upd_i       (upd_valid && (s4_set[BANK_W-1:0] == bank_t'(bank))),
        .upd_addr_i  (s4_set[SET_W-1:BANK_W]),
        .upd_data_i  (upd_word),
        .count_o     (queue_count[bank]),
        .fwd_addr_i  (s3_addr),
        .fwd_hit_o   (fwd_hit[bank]),
        .fwd_data_o  (fwd_data[bank])
    );
  end

  // S3 FORWARDING
  set_word_t s3_word;

  assign s3_word = fwd_hit[s3_bank] ? set_word_t'(fwd_data[s3_bank]) : s3_ram_word_q;

  // S3 TAG COMPARE
  logic         [     SF_WAYS-1:0] way_match;
  logic         [     SF_WAYS-1:0] way_free;
  logic         [     SF_WAYS-1:0] way_unused;
  logic                            s3_hit;
  logic         [       WAY_W-1:0] s3_hit_way;
  logic                            s3_free;
  logic         [       WAY_W-1:0] s3_free_way;
  logic         [       WAY_W-1:0] s3_victim_way;
  hn_sf_entry_t                    s3_found;
  logic         [PRECISE_PTRS-1:0] s3_holder_match;

  always_comb begin
    for (int w = 0; w < SF_WAYS; w++) begin
      way_free[w]   = (s3_word[w].state == SF_INVALID);
      way_match[w]  = !way_free[w] && (s3_word[w].tag == s3_line_q);
      way_unused[w] = !s3_word[w].used;
    end
  end

  // At most one way matches, so the hit way and its entry are ORed together
  // from the match bits rather than muxed by an encoded index.
  always_comb begin
    s3_hit = |way_match;
    s3_hit_way = '0;
    s3_found = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (way_match[w]) begin
        s3_hit_way |= WAY_W'(w);
        s3_found |= s3_word[w];
      end
    end
  end

  // Lowest free way, and the lowest not-recently-used way as the victim
  always_comb begin
    s3_free = |way_free;
    s3_free_way = '0;
    s3_victim_way = '0;
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (way_free[w]) begin
        s3_free_way = WAY_W'(w);
      end
      if (way_unused[w]) begin
        s3_victim_way = WAY_W'(w);
      end
    end
  end

  // S3 HOLDERS DECODED
  always_comb begin
    hn_ptr_t [PRECISE_PTRS-1:0] ptrs;
    ptrs = s3_found.holders.bits;
    for (int ptr = 0; ptr < PRECISE_PTRS; ptr++) begin
      s3_holder_match[ptr] = s3_hit && !s3_found.holders.coarse && ptrs[ptr].valid &&
          (ptrs[ptr].node == s3_node_q);
    end
  end

  // S4 DECISION
  hn_lookup_t s3_lookup;

  assign s3_lookup = '{
          valid: s3_valid_q,
          trk: s3_trk_q,
          op: s3_op_q,
          node: s3_node_q,
          line_addr: s3_line_q
      };

  amu_hn_sf_decide #(
      .SF_SETS(SF_SETS),
      .SF_WAYS(SF_WAYS)
  ) u_decide (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s3_lookup_i         (s3_lookup),
      .s3_word_i           (s3_word),
      .s3_hit_i            (s3_hit),
      .s3_hit_way_i        (s3_hit_way),
      .s3_found_i          (s3_found),
      .s3_holder_match_i   (s3_holder_match),
      .s3_free_i           (s3_free),
      .s3_free_way_i       (s3_free_way),
      .s3_victim_way_i     (s3_victim_way),
      .s3_victim_line_i    (s3_word[s3_victim_way].tag),
      .s3_victim_holders_i (s3_word[s3_victim_way].holders),
      .s4_set_o            (s4_set),
      .result_o            (result_o),
      .bi_avail_i          (bi_avail_i),
      .bi_trk_i            (bi_trk_i),
      .victim_query_valid_o(victim_query_valid_o),
      .victim_query_line_o (victim_query_line_o),
      .victim_line_busy_i  (victim_line_busy_i),
      .upd_valid_o         (upd_valid),
      .upd_word_o          (upd_word),
      .cnt_o               (cnt_o)
  );

  // ASSERTIONS
  logic lookup_op_known;

  assign lookup_op_known = lookup_i.op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_READ_ONCE,
                                               OP_WRITE_UNIQUE, OP_WRITE_BACK, OP_EVICT, OP_RESTORE};

  `AMU_ASSERT_KNOWN(LookupValidKnown, lookup_i.valid)
  `AMU_ASSERT(LookupKnown, lookup_i.valid |-> !$isunknown(lookup_i))
  `AMU_ASSERT(LookupOp, lookup_i.valid |-> lookup_op_known)
  `AMU_ASSERT(NoLookupInSweep, !sweep_done_q |-> !lookup_ready_o)
  `AMU_ASSERT(SweepDoneStays, sweep_done_q |=> sweep_done_q)
  `AMU_ASSERT(OneHitWay, s3_valid_q |-> $onehot0(way_match))
  `AMU_ASSERT(PreciseNoRepeat, s3_valid_q |-> $onehot0(s3_holder_match))
  `AMU_ASSERT(ResultLatency, accept |-> ##3 result_o.valid)
  `AMU_COVER(ForwardedSet, s3_valid_q && fwd_hit[s3_bank])
  `AMU_COVER(HeldForQueue, lookup_i.valid && sweep_done_q && !queue_room)
  `AMU_COVER(HeldForSameSet, lookup_i.valid && sweep_done_q && same_set)

endmodule
