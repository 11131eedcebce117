// Line data store built from eight word banks with 16-bit lane write enables.
module amu_line_store
  import amu_pkg::*;
#(
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES = amu_pkg::LINES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 rd_en_i,
    input  slot_t                                rd_slot_i,
    input  logic            [WORDS_PER_LINE-1:0] rd_bank_en_i,
    output line_data_t                           rd_data_o,
    input  logic                                 wr_en_i,
    input  logic            [WORDS_PER_LINE-1:0] wr_bank_en_i,
    input  slot_t                                wr_slot_i,
    input  line_lane_mask_t                      wr_lane_en_i,
    input  line_data_t                           wr_data_i
);

  `include "amu_assert.svh"

  localparam int unsigned SLOT_ADDR_W = $clog2(LINES);

  if (LINES > amu_pkg::LINES || LINES < 2) begin : g_lines_check
    $error("amu_line_store LINES out of range");
  end

  // WORD BANKS
  for (genvar bank = 0; bank < WORDS_PER_LINE; bank++) begin : g_bank
    lane_mask_t bank_lane_en;

    assign bank_lane_en = wr_lane_en_i[bank*LANES_PER_WORD+:LANES_PER_WORD];

    amu_ram_1r1w #(
        .DEPTH (LINES),
        .WIDTH (DATA_W),
        .LANE_W(LANE_W)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rd_en_i     (rd_en_i && rd_bank_en_i[bank]),
        .rd_addr_i   (rd_slot_i[SLOT_ADDR_W-1:0]),
        .rd_data_o   (rd_data_o[bank*DATA_W+:DATA_W]),
        .wr_en_i     (wr_en_i && wr_bank_en_i[bank]),
        .wr_addr_i   (wr_slot_i[SLOT_ADDR_W-1:0]),
        .wr_lane_en_i(bank_lane_en),
        .wr_data_i   (wr_data_i[bank*DATA_W+:DATA_W])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WORDS_PER_LINE-1:0] wr_bank_lanes;

  for (genvar bank = 0; bank < WORDS_PER_LINE; bank++) begin : g_bank_lanes
    assign wr_bank_lanes[bank] = |wr_lane_en_i[bank*LANES_PER_WORD+:LANES_PER_WORD];
  end

  `AMU_ASSERT(WrBankHasLanes, wr_en_i |-> wr_bank_lanes == wr_bank_en_i)
`endif

  `AMU_ASSERT_KNOWN(RdEnKnown, rd_en_i)
  `AMU_ASSERT_KNOWN(WrEnKnown, wr_en_i)
  `AMU_ASSERT(RdBankEnKnown, rd_en_i |-> !$isunknown(rd_bank_en_i))
  `AMU_ASSERT(RdNeedsBank, rd_en_i |-> (|rd_bank_en_i))
  `AMU_ASSERT(WrNeedsLane, wr_en_i |-> (|wr_lane_en_i))
  `AMU_ASSERT(RdSlotInRange, rd_en_i |-> ({1'b0, rd_slot_i} < (SLOT_W + 1)'(LINES)))
  `AMU_ASSERT(WrSlotInRange, wr_en_i |-> ({1'b0, wr_slot_i} < (SLOT_W + 1)'(LINES)))

endmodule
