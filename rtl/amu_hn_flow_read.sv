// Line buffer read scheduler for Grants and memory writes, one read a cycle.
module amu_hn_flow_read
  import amu_hn_pkg::*;
#(
    parameter int unsigned TRACKERS = 8,
    parameter int unsigned INDEX_W  = (TRACKERS > 1) ? $clog2(TRACKERS) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  hn_rec_t                      rec_i          [MAX_TRACKERS],
    input  logic          [TRACKERS-1:0] gnt_ready_i,                    // registered
    input  logic          [TRACKERS-1:0] mwr_ready_i,                    // registered
    input  hn_gnt_state_e [TRACKERS-1:0] gnt_state_i,
    input  logic          [TRACKERS-1:0] gnt_error_i,
    input  logic          [TRACKERS-1:0] mwr_masked_i,
    input  logic                         gnt_credit_ok_i,
    input  logic                         mwr_credit_ok_i,
    input  logic                         slot_avail_i,
    input  slot_t                        slot_free_i,
    output hn_buf_rd_t                   buf_rd_o,
    output hn_slot_take_t                slot_take_o
);

  `include "amu_assert.svh"

  logic                   mwr_ok;
  logic    [TRACKERS-1:0] candidates;
  logic                   pick_valid;
  logic    [ INDEX_W-1:0] pick_index;
  trk_t                   pick_trk;
  hn_rec_t                pick_rec;
  logic                   pick_gnt;
  logic                   pick_mwr;

  // PICK
  // Credits and the write slot are checked before the pick, so a tracker
  // that cannot go never blocks one that can.
  assign mwr_ok = mwr_credit_ok_i && slot_avail_i;
  assign candidates = (gnt_credit_ok_i ? gnt_ready_i : '0) | (mwr_ok ? mwr_ready_i : '0);

  /* verilator lint_off PINCONNECTEMPTY */
  amu_hn_flow_pick #(
      .WIDTH  (TRACKERS),
      .INDEX_W(INDEX_W)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(candidates),
      .taken_i  (pick_valid),
      .valid_o  (pick_valid),
      .onehot_o (),
      .index_o  (pick_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pick_trk = trk_t'(pick_index);
  assign pick_rec = rec_i[pick_trk];
  assign pick_gnt = gnt_credit_ok_i && gnt_ready_i[pick_index];
  assign pick_mwr = mwr_ok && mwr_ready_i[pick_index];

  // LINE BUFFER READ
  always_comb begin
    buf_rd_o            = '0;
    buf_rd_o.valid      = pick_valid;
    buf_rd_o.trk        = pick_trk;
    buf_rd_o.gnt        = pick_valid && pick_gnt;
    buf_rd_o.gnt_node   = pick_rec.node;
    buf_rd_o.gnt_id     = pick_rec.id;
    buf_rd_o.gnt_error  = gnt_error_i[pick_index];
    buf_rd_o.gnt_state  = gnt_error_i[pick_index] ? GNT_INVALID : gnt_state_i[pick_index];
    buf_rd_o.mwr        = pick_valid && pick_mwr;
    buf_rd_o.mwr_slot   = slot_free_i;
    buf_rd_o.mwr_line   = pick_rec.line_addr;
    buf_rd_o.mwr_masked = mwr_masked_i[pick_index];
  end

  // WRITE SLOT
  always_comb begin
    slot_take_o           = '0;
    slot_take_o.valid     = buf_rd_o.mwr;
    slot_take_o.slot      = slot_free_i;
    slot_take_o.line_addr = pick_rec.line_addr;
    slot_take_o.node      = pick_rec.node;
    slot_take_o.id        = pick_rec.id;
    slot_take_o.op        = pick_rec.op;
  end

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(GntCreditKnown, gnt_credit_ok_i)
  `AMU_ASSERT_KNOWN(MwrCreditKnown, mwr_credit_ok_i)
  `AMU_ASSERT_KNOWN(SlotAvailKnown, slot_avail_i)
  `AMU_ASSERT_KNOWN(ReadValidKnown, buf_rd_o.valid)
  `AMU_ASSERT(ReadFeedsFlit, buf_rd_o.valid |-> buf_rd_o.gnt || buf_rd_o.mwr)
  `AMU_ASSERT(GntNeedsCredit, buf_rd_o.gnt |-> gnt_credit_ok_i)
  `AMU_ASSERT(MwrNeedsCredit, buf_rd_o.mwr |-> mwr_credit_ok_i && slot_avail_i)
  `AMU_ASSERT(SlotWithWrite, slot_take_o.valid == (buf_rd_o.valid && buf_rd_o.mwr))
  `AMU_ASSERT(ReadFieldsKnown, buf_rd_o.valid |-> !$isunknown(buf_rd_o))

  `AMU_COVER(GntAndMwrOneRead, buf_rd_o.gnt && buf_rd_o.mwr)
  `AMU_COVER(GntWithoutMwrCredit, buf_rd_o.gnt && mwr_ready_i[pick_index] && !mwr_ok)
  `AMU_COVER(MwrWithoutGntCredit, buf_rd_o.mwr && !gnt_credit_ok_i)

endmodule
