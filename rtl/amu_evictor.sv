// Clock-sweep victim choice over a window of lines per cycle, checked again before it is sent.
module amu_evictor
  import amu_pkg::*;
#(
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES  = amu_pkg::LINES,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned WINDOW = 8,
    parameter int unsigned STAGES = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,  // Invalid plus Evicting below the low-water mark
    input logic [LINES-1:0] evict_ok_i,  // held, unpinned, open, empty chain, no key
    input logic [STAGES-1:0] stage_valid_i,  // line ops in E1 to E5
    input slot_t stage_slot_i[STAGES],
    input logic [LINES-1:0] use_i,
    input logic [LINES-1:0] dirty_i,
    input logic tag_wr_i,  // tag written on allocation
    input slot_t tag_wr_slot_i,
    input line_addr_t tag_wr_line_i,
    input logic i1_valid_i,
    input line_addr_t i1_line_i,
    input logic snp_valid_i,  // snoop lookup this cycle
    input line_addr_t snp_line_i,
    input logic evict_ready_i,
    input logic pin_valid_i,  // snoop in classify pins its line
    input slot_t pin_slot_i,
    output logic [LINES-1:0] use_clear_o,
    output amu_evict_req_t evict_o  // the line is Evicting from this cycle
);

  `include "amu_assert.svh"

  localparam int unsigned WIN = (WINDOW < LINES) ? WINDOW : LINES;
  localparam int unsigned WINDOWS = LINES / WIN;
  localparam int unsigned SLOT_IW = $clog2(LINES);
  localparam int unsigned WIN_IW = $clog2(WIN);
  localparam int unsigned PTR_W = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;

  typedef logic [SLOT_IW-1:0] slot_idx_t;
  typedef logic [WIN_IW-1:0] win_idx_t;
  typedef logic [PTR_W-1:0] ptr_t;

  if (WIN * WINDOWS != LINES || (WIN & (WIN - 1)) != 0) begin : g_window_check
    $error("amu_evictor WINDOW must be a power of two dividing LINES");
  end

  // STAGE A SWEEP
  ptr_t                ptr_q;
  logic                sweep;
  slot_idx_t           win_base;
  logic      [WIN-1:0] cand;
  logic      [WIN-1:0] cand_first;
  win_idx_t            cand_idx;
  slot_idx_t           cand_slot;

  logic                hold_valid_q;
  slot_idx_t           hold_slot_q;

  assign sweep = run_i && evict_ready_i;

  if (WINDOWS > 1) begin : g_base
    assign win_base = {ptr_q, win_idx_t'(0)};
  end else begin : g_one_window
    assign win_base = '0;
  end

  // OPS IN FLIGHT
  // Only the window and the held candidate are checked, by slot compares.
  logic [WIN-1:0] win_busy;
  logic           hold_busy;

  always_comb begin
    win_busy  = '0;
    hold_busy = 1'b0;
    for (int j = 0; j < STAGES; j++) begin
      for (int k = 0; k < WIN; k++) begin
        if (stage_valid_i[j] && slot_idx_t'(stage_slot_i[j]) == win_base + slot_idx_t'(k)) begin
          win_busy[k] = 1'b1;
        end
      end
      if (stage_valid_i[j] && slot_idx_t'(stage_slot_i[j]) == hold_slot_q) begin
        hold_busy = 1'b1;
      end
    end
  end

  // A line with its use bit set is passed over once, and the bit is cleared.
  always_comb begin
    for (int k = 0; k < WIN; k++) begin
      cand[k] = evict_ok_i[win_base+slot_idx_t'(k)] && !use_i[win_base+slot_idx_t'(k)]
          && !win_busy[k] && !(hold_valid_q && (hold_slot_q == win_base + slot_idx_t'(k)));
    end
    cand_first = cand & ~(cand - WIN'(1));
    cand_idx   = '0;
    for (int b = 0; b < WIN_IW; b++) begin
      logic [WIN-1:0] sel;
      for (int k = 0; k < WIN; k++) begin
        sel[k] = cand_first[k] && ((k >> b) & 1) == 1;
      end
      cand_idx[b] = |sel;
    end
    cand_slot = win_base + slot_idx_t'(cand_idx);
  end

  assign use_clear_o = sweep ? ((LINES'(~win_busy) << win_base) & evict_ok_i & use_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q        <= '0;
      hold_valid_q <= 1'b0;
      hold_slot_q  <= '0;
    end else begin
      if (sweep && WINDOWS > 1) begin
        ptr_q <= ptr_q + ptr_t'(1);
      end
      hold_valid_q <= sweep && (|cand);
      if (sweep && (|cand)) begin
        hold_slot_q <= cand_slot;
      end
    end
  end

  // TAG COPY
  // The directory keeps its tags in flops for the CAM. This copy serves the
  // one read by slot, which lands in the cycle the candidate is held. A held
  // line is never the slot being allocated, so the copy is never stale.
  line_addr_t hold_tag;

  amu_ram_1r1w #(
      .DEPTH     (LINES),
      .WIDTH     (LINE_ADDR_W),
      .LANE_W    (LINE_ADDR_W),
      .FLOP_ARRAY(LINES * LINE_ADDR_W <= 4096)
  ) u_tag_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (sweep && (|cand)),
      .rd_addr_i   (cand_slot),
      .rd_data_o   (hold_tag),
      .wr_en_i     (tag_wr_i),
      .wr_addr_i   (slot_idx_t'(tag_wr_slot_i)),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (tag_wr_line_i)
  );

  // STAGE B CHECK AND SEND
  // The candidate is checked against this cycle's records and against the
  // request now in I1, which pins its line. The snoop pin arrives late, so it
  // is compared with the held slot here and stays out of evict_ok_i.
  always_comb begin
    evict_o = '0;
    evict_o.valid     = hold_valid_q && run_i && evict_ready_i && evict_ok_i[hold_slot_q]
        && !hold_busy && !(i1_valid_i && (i1_line_i == hold_tag))
        && !(snp_valid_i && (snp_line_i == hold_tag))
        && !(pin_valid_i && (slot_idx_t'(pin_slot_i) == hold_slot_q));
    evict_o.slot = slot_t'(hold_slot_q);
    evict_o.line_addr = hold_tag;
    evict_o.dirty = dirty_i[hold_slot_q];
  end

  // ASSERTIONS
  `AMU_ASSERT(EvictOneHotPick, $onehot0(cand_first))
  `AMU_ASSERT(EvictCandidateIdle, evict_o.valid |-> evict_ok_i[hold_slot_q] && !hold_busy)
  `AMU_ASSERT(EvictOnlyWhenReady, evict_o.valid |-> evict_ready_i && run_i)
  `AMU_ASSERT(EvictNotInI1, evict_o.valid && i1_valid_i |-> i1_line_i != evict_o.line_addr)
  `AMU_ASSERT(EvictNotLookedUp, evict_o.valid && snp_valid_i |-> snp_line_i != evict_o.line_addr)
  `AMU_ASSERT(EvictNotSnoopPinned,
              evict_o.valid && pin_valid_i |-> slot_idx_t'(pin_slot_i) != hold_slot_q)
  `AMU_ASSERT_KNOWN(EvictValidKnown, evict_o.valid)

  `AMU_COVER(EvictSent, evict_o.valid)
  `AMU_COVER(EvictDropped, hold_valid_q && !evict_o.valid)

endmodule
