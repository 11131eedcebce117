// Flow model for the tracker bench: ends and RESTORE requests come from the bench.
module amu_hn_flow
  import amu_hn_pkg::*;
  import amu_hn_tracker_tb_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned REQ_TRACKERS = amu_hn_pkg::REQ_TRACKERS,
    parameter int unsigned WB_TRACKERS = amu_hn_pkg::WB_TRACKERS,
    parameter int unsigned BI_TRACKERS = amu_hn_pkg::BI_TRACKERS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  hn_rec_t       rec_i          [MAX_TRACKERS],
    input  hn_sf_result_t result_i,
    input  hn_trk_evt_t   error_start_i,
    output hn_trk_evt_t   restore_o,
    input  logic          restore_ready_i,
    input  hn_trk_evt_t   restored_i,
    output hn_trk_evt_t   end_o,
    input  logic          retry_valid_i,
    input  hn_rsp_flit_t  retry_flit_i,
    output logic          retry_ready_o,
    output hn_fanout_t    fanout_o,
    input  logic          fanout_ready_i,
    input  hn_snp_done_t  snp_done_i,
    input  hn_gack_t      gack_i,
    output hn_mrd_req_t   mrd_o,
    input  logic          mrd_ready_i,
    input  hn_mem_done_t  mem_done_i,
    input  logic          slot_avail_i,
    input  slot_t         slot_free_i,
    output hn_slot_take_t slot_take_o,
    output hn_buf_rd_t    buf_rd_o,
    input  logic          gnt_credit_ok_i,
    input  logic          mwr_credit_ok_i,
    input  logic          rsp_credit_ok_i,
    output logic          rsp_send_o,
    output logic          rsp_valid_o,
    output hn_rsp_flit_t  rsp_flit_o,
    output hn_err_evt_t   err_o
);

  assign end_o.valid = tb_end_valid;
  assign end_o.trk = tb_end_trk;
  assign restore_o.valid = tb_restore_valid;
  assign restore_o.trk = tb_restore_trk;
  assign retry_ready_o = 1'b1;
  assign fanout_o = '0;
  assign mrd_o = '0;
  assign slot_take_o = '0;
  assign buf_rd_o = '0;
  assign rsp_send_o = 1'b0;
  assign rsp_valid_o = 1'b0;
  assign rsp_flit_o = '0;
  assign err_o = '0;

endmodule
