// Top level of the home node with its mesh, memory and APB ports.
module amu_hn_top
  import amu_hn_pkg::*;
#(
    // The package defaults are named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned SF_SETS = amu_hn_pkg::SF_SETS,
    parameter int unsigned SF_WAYS = amu_hn_pkg::SF_WAYS,
    parameter int unsigned SF_BANKS = amu_hn_pkg::SF_BANKS,
    parameter int unsigned REQ_TRACKERS = amu_hn_pkg::REQ_TRACKERS,
    parameter int unsigned WB_TRACKERS = amu_hn_pkg::WB_TRACKERS,
    parameter int unsigned BI_TRACKERS = amu_hn_pkg::BI_TRACKERS,
    parameter int unsigned WRITE_SLOTS = amu_hn_pkg::WRITE_SLOTS,
    parameter int unsigned RESERVE_SLOTS = amu_hn_pkg::RESERVE_SLOTS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // MESH INBOUND
    input  logic                           req_valid_i,
    input  hn_req_flit_t                   req_flit_i,
    output logic                           req_credit_o,
    input  logic                           wb_valid_i,
    input  hn_wb_flit_t                    wb_flit_i,
    output logic                           wb_credit_o,
    input  logic                           srsp_valid_i,
    input  hn_srsp_flit_t                  srsp_flit_i,
    output logic                           srsp_credit_o,
    // MESH OUTBOUND
    output logic                           snp_valid_o,
    output hn_snp_flit_t                   snp_flit_o,
    input  logic                           snp_credit_i,
    output logic                           gnt_valid_o,
    output hn_gnt_flit_t                   gnt_flit_o,
    input  logic                           gnt_credit_i,
    output logic                           rsp_valid_o,
    output hn_rsp_flit_t                   rsp_flit_o,
    input  logic                           rsp_credit_i,
    output logic                           mesh_link_up_o,
    // MEMORY
    output logic                           mrd_valid_o,
    output hn_mrd_flit_t                   mrd_flit_o,
    input  logic                           mrd_credit_i,
    output logic                           mwr_valid_o,
    output hn_mwr_flit_t                   mwr_flit_o,
    input  logic                           mwr_credit_i,
    input  logic                           mrsp_valid_i,
    input  hn_mrsp_flit_t                  mrsp_flit_i,
    output logic                           mrsp_credit_o,
    output logic                           mem_link_up_o,
    // APB
    input  logic          [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic                           apb_psel_i,
    input  logic                           apb_penable_i,
    input  logic                           apb_pwrite_i,
    input  logic          [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic          [           3:0] apb_pstrb_i,
    input  logic          [           2:0] apb_pprot_i,
    output logic          [APB_DATA_W-1:0] apb_prdata_o,
    output logic                           apb_pready_o,
    output logic                           apb_pslverr_o,
    output logic                           irq_o
);

  `include "amu_assert.svh"

  localparam int unsigned TRACKERS = REQ_TRACKERS + WB_TRACKERS + BI_TRACKERS;

  // SIZE CHECKS
  if (SF_SETS < 16 || SF_SETS > 2048 || (SF_SETS & (SF_SETS - 1)) != 0) begin : g_sets_check
    $error("amu_hn_top SF_SETS must be a power of two from 16 to 2048");
  end
  if (SF_BANKS < 2 || SF_BANKS > 8 || (SF_BANKS & (SF_BANKS - 1)) != 0) begin : g_banks_check
    $error("amu_hn_top SF_BANKS must be a power of two from 2 to 8");
  end
  if (SF_SETS < 2 * SF_BANKS) begin : g_sets_per_bank_check
    $error("amu_hn_top needs at least two sets per bank");
  end
  if (SF_WAYS < 1 || SF_WAYS > 8) begin : g_ways_check
    $error("amu_hn_top SF_WAYS must be from 1 to 8");
  end
  if (REQ_TRACKERS < 2 || REQ_TRACKERS > 64) begin : g_req_check
    $error("amu_hn_top REQ_TRACKERS must be from 2 to 64");
  end
  if (WB_TRACKERS < 1 || WB_TRACKERS > 16) begin : g_wb_check
    $error("amu_hn_top WB_TRACKERS must be from 1 to 16");
  end
  if (BI_TRACKERS < 1 || BI_TRACKERS > 8) begin : g_bi_check
    $error("amu_hn_top BI_TRACKERS must be from 1 to 8");
  end
  if (WRITE_SLOTS < 2 || WRITE_SLOTS > 64) begin : g_slots_check
    $error("amu_hn_top WRITE_SLOTS must be from 2 to 64");
  end
  if (RESERVE_SLOTS < 1 || RESERVE_SLOTS > 16) begin : g_reserve_check
    $error("amu_hn_top RESERVE_SLOTS must be from 1 to 16");
  end

  // RESET
  logic rst_n;
  logic released;

  amu_reset_sync u_reset_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rst_no    (rst_n),
      .released_o(released)
  );

  // FRONT FIFO HEADS AND CREDITS
  logic                                   sweep_done;
  logic                                   req_head_valid;
  hn_req_flit_t                           req_head;
  logic                                   req_pop;
  logic                                   wb_head_valid;
  hn_wb_flit_t                            wb_head;
  logic                                   wb_pop;
  logic                                   srsp_head_valid;
  hn_srsp_flit_t                          srsp_head;
  logic                                   srsp_pop;
  logic                                   mrsp_head_valid;
  hn_mrsp_flit_t                          mrsp_head;
  logic                                   mrsp_pop;
  logic                                   snp_credit_ok;
  logic                                   snp_send;
  logic                                   gnt_credit_ok;
  logic                                   gnt_send;
  logic                                   rsp_credit_ok;
  logic                                   rsp_send;
  logic                                   mrd_credit_ok;
  logic                                   mrd_send;
  logic                                   mwr_credit_ok;
  logic                                   mwr_send;

  // UNIT LINKS
  node_vec_t                              node_mask;
  logic           [RESERVE_TIMEOUT_W-1:0] reserve_timeout;
  logic           [     MAX_TRACKERS-1:0] trk_free;
  logic                                   h1_valid;
  line_addr_t                             h1_line;
  hn_alloc_t                              alloc;
  logic                                   retry_valid;
  hn_rsp_flit_t                           retry_flit;
  logic                                   retry_ready;
  hn_wb_wr_t                              wb_wr;
  hn_lookup_t                             lookup;
  logic                                   lookup_ready;
  hn_sf_result_t                          result;
  logic                                   bi_avail;
  trk_t                                   bi_trk;
  logic                                   victim_query_valid;
  line_addr_t                             victim_query_line;
  logic                                   victim_line_busy;
  hn_fanout_t                             fanout;
  logic                                   fanout_ready;
  line_addr_t                             srsp_cam_line;
  hn_cam_result_t                         srsp_cam;
  hn_snp_done_t                           snp_done;
  hn_gack_t                               gack;
  hn_mrd_req_t                            mrd_req;
  logic                                   mrd_ready;
  hn_mem_done_t                           mem_done;
  logic                                   slot_avail;
  slot_t                                  slot_free;
  hn_slot_take_t                          slot_take;
  hn_buf_rd_t                             buf_rd;
  hn_buf_wr_t                             mem_wr;
  logic                                   mem_wr_ready;
  hn_buf_wr_t                             snp_wr;
  logic                                   snp_wr_ready;
  logic                                   busy;
  hn_err_evt_t    [         ERR_SRCS-1:0] err;
  hn_cnt_evt_t    [                  1:0] cnt;

  // The line buffer read of the tracker is the send of GNT and MWR.
  assign gnt_send = buf_rd.valid && buf_rd.gnt;
  assign mwr_send = buf_rd.valid && buf_rd.mwr;

  // PORTS
  amu_hn_ports u_ports (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .sweep_done_i     (sweep_done),
      .req_valid_i      (req_valid_i),
      .req_flit_i       (req_flit_i),
      .req_credit_o     (req_credit_o),
      .wb_valid_i       (wb_valid_i),
      .wb_flit_i        (wb_flit_i),
      .wb_credit_o      (wb_credit_o),
      .srsp_valid_i     (srsp_valid_i),
      .srsp_flit_i      (srsp_flit_i),
      .srsp_credit_o    (srsp_credit_o),
      .snp_credit_i     (snp_credit_i),
      .gnt_credit_i     (gnt_credit_i),
      .rsp_credit_i     (rsp_credit_i),
      .mesh_link_up_o   (mesh_link_up_o),
      .mrd_credit_i     (mrd_credit_i),
      .mwr_credit_i     (mwr_credit_i),
      .mrsp_valid_i     (mrsp_valid_i),
      .mrsp_flit_i      (mrsp_flit_i),
      .mrsp_credit_o    (mrsp_credit_o),
      .mem_link_up_o    (mem_link_up_o),
      .req_head_valid_o (req_head_valid),
      .req_head_o       (req_head),
      .req_pop_i        (req_pop),
      .wb_head_valid_o  (wb_head_valid),
      .wb_head_o        (wb_head),
      .wb_pop_i         (wb_pop),
      .srsp_head_valid_o(srsp_head_valid),
      .srsp_head_o      (srsp_head),
      .srsp_pop_i       (srsp_pop),
      .mrsp_head_valid_o(mrsp_head_valid),
      .mrsp_head_o      (mrsp_head),
      .mrsp_pop_i       (mrsp_pop),
      .snp_credit_ok_o  (snp_credit_ok),
      .snp_send_i       (snp_send),
      .gnt_credit_ok_o  (gnt_credit_ok),
      .gnt_send_i       (gnt_send),
      .rsp_credit_ok_o  (rsp_credit_ok),
      .rsp_send_i       (rsp_send),
      .mrd_credit_ok_o  (mrd_credit_ok),
      .mrd_send_i       (mrd_send),
      .mwr_credit_ok_o  (mwr_credit_ok),
      .mwr_send_i       (mwr_send),
      .err_o            (err[ERR_SRC_PORTS])
  );

  // INGRESS
  amu_hn_ingress #(
      .REQ_TRACKERS (REQ_TRACKERS),
      .WB_TRACKERS  (WB_TRACKERS),
      .BI_TRACKERS  (BI_TRACKERS),
      .RESERVE_SLOTS(RESERVE_SLOTS)
  ) u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .req_head_valid_i (req_head_valid),
      .req_head_i       (req_head),
      .req_pop_o        (req_pop),
      .wb_head_valid_i  (wb_head_valid),
      .wb_head_i        (wb_head),
      .wb_pop_o         (wb_pop),
      .node_mask_i      (node_mask),
      .reserve_timeout_i(reserve_timeout),
      .trk_free_i       (trk_free),
      .h1_valid_o       (h1_valid),
      .h1_line_o        (h1_line),
      .alloc_o          (alloc),
      .retry_valid_o    (retry_valid),
      .retry_flit_o     (retry_flit),
      .retry_ready_i    (retry_ready),
      .wb_wr_o          (wb_wr),
      .cnt_o            (cnt[1]),
      .err_o            (err[ERR_SRC_INGRESS])
  );

  // TRACKER
  amu_hn_tracker #(
      .REQ_TRACKERS(REQ_TRACKERS),
      .WB_TRACKERS (WB_TRACKERS),
      .BI_TRACKERS (BI_TRACKERS),
      .SF_SETS     (SF_SETS)
  ) u_tracker (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .trk_free_o          (trk_free),
      .h1_valid_i          (h1_valid),
      .h1_line_i           (h1_line),
      .alloc_i             (alloc),
      .retry_valid_i       (retry_valid),
      .retry_flit_i        (retry_flit),
      .retry_ready_o       (retry_ready),
      .lookup_o            (lookup),
      .lookup_ready_i      (lookup_ready),
      .result_i            (result),
      .bi_avail_o          (bi_avail),
      .bi_trk_o            (bi_trk),
      .victim_query_valid_i(victim_query_valid),
      .victim_query_line_i (victim_query_line),
      .victim_line_busy_o  (victim_line_busy),
      .fanout_o            (fanout),
      .fanout_ready_i      (fanout_ready),
      .srsp_cam_line_i     (srsp_cam_line),
      .srsp_cam_o          (srsp_cam),
      .snp_done_i          (snp_done),
      .gack_i              (gack),
      .mrd_o               (mrd_req),
      .mrd_ready_i         (mrd_ready),
      .mem_done_i          (mem_done),
      .slot_avail_i        (slot_avail),
      .slot_free_i         (slot_free),
      .slot_take_o         (slot_take),
      .buf_rd_o            (buf_rd),
      .gnt_credit_ok_i     (gnt_credit_ok),
      .mwr_credit_ok_i     (mwr_credit_ok),
      .rsp_credit_ok_i     (rsp_credit_ok),
      .rsp_send_o          (rsp_send),
      .rsp_valid_o         (rsp_valid_o),
      .rsp_flit_o          (rsp_flit_o),
      .busy_o              (busy),
      .err_o               (err[ERR_SRC_TRACKER])
  );

  // SNOOP FILTER
  amu_hn_sf #(
      .SF_SETS    (SF_SETS),
      .SF_WAYS    (SF_WAYS),
      .SF_BANKS   (SF_BANKS),
      .BI_TRACKERS(BI_TRACKERS)
  ) u_sf (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .sweep_done_o        (sweep_done),
      .lookup_i            (lookup),
      .lookup_ready_o      (lookup_ready),
      .result_o            (result),
      .bi_avail_i          (bi_avail),
      .bi_trk_i            (bi_trk),
      .victim_query_valid_o(victim_query_valid),
      .victim_query_line_o (victim_query_line),
      .victim_line_busy_i  (victim_line_busy),
      .cnt_o               (cnt[0])
  );

  // SNOOP
  amu_hn_snoop #(
      .REQ_TRACKERS(REQ_TRACKERS),
      .WB_TRACKERS (WB_TRACKERS),
      .BI_TRACKERS (BI_TRACKERS)
  ) u_snoop (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .fanout_i         (fanout),
      .fanout_ready_o   (fanout_ready),
      .node_mask_i      (node_mask),
      .snp_credit_ok_i  (snp_credit_ok),
      .snp_send_o       (snp_send),
      .snp_valid_o      (snp_valid_o),
      .snp_flit_o       (snp_flit_o),
      .srsp_head_valid_i(srsp_head_valid),
      .srsp_head_i      (srsp_head),
      .srsp_pop_o       (srsp_pop),
      .srsp_cam_line_o  (srsp_cam_line),
      .srsp_cam_i       (srsp_cam),
      .snp_wr_o         (snp_wr),
      .snp_wr_ready_i   (snp_wr_ready),
      .snp_done_o       (snp_done),
      .gack_o           (gack),
      .err_o            (err[ERR_SRC_SNOOP])
  );

  // LINE BUFFER
  amu_hn_data #(
      .REQ_TRACKERS(REQ_TRACKERS),
      .WB_TRACKERS (WB_TRACKERS),
      .BI_TRACKERS (BI_TRACKERS)
  ) u_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .wb_wr_i       (wb_wr),
      .mem_wr_i      (mem_wr),
      .mem_wr_ready_o(mem_wr_ready),
      .snp_wr_i      (snp_wr),
      .snp_wr_ready_o(snp_wr_ready),
      .rd_i          (buf_rd),
      .gnt_valid_o   (gnt_valid_o),
      .gnt_flit_o    (gnt_flit_o),
      .mwr_valid_o   (mwr_valid_o),
      .mwr_flit_o    (mwr_flit_o)
  );

  // MEMORY
  amu_hn_mem #(
      .WRITE_SLOTS(WRITE_SLOTS)
  ) u_mem (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .mrd_i            (mrd_req),
      .mrd_ready_o      (mrd_ready),
      .mrd_credit_ok_i  (mrd_credit_ok),
      .mrd_send_o       (mrd_send),
      .mrd_valid_o      (mrd_valid_o),
      .mrd_flit_o       (mrd_flit_o),
      .slot_avail_o     (slot_avail),
      .slot_free_o      (slot_free),
      .slot_take_i      (slot_take),
      .mrsp_head_valid_i(mrsp_head_valid),
      .mrsp_head_i      (mrsp_head),
      .mrsp_pop_o       (mrsp_pop),
      .mem_wr_o         (mem_wr),
      .mem_wr_ready_i   (mem_wr_ready),
      .mem_done_o       (mem_done),
      .err_o            (err[ERR_SRC_MEM])
  );

  // REGISTERS
  amu_hn_regs #(
      .SF_SETS      (SF_SETS),
      .SF_WAYS      (SF_WAYS),
      .SF_BANKS     (SF_BANKS),
      .REQ_TRACKERS (REQ_TRACKERS),
      .WB_TRACKERS  (WB_TRACKERS),
      .BI_TRACKERS  (BI_TRACKERS),
      .WRITE_SLOTS  (WRITE_SLOTS),
      .RESERVE_SLOTS(RESERVE_SLOTS)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .released_i       (released),
      .apb_paddr_i      (apb_paddr_i),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pready_o     (apb_pready_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .sweep_done_i     (sweep_done),
      .busy_i           (busy),
      .node_mask_o      (node_mask),
      .reserve_timeout_o(reserve_timeout),
      .err_i            (err),
      .cnt_i            (cnt),
      .irq_o            (irq_o)
  );

  // ASSERTIONS
  `AMU_ASSERT(GntSendNeedsCredit, gnt_send |-> gnt_credit_ok, clk_i, rst_n)
  `AMU_ASSERT(MwrSendNeedsCredit, mwr_send |-> mwr_credit_ok, clk_i, rst_n)
  `AMU_ASSERT(GntValidAfterSend, gnt_send |=> gnt_valid_o, clk_i, rst_n)
  `AMU_ASSERT(MwrValidAfterSend, mwr_send |=> mwr_valid_o, clk_i, rst_n)
  `AMU_ASSERT(TrackersBeyondPoolsBusy, trk_free[MAX_TRACKERS-1:TRACKERS] == '0, clk_i, rst_n)
  `AMU_ASSERT(NoFlitBeforeLinkUp, !mesh_link_up_o |-> !(snp_valid_o || gnt_valid_o || rsp_valid_o),
              clk_i, rst_n)

endmodule
