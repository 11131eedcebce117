// Unit testbench of the home node's ports, registers, line buffers and memory unit.
module amu_hn_periph_tb;
  timeunit 1ns; timeprecision 100ps;

  import amu_hn_pkg::*;

  // Sizes of the small build, so that the parameter registers differ from
  // the package defaults.
  localparam int unsigned TB_SF_SETS = 16;
  localparam int unsigned TB_SF_WAYS = 2;
  localparam int unsigned TB_SF_BANKS = 2;
  localparam int unsigned TB_REQ_TRACKERS = 8;
  localparam int unsigned TB_WB_TRACKERS = 4;
  localparam int unsigned TB_BI_TRACKERS = 2;
  localparam int unsigned TB_WRITE_SLOTS = 4;
  localparam int unsigned TB_RESERVE_SLOTS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 20_000;

  // Expected values written out from the register rules, not read from the package
  localparam logic [31:0] EXPECTED_ID = 32'h484E_0001;
  localparam logic [31:0] EXPECTED_PARAM0 = 32'h0002_0204;
  localparam logic [31:0] EXPECTED_PARAM1 = 32'h0402_0408;
  localparam int unsigned CHANNEL_CREDITS[4] = '{8, 4, 4, 4};  // REQ, WB, SRSP, MRSP

  typedef enum int unsigned {
    CH_REQ,
    CH_WB,
    CH_SRSP,
    CH_MRSP
  } channel_e;

  typedef enum int unsigned {
    OUT_SNP,
    OUT_GNT,
    OUT_RSP,
    OUT_MRD,
    OUT_MWR
  } out_channel_e;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic ports_rst_n = 1'b0;
  logic regs_rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // PORTS DUT
  logic                sweep_done = 1'b0;
  logic                req_valid = 1'b0;
  hn_req_flit_t        req_flit = '0;
  logic                req_credit;
  logic                wb_valid = 1'b0;
  hn_wb_flit_t         wb_flit = '0;
  logic                wb_credit;
  logic                srsp_valid = 1'b0;
  hn_srsp_flit_t       srsp_flit = '0;
  logic                srsp_credit;
  logic                mrsp_valid = 1'b0;
  hn_mrsp_flit_t       mrsp_flit = '0;
  logic                mrsp_credit;
  logic          [4:0] out_credit = '0;
  logic          [4:0] out_send = '0;
  logic          [4:0] out_credit_ok;
  logic                mesh_link_up;
  logic                mem_link_up;
  logic                req_head_valid;
  hn_req_flit_t        req_head;
  logic                req_pop = 1'b0;
  logic                wb_head_valid;
  hn_wb_flit_t         wb_head;
  logic                wb_pop = 1'b0;
  logic                srsp_head_valid;
  hn_srsp_flit_t       srsp_head;
  logic                srsp_pop = 1'b0;
  logic                mrsp_head_valid;
  hn_mrsp_flit_t       mrsp_head;
  logic                mrsp_pop = 1'b0;
  hn_err_evt_t         ports_err;

  amu_hn_ports u_ports (
      .clk_i            (clk),
      .rst_ni           (ports_rst_n),
      .sweep_done_i     (sweep_done),
      .req_valid_i      (req_valid),
      .req_flit_i       (req_flit),
      .req_credit_o     (req_credit),
      .wb_valid_i       (wb_valid),
      .wb_flit_i        (wb_flit),
      .wb_credit_o      (wb_credit),
      .srsp_valid_i     (srsp_valid),
      .srsp_flit_i      (srsp_flit),
      .srsp_credit_o    (srsp_credit),
      .snp_credit_i     (out_credit[OUT_SNP]),
      .gnt_credit_i     (out_credit[OUT_GNT]),
      .rsp_credit_i     (out_credit[OUT_RSP]),
      .mesh_link_up_o   (mesh_link_up),
      .mrd_credit_i     (out_credit[OUT_MRD]),
      .mwr_credit_i     (out_credit[OUT_MWR]),
      .mrsp_valid_i     (mrsp_valid),
      .mrsp_flit_i      (mrsp_flit),
      .mrsp_credit_o    (mrsp_credit),
      .mem_link_up_o    (mem_link_up),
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
      .snp_credit_ok_o  (out_credit_ok[OUT_SNP]),
      .snp_send_i       (out_send[OUT_SNP]),
      .gnt_credit_ok_o  (out_credit_ok[OUT_GNT]),
      .gnt_send_i       (out_send[OUT_GNT]),
      .rsp_credit_ok_o  (out_credit_ok[OUT_RSP]),
      .rsp_send_i       (out_send[OUT_RSP]),
      .mrd_credit_ok_o  (out_credit_ok[OUT_MRD]),
      .mrd_send_i       (out_send[OUT_MRD]),
      .mwr_credit_ok_o  (out_credit_ok[OUT_MWR]),
      .mwr_send_i       (out_send[OUT_MWR]),
      .err_o            (ports_err)
  );

  // REGS DUT
  logic                                released = 1'b0;
  logic        [                 11:0] paddr = '0;
  logic                                psel = 1'b0;
  logic                                penable = 1'b0;
  logic                                pwrite = 1'b0;
  logic        [                 31:0] pwdata = '0;
  logic        [                  3:0] pstrb = '0;
  logic        [                 31:0] prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                regs_sweep_done = 1'b0;
  logic                                busy = 1'b0;
  node_vec_t                           node_mask;
  logic        [RESERVE_TIMEOUT_W-1:0] reserve_timeout;
  hn_err_evt_t [         ERR_SRCS-1:0] err_in = '0;
  hn_cnt_evt_t [                  1:0] cnt_in = '0;
  logic                                irq;

  amu_hn_regs #(
      .SF_SETS      (TB_SF_SETS),
      .SF_WAYS      (TB_SF_WAYS),
      .SF_BANKS     (TB_SF_BANKS),
      .REQ_TRACKERS (TB_REQ_TRACKERS),
      .WB_TRACKERS  (TB_WB_TRACKERS),
      .BI_TRACKERS  (TB_BI_TRACKERS),
      .WRITE_SLOTS  (TB_WRITE_SLOTS),
      .RESERVE_SLOTS(TB_RESERVE_SLOTS)
  ) u_regs (
      .clk_i            (clk),
      .rst_ni           (regs_rst_n),
      .released_i       (released),
      .apb_paddr_i      (paddr),
      .apb_psel_i       (psel),
      .apb_penable_i    (penable),
      .apb_pwrite_i     (pwrite),
      .apb_pwdata_i     (pwdata),
      .apb_pstrb_i      (pstrb),
      .apb_pprot_i      (3'b000),
      .apb_prdata_o     (prdata),
      .apb_pready_o     (pready),
      .apb_pslverr_o    (pslverr),
      .sweep_done_i     (regs_sweep_done),
      .busy_i           (busy),
      .node_mask_o      (node_mask),
      .reserve_timeout_o(reserve_timeout),
      .err_i            (err_in),
      .cnt_i            (cnt_in),
      .irq_o            (irq)
  );

  // DATA AND MEMORY DUTS
  localparam int unsigned TB_TRACKERS = TB_REQ_TRACKERS + TB_WB_TRACKERS + TB_BI_TRACKERS;

  logic         unit_rst_n = 1'b0;
  hn_wb_wr_t    wb_wr = '0;
  hn_buf_wr_t   mem_wr_in = '0;
  logic         mem_wr_ready;
  hn_buf_wr_t   snp_wr = '0;
  logic         snp_wr_ready;
  hn_buf_rd_t   buf_rd = '0;
  logic         gnt_valid;
  hn_gnt_flit_t gnt_flit;
  logic         mwr_valid;
  hn_mwr_flit_t mwr_flit;

  amu_hn_data #(
      .REQ_TRACKERS(TB_REQ_TRACKERS),
      .WB_TRACKERS (TB_WB_TRACKERS),
      .BI_TRACKERS (TB_BI_TRACKERS)
  ) u_data (
      .clk_i         (clk),
      .rst_ni        (unit_rst_n),
      .wb_wr_i       (wb_wr),
      .mem_wr_i      (mem_wr_in),
      .mem_wr_ready_o(mem_wr_ready),
      .snp_wr_i      (snp_wr),
      .snp_wr_ready_o(snp_wr_ready),
      .rd_i          (buf_rd),
      .gnt_valid_o   (gnt_valid),
      .gnt_flit_o    (gnt_flit),
      .mwr_valid_o   (mwr_valid),
      .mwr_flit_o    (mwr_flit)
  );

  hn_mrd_req_t   mrd_req = '0;
  logic          mrd_ready;
  logic          mrd_credit_ok = 1'b0;
  logic          mrd_send;
  logic          mrd_valid;
  hn_mrd_flit_t  mrd_flit;
  logic          slot_avail;
  slot_t         slot_free;
  hn_slot_take_t slot_take = '0;
  logic          mem_head_valid = 1'b0;
  hn_mrsp_flit_t mem_head = '0;
  logic          mem_pop;
  hn_buf_wr_t    mem_wr_out;
  logic          mem_wr_out_ready = 1'b0;
  hn_mem_done_t  mem_done;
  hn_err_evt_t   mem_err;

  amu_hn_mem #(
      .WRITE_SLOTS(TB_WRITE_SLOTS)
  ) u_mem (
      .clk_i            (clk),
      .rst_ni           (unit_rst_n),
      .mrd_i            (mrd_req),
      .mrd_ready_o      (mrd_ready),
      .mrd_credit_ok_i  (mrd_credit_ok),
      .mrd_send_o       (mrd_send),
      .mrd_valid_o      (mrd_valid),
      .mrd_flit_o       (mrd_flit),
      .slot_avail_o     (slot_avail),
      .slot_free_o      (slot_free),
      .slot_take_i      (slot_take),
      .mrsp_head_valid_i(mem_head_valid),
      .mrsp_head_i      (mem_head),
      .mrsp_pop_o       (mem_pop),
      .mem_wr_o         (mem_wr_out),
      .mem_wr_ready_i   (mem_wr_out_ready),
      .mem_done_o       (mem_done),
      .err_o            (mem_err)
  );

  // CHECK HELPERS
  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // Inputs change and outputs are read at the falling edge, half a cycle
  // after the rising edge that made them.
  task automatic tick();
    @(negedge clk);
  endtask

  `include "amu_hn_periph_tb_ports.svh"
  `include "amu_hn_periph_tb_regs.svh"
  `include "amu_hn_periph_tb_mem.svh"

  // MAIN
  initial begin
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("TEST FAILED hn_periph_unit: watchdog after %0d cycles", WATCHDOG_CYCLES);
        $finish;
      end
    join_none

    ports_reset_and_link_up(10);
    ports_channel(CH_REQ);
    ports_channel(CH_WB);
    ports_channel(CH_SRSP);
    ports_channel(CH_MRSP);
    ports_stream(400);
    ports_outbound();
    ports_midway_reset();
    ports_channel(CH_REQ);
    $display("INFO ports checks done with %0d errors", errors);

    regs_reset();
    regs_identity();
    regs_unmapped();
    regs_config();
    regs_errors();
    regs_counters();
    regs_counter_wrap();
    $display("INFO register checks done with %0d errors", errors);

    unit_rst_n = 1'b1;
    data_random(3000);
    mem_mrd();
    mem_slots();
    $display("INFO line buffer and memory checks done with %0d errors", errors);

    if (errors == 0) $display("TEST PASSED hn_periph_unit");
    else $display("TEST FAILED hn_periph_unit: %0d errors", errors);
    $finish;
  end

endmodule
