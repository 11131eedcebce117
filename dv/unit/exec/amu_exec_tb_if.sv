interface amu_exec_tb_if
  import amu_pkg::*;
(
    input logic clk_i
);
  logic              rst_ni;
  amu_issue_t        issue;
  amu_payload_t      payload;
  amu_cpl_t          cpl;
  amu_line_evt_t     line_evt;
  logic              ls_wr_en;
  slot_t             ls_wr_slot;
  line_lane_mask_t   ls_wr_lane_en;
  line_data_t        ls_wr_data;
  fill_idx_t         fill_rd_idx;
  word_idx_t         fill_rd_word;
  data_t             fill_rd_data;
  fill_idx_t         fill_line_idx;
  line_data_t        fill_line;
  amu_fill_release_t fill_release;
  amu_victim_req_t   victim_req;
  logic              victim_gnt;
  amu_victim_data_t  victim_data;

  // FILL BUFFER
  line_data_t        fill_mem      [FILL_BUFS];

  assign fill_rd_data = fill_mem[fill_rd_idx][fill_rd_word*DATA_W+:DATA_W];
  assign fill_line    = fill_mem[fill_line_idx];

endinterface
