// RSP sender that shares the channel between ingress Retries and the WB trackers' answers.
module amu_hn_flow_rsp
  import amu_hn_pkg::*;
#(
    // The top-level sizes shadow the package defaults on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned REQ_TRACKERS = amu_hn_pkg::REQ_TRACKERS,
    parameter int unsigned WB_TRACKERS  = amu_hn_pkg::WB_TRACKERS,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned WB_INDEX_W   = (WB_TRACKERS > 1) ? $clog2(WB_TRACKERS) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic retry_valid_i,
    input hn_rsp_flit_t retry_flit_i,
    output logic retry_ready_o,
    input logic [WB_TRACKERS-1:0] answer_i,  // WbAck or Comp owed, registered
    input hn_rec_t wb_rec_i[WB_TRACKERS],
    input logic rsp_credit_ok_i,
    output logic rsp_send_o,
    output logic rsp_valid_o,
    output hn_rsp_flit_t rsp_flit_o,
    output logic sent_o,  // a WB tracker's answer was sent
    output trk_t sent_trk_o
);

  `include "amu_assert.svh"

  logic                          answer_valid;
  logic         [WB_INDEX_W-1:0] answer_index;
  logic                          answer_send;
  logic                          retry_send;
  logic                          retry_first_q;
  hn_rsp_flit_t                  answer_flit;

  // PICK
  /* verilator lint_off PINCONNECTEMPTY */
  amu_hn_flow_pick #(
      .WIDTH  (WB_TRACKERS),
      .INDEX_W(WB_INDEX_W)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(answer_i),
      .taken_i  (answer_send),
      .valid_o  (answer_valid),
      .onehot_o (),
      .index_o  (answer_index)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    answer_flit.node = wb_rec_i[answer_index].node;
    answer_flit.id   = wb_rec_i[answer_index].id;
    answer_flit.kind = (wb_rec_i[answer_index].op == OP_WRITE_UNIQUE) ? RSP_COMP : RSP_WB_ACK;
  end

  // ARBITRATION
  // Retries and answers take turns when both wait.
  assign retry_ready_o = rsp_credit_ok_i && (!answer_valid || retry_first_q);
  assign retry_send    = retry_valid_i && retry_ready_o;
  assign answer_send   = rsp_credit_ok_i && answer_valid && !retry_send;
  assign rsp_send_o    = retry_send || answer_send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_first_q <= 1'b0;
    end else if (retry_send) begin
      retry_first_q <= 1'b0;
    end else if (answer_send) begin
      retry_first_q <= 1'b1;
    end
  end

  assign sent_o     = answer_send;
  assign sent_trk_o = trk_t'(REQ_TRACKERS) + trk_t'(answer_index);

  // RSP REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= rsp_send_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_send_o) begin
      rsp_flit_o <= retry_send ? retry_flit_i : answer_flit;
    end
  end

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(RetryValidKnown, retry_valid_i)
  `AMU_ASSERT_KNOWN(CreditKnown, rsp_credit_ok_i)
  `AMU_ASSERT_KNOWN(AnswerKnown, answer_i)
  `AMU_ASSERT(SendNeedsCredit, rsp_send_o |-> rsp_credit_ok_i)
  `AMU_ASSERT(OneSender, !(retry_send && answer_send))
  `AMU_ASSERT(RetryIsRetry, retry_valid_i |-> retry_flit_i.kind == RSP_RETRY)
  `AMU_ASSERT(RetryHeld, retry_valid_i && !retry_ready_o |=> retry_valid_i && $stable(retry_flit_i))
  `AMU_ASSERT(FlitKnown, rsp_valid_o |-> !$isunknown(rsp_flit_o))

  `AMU_COVER(RetryAndAnswerMeet, retry_valid_i && answer_valid && rsp_credit_ok_i)
  `AMU_COVER(CompSent, answer_send && answer_flit.kind == RSP_COMP)

endmodule
