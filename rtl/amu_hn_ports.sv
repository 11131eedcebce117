// Link-up, credits and front FIFOs of every home node channel.
module amu_hn_ports
  import amu_hn_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          sweep_done_i,
    // MESH INBOUND
    input  logic          req_valid_i,
    input  hn_req_flit_t  req_flit_i,
    output logic          req_credit_o,
    input  logic          wb_valid_i,
    input  hn_wb_flit_t   wb_flit_i,
    output logic          wb_credit_o,
    input  logic          srsp_valid_i,
    input  hn_srsp_flit_t srsp_flit_i,
    output logic          srsp_credit_o,
    // MESH OUTBOUND CREDITS
    input  logic          snp_credit_i,
    input  logic          gnt_credit_i,
    input  logic          rsp_credit_i,
    output logic          mesh_link_up_o,
    // MEMORY
    input  logic          mrd_credit_i,
    input  logic          mwr_credit_i,
    input  logic          mrsp_valid_i,
    input  hn_mrsp_flit_t mrsp_flit_i,
    output logic          mrsp_credit_o,
    output logic          mem_link_up_o,
    // FRONT FIFO HEADS
    output logic          req_head_valid_o,
    output hn_req_flit_t  req_head_o,
    input  logic          req_pop_i,
    output logic          wb_head_valid_o,
    output hn_wb_flit_t   wb_head_o,
    input  logic          wb_pop_i,
    output logic          srsp_head_valid_o,
    output hn_srsp_flit_t srsp_head_o,
    input  logic          srsp_pop_i,
    output logic          mrsp_head_valid_o,
    output hn_mrsp_flit_t mrsp_head_o,
    input  logic          mrsp_pop_i,
    // OUTBOUND CREDIT COUNTERS
    output logic          snp_credit_ok_o,
    input  logic          snp_send_i,
    output logic          gnt_credit_ok_o,
    input  logic          gnt_send_i,
    output logic          rsp_credit_ok_o,
    input  logic          rsp_send_i,
    output logic          mrd_credit_ok_o,
    input  logic          mrd_send_i,
    output logic          mwr_credit_ok_o,
    input  logic          mwr_send_i,
    output hn_err_evt_t   err_o
);

  `include "amu_assert.svh"

  // LINK-UP
  // Both links rise together in the cycle after the sweep has ended and stay
  // up until the next reset.
  logic link_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
    end else if (sweep_done_i) begin
      link_up_q <= 1'b1;
    end
  end

  assign mesh_link_up_o = link_up_q;
  assign mem_link_up_o  = link_up_q;

  // INBOUND CHANNELS
  logic req_drop;
  logic wb_drop;
  logic srsp_drop;
  logic mrsp_drop;

  amu_hn_inbound #(
      .DEPTH(REQ_CREDITS),
      .T    (hn_req_flit_t)
  ) u_req (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_q),
      .valid_i     (req_valid_i),
      .flit_i      (req_flit_i),
      .credit_o    (req_credit_o),
      .drop_o      (req_drop),
      .head_valid_o(req_head_valid_o),
      .head_o      (req_head_o),
      .pop_i       (req_pop_i)
  );

  amu_hn_inbound #(
      .DEPTH(WB_CREDITS),
      .T    (hn_wb_flit_t)
  ) u_wb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_q),
      .valid_i     (wb_valid_i),
      .flit_i      (wb_flit_i),
      .credit_o    (wb_credit_o),
      .drop_o      (wb_drop),
      .head_valid_o(wb_head_valid_o),
      .head_o      (wb_head_o),
      .pop_i       (wb_pop_i)
  );

  amu_hn_inbound #(
      .DEPTH(SRSP_CREDITS),
      .T    (hn_srsp_flit_t)
  ) u_srsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_q),
      .valid_i     (srsp_valid_i),
      .flit_i      (srsp_flit_i),
      .credit_o    (srsp_credit_o),
      .drop_o      (srsp_drop),
      .head_valid_o(srsp_head_valid_o),
      .head_o      (srsp_head_o),
      .pop_i       (srsp_pop_i)
  );

  amu_hn_inbound #(
      .DEPTH(MRSP_CREDITS),
      .T    (hn_mrsp_flit_t)
  ) u_mrsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_q),
      .valid_i     (mrsp_valid_i),
      .flit_i      (mrsp_flit_i),
      .credit_o    (mrsp_credit_o),
      .drop_o      (mrsp_drop),
      .head_valid_o(mrsp_head_valid_o),
      .head_o      (mrsp_head_o),
      .pop_i       (mrsp_pop_i)
  );

  // OUTBOUND CREDITS
  amu_hn_credit u_snp_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up_q),
      .credit_i   (snp_credit_i),
      .send_i     (snp_send_i),
      .credit_ok_o(snp_credit_ok_o)
  );

  amu_hn_credit u_gnt_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up_q),
      .credit_i   (gnt_credit_i),
      .send_i     (gnt_send_i),
      .credit_ok_o(gnt_credit_ok_o)
  );

  amu_hn_credit u_rsp_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up_q),
      .credit_i   (rsp_credit_i),
      .send_i     (rsp_send_i),
      .credit_ok_o(rsp_credit_ok_o)
  );

  amu_hn_credit u_mrd_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up_q),
      .credit_i   (mrd_credit_i),
      .send_i     (mrd_send_i),
      .credit_ok_o(mrd_credit_ok_o)
  );

  amu_hn_credit u_mwr_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up_q),
      .credit_i   (mwr_credit_i),
      .send_i     (mwr_send_i),
      .credit_ok_o(mwr_credit_ok_o)
  );

  // DROPPED FLIT ERROR
  // Drops on several channels in one cycle set one PROTOCOL event, which
  // names the first of REQ, WB and SRSP that was dropped. MRSP flits carry no
  // node or line, so those fields stay zero for them.
  hn_err_evt_t err_d;
  hn_err_evt_t err_q;

  always_comb begin
    err_d = '0;
    if (req_drop || wb_drop || srsp_drop || mrsp_drop) begin
      err_d.bits[ERR_BIT_PROTOCOL] = 1'b1;
    end
    if (req_drop) begin
      err_d.node      = req_flit_i.node;
      err_d.id        = req_flit_i.id;
      err_d.op        = hn_op_e'({2'b00, req_flit_i.opcode});
      err_d.line_addr = req_flit_i.line_addr;
    end else if (wb_drop) begin
      err_d.node      = wb_flit_i.node;
      err_d.id        = wb_flit_i.id;
      err_d.op        = hn_op_e'({2'b01, wb_flit_i.kind});
      err_d.line_addr = wb_flit_i.line_addr;
    end else if (srsp_drop) begin
      err_d.node      = srsp_flit_i.node;
      err_d.id        = srsp_flit_i.id;
      err_d.op        = OP_SRSP;
      err_d.line_addr = srsp_flit_i.line_addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(SweepDoneKnown, sweep_done_i)
  `AMU_ASSERT(LinkUpStays, link_up_q |=> link_up_q)
  `AMU_ASSERT(LinkUpAfterSweep, $rose(link_up_q) |-> $past(sweep_done_i))
  `AMU_ASSERT(NoCreditBeforeLinkUp,
              !link_up_q |-> !(req_credit_o || wb_credit_o || srsp_credit_o || mrsp_credit_o))
  `AMU_ASSERT(ErrOnlyProtocol, err_o.bits == '0 || err_o.bits == err_bits_t'(1 << ERR_BIT_PROTOCOL))
  `AMU_ASSERT_KNOWN(LinkUpKnown, link_up_q)
  `AMU_ASSERT_KNOWN(ErrKnown, err_o)

  `AMU_COVER(DropBeforeLinkUp, !link_up_q && (req_drop || wb_drop || srsp_drop || mrsp_drop))
  `AMU_COVER(TwoDropsInCycle, 3'(req_drop) + 3'(wb_drop) + 3'(srsp_drop) + 3'(mrsp_drop) > 3'd1)

endmodule
