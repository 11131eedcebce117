module amu_hn_tb
  import amu_hn_pkg::*;
  import amu_hn_tb_pkg::*;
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
);
  timeunit 1ns; timeprecision 100ps;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT PORTS
  logic                         req_valid;
  hn_req_flit_t                 req_flit;
  logic                         req_credit;
  logic                         wb_valid;
  hn_wb_flit_t                  wb_flit;
  logic                         wb_credit;
  logic                         srsp_valid;
  hn_srsp_flit_t                srsp_flit;
  logic                         srsp_credit;
  logic                         snp_valid;
  hn_snp_flit_t                 snp_flit;
  logic                         snp_credit;
  logic                         gnt_valid;
  hn_gnt_flit_t                 gnt_flit;
  logic                         gnt_credit;
  logic                         rsp_valid;
  hn_rsp_flit_t                 rsp_flit;
  logic                         rsp_credit;
  logic                         mesh_link_up;
  logic                         mrd_valid;
  hn_mrd_flit_t                 mrd_flit;
  logic                         mrd_credit;
  logic                         mwr_valid;
  hn_mwr_flit_t                 mwr_flit;
  logic                         mwr_credit;
  logic                         mrsp_valid;
  hn_mrsp_flit_t                mrsp_flit;
  logic                         mrsp_credit;
  logic                         mem_link_up;
  logic        [APB_ADDR_W-1:0] apb_paddr;
  logic                         apb_psel;
  logic                         apb_penable;
  logic                         apb_pwrite;
  logic        [APB_DATA_W-1:0] apb_pwdata;
  logic        [           3:0] apb_pstrb;
  logic        [           2:0] apb_pprot;
  logic        [APB_DATA_W-1:0] apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  logic                         irq;

  amu_hn_top #(
      .SF_SETS      (SF_SETS),
      .SF_WAYS      (SF_WAYS),
      .SF_BANKS     (SF_BANKS),
      .REQ_TRACKERS (REQ_TRACKERS),
      .WB_TRACKERS  (WB_TRACKERS),
      .BI_TRACKERS  (BI_TRACKERS),
      .WRITE_SLOTS  (WRITE_SLOTS),
      .RESERVE_SLOTS(RESERVE_SLOTS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_valid_i   (req_valid),
      .req_flit_i    (req_flit),
      .req_credit_o  (req_credit),
      .wb_valid_i    (wb_valid),
      .wb_flit_i     (wb_flit),
      .wb_credit_o   (wb_credit),
      .srsp_valid_i  (srsp_valid),
      .srsp_flit_i   (srsp_flit),
      .srsp_credit_o (srsp_credit),
      .snp_valid_o   (snp_valid),
      .snp_flit_o    (snp_flit),
      .snp_credit_i  (snp_credit),
      .gnt_valid_o   (gnt_valid),
      .gnt_flit_o    (gnt_flit),
      .gnt_credit_i  (gnt_credit),
      .rsp_valid_o   (rsp_valid),
      .rsp_flit_o    (rsp_flit),
      .rsp_credit_i  (rsp_credit),
      .mesh_link_up_o(mesh_link_up),
      .mrd_valid_o   (mrd_valid),
      .mrd_flit_o    (mrd_flit),
      .mrd_credit_i  (mrd_credit),
      .mwr_valid_o   (mwr_valid),
      .mwr_flit_o    (mwr_flit),
      .mwr_credit_i  (mwr_credit),
      .mrsp_valid_i  (mrsp_valid),
      .mrsp_flit_i   (mrsp_flit),
      .mrsp_credit_o (mrsp_credit),
      .mem_link_up_o (mem_link_up),
      .apb_paddr_i   (apb_paddr),
      .apb_psel_i    (apb_psel),
      .apb_penable_i (apb_penable),
      .apb_pwrite_i  (apb_pwrite),
      .apb_pwdata_i  (apb_pwdata),
      .apb_pstrb_i   (apb_pstrb),
      .apb_pprot_i   (apb_pprot),
      .apb_prdata_o  (apb_prdata),
      .apb_pready_o  (apb_pready),
      .apb_pslverr_o (apb_pslverr),
      .irq_o         (irq)
  );

  // PORT PROPERTIES
  `include "amu_assert.svh"

  `AMU_ASSERT(snp_known_a, !$isunknown(snp_valid), clk, rst_n)
  `AMU_ASSERT(gnt_known_a, !$isunknown(gnt_valid), clk, rst_n)
  `AMU_ASSERT(rsp_known_a, !$isunknown(rsp_valid), clk, rst_n)
  `AMU_ASSERT(mrd_known_a, !$isunknown(mrd_valid), clk, rst_n)
  `AMU_ASSERT(mwr_known_a, !$isunknown(mwr_valid), clk, rst_n)
  `AMU_ASSERT(credits_known_a, !$isunknown({req_credit, wb_credit, srsp_credit, mrsp_credit}), clk, rst_n)
  `AMU_ASSERT(links_together_a, mesh_link_up == mem_link_up, clk, rst_n)
  `AMU_ASSERT(link_stays_up_a, $past(mesh_link_up) |-> mesh_link_up, clk, rst_n)
  `AMU_ASSERT(no_valid_before_link_a, !mesh_link_up |-> !(snp_valid || gnt_valid || rsp_valid), clk, rst_n)
  `AMU_ASSERT(no_memory_before_link_a, !mem_link_up |-> !(mrd_valid || mwr_valid), clk, rst_n)
  `AMU_ASSERT(pready_after_link_a, apb_pready |-> mesh_link_up, clk, rst_n)
  `AMU_ASSERT(grant_error_invalid_a, gnt_valid && gnt_flit.error |-> gnt_flit.state == GNT_INVALID, clk, rst_n)
  `AMU_ASSERT(rsp_kind_legal_a, rsp_valid |-> rsp_flit.kind inside {RSP_RETRY, RSP_WB_ACK, RSP_COMP}, clk, rst_n)
  `AMU_ASSERT(gnt_state_legal_a, gnt_valid |-> gnt_flit.state inside {GNT_INVALID, GNT_SHARED, GNT_UNIQUE}, clk,
              rst_n)

  // ENVIRONMENT
  hn_env   env;
  hn_tests tests;

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "hn_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    test_name = name;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    data_salt = mix64(64'(seed));
    env = new(SF_SETS, SF_WAYS, SF_BANKS, REQ_TRACKERS, WB_TRACKERS, BI_TRACKERS, WRITE_SLOTS,
              RESERVE_SLOTS, seed);
    tests = new(env);
    $display("INFO test %s seed %0d SF_SETS %0d SF_WAYS %0d SF_BANKS %0d REQ_TRACKERS %0d WB_TRACKERS %0d",
             name, seed, SF_SETS, SF_WAYS, SF_BANKS, REQ_TRACKERS, WB_TRACKERS);
    $display("INFO BI_TRACKERS %0d WRITE_SLOTS %0d RESERVE_SLOTS %0d", BI_TRACKERS, WRITE_SLOTS,
             RESERVE_SLOTS);
    // Reset falls after time zero, so that the asynchronous reset sees an edge
    #1;
    drive_inputs();
    fork
      cycle_loop();
    join_none
    tests.run(name);
    tb_pass();
  end

  // CYCLE LOOP
  task automatic cycle_loop();
    forever begin
      @(posedge clk);
      #1;
      env.early_wb_credit = wb_credit;
      env.drive();
      drive_inputs();
      @(negedge clk);
      sample_outputs();
      env.sample();
      ->env.tick;
    end
  endtask

  function automatic void drive_inputs();
    rst_n = env.rst_n;
    req_valid = env.i_req_valid;
    req_flit = env.i_req_flit;
    wb_valid = env.i_wb_valid;
    wb_flit = env.i_wb_flit;
    srsp_valid = env.i_srsp_valid;
    srsp_flit = env.i_srsp_flit;
    snp_credit = env.i_snp_credit;
    gnt_credit = env.i_gnt_credit;
    rsp_credit = env.i_rsp_credit;
    mrd_credit = env.i_mrd_credit;
    mwr_credit = env.i_mwr_credit;
    mrsp_valid = env.i_mrsp_valid;
    mrsp_flit = env.i_mrsp_flit;
    apb_paddr = env.apb.paddr;
    apb_psel = env.apb.psel;
    apb_penable = env.apb.penable;
    apb_pwrite = env.apb.pwrite;
    apb_pwdata = env.apb.pwdata;
    apb_pstrb = env.apb.pstrb;
    apb_pprot = env.apb.pprot;
    if (!env.rst_n && env.garbage) begin
      apb_psel = chance(50);
      apb_penable = chance(50);
      apb_pwrite = 1'b1;
      apb_paddr = chance(50) ? HN_REG_ERR_IRQ_EN : HN_REG_RESERVE_TIMEOUT;
      apb_pwdata = $urandom();
    end
  endfunction

  function automatic void sample_outputs();
    env.o_req_credit = req_credit;
    env.o_wb_credit = wb_credit;
    env.o_srsp_credit = srsp_credit;
    env.o_snp_valid = snp_valid;
    env.o_snp_flit = snp_flit;
    env.o_gnt_valid = gnt_valid;
    env.o_gnt_flit = gnt_flit;
    env.o_rsp_valid = rsp_valid;
    env.o_rsp_flit = rsp_flit;
    env.o_mesh_link_up = mesh_link_up;
    env.o_mrd_valid = mrd_valid;
    env.o_mrd_flit = mrd_flit;
    env.o_mwr_valid = mwr_valid;
    env.o_mwr_flit = mwr_flit;
    env.o_mrsp_credit = mrsp_credit;
    env.o_mem_link_up = mem_link_up;
    env.o_apb_prdata = apb_prdata;
    env.o_apb_pready = apb_pready;
    env.o_apb_pslverr = apb_pslverr;
    env.o_irq = irq;
  endfunction

endmodule
