// Execute pipeline and line store in one block, for layout only, wired as in the top level.
module amu_datapath
  import amu_pkg::*;
#(
    parameter bit FP_EN = 1'b1,
    parameter bit SYNC_EN = 1'b1,
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES = amu_pkg::LINES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  amu_issue_t        issue_i,
    input  amu_payload_t      payload_i,
    output amu_cpl_t          cpl_o,
    output amu_line_evt_t     line_evt_o,
    output fill_idx_t         fill_rd_idx_o,
    output word_idx_t         fill_rd_word_o,
    input  data_t             fill_rd_data_i,
    output fill_idx_t         fill_line_idx_o,
    input  line_data_t        fill_line_i,
    output amu_fill_release_t fill_release_o,
    input  amu_victim_req_t   victim_req_i,
    output logic              victim_gnt_o,
    output amu_victim_data_t  victim_data_o,
    output amu_sync_op_t      sync_op_o,
    input  amu_sync_rsp_t     sync_rsp_i,
    output amu_mon_evt_t      mon_evt_o
);

  // LINE STORE PORTS
  logic                                 ls_rd_en;
  slot_t                                ls_rd_slot;
  logic            [WORDS_PER_LINE-1:0] ls_rd_bank_en;
  line_data_t                           ls_rd_data;
  logic                                 ls_wr_en;
  logic            [WORDS_PER_LINE-1:0] ls_wr_bank_en;
  slot_t                                ls_wr_slot;
  line_lane_mask_t                      ls_wr_lane_en;
  line_data_t                           ls_wr_data;

  // EXECUTE
  amu_exec #(
      .FP_EN  (FP_EN),
      .SYNC_EN(SYNC_EN),
      .LINES  (LINES)
  ) u_exec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_i        (issue_i),
      .payload_i      (payload_i),
      .cpl_o          (cpl_o),
      .line_evt_o     (line_evt_o),
      .ls_rd_en_o     (ls_rd_en),
      .ls_rd_slot_o   (ls_rd_slot),
      .ls_rd_bank_en_o(ls_rd_bank_en),
      .ls_rd_data_i   (ls_rd_data),
      .ls_wr_en_o     (ls_wr_en),
      .ls_wr_bank_en_o(ls_wr_bank_en),
      .ls_wr_slot_o   (ls_wr_slot),
      .ls_wr_lane_en_o(ls_wr_lane_en),
      .ls_wr_data_o   (ls_wr_data),
      .fill_rd_idx_o  (fill_rd_idx_o),
      .fill_rd_word_o (fill_rd_word_o),
      .fill_rd_data_i (fill_rd_data_i),
      .fill_line_idx_o(fill_line_idx_o),
      .fill_line_i    (fill_line_i),
      .fill_release_o (fill_release_o),
      .victim_req_i   (victim_req_i),
      .victim_gnt_o   (victim_gnt_o),
      .victim_data_o  (victim_data_o),
      .sync_op_o      (sync_op_o),
      .sync_rsp_i     (sync_rsp_i),
      .mon_evt_o      (mon_evt_o)
  );

  // LINE STORE
  amu_line_store #(
      .LINES(LINES)
  ) u_line_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (ls_rd_en),
      .rd_slot_i   (ls_rd_slot),
      .rd_bank_en_i(ls_rd_bank_en),
      .rd_data_o   (ls_rd_data),
      .wr_en_i     (ls_wr_en),
      .wr_bank_en_i(ls_wr_bank_en),
      .wr_slot_i   (ls_wr_slot),
      .wr_lane_en_i(ls_wr_lane_en),
      .wr_data_i   (ls_wr_data)
  );

endmodule
