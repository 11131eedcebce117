// System testbench of Tresco-AMU and the home node on one mesh with core and memory models.
module amu_sys_tb
  import amu_hn_pkg::*;
  import amu_sys_tb_pkg::*;
#(
    parameter int unsigned SF_SETS = 16,
    parameter int unsigned SF_WAYS = 2,
    parameter int unsigned SF_BANKS = 2,
    parameter int unsigned REQ_TRACKERS = 8,
    parameter int unsigned WB_TRACKERS = 4,
    parameter int unsigned BI_TRACKERS = 2,
    parameter int unsigned WRITE_SLOTS = 4,
    parameter int unsigned RESERVE_SLOTS = 4,
    parameter int unsigned AMU_LINES = amu_pkg::LINES,
    parameter int unsigned AMU_EVICT_LOW_WATER = amu_pkg::EVICT_LOW_WATER
);
  timeunit 1ns; timeprecision 100ps;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // AMU PORTS
  logic                                fab_req_valid;
  amu_pkg::amu_req_flit_t              fab_req_flit;
  logic                                fab_req_credit;
  logic                                fab_rsp_valid;
  amu_pkg::amu_rsp_flit_t              fab_rsp_flit;
  logic                                fab_rsp_credit;
  logic                                fab_link_up;
  logic                                home_req_valid;
  amu_pkg::amu_home_req_flit_t         home_req_flit;
  logic                                home_req_credit;
  logic                                home_wb_valid;
  amu_pkg::amu_home_wb_flit_t          home_wb_flit;
  logic                                home_wb_credit;
  logic                                home_srsp_valid;
  amu_pkg::amu_home_srsp_flit_t        home_srsp_flit;
  logic                                home_srsp_credit;
  logic                                home_gnt_valid;
  amu_pkg::amu_home_gnt_flit_t         home_gnt_flit;
  logic                                home_gnt_credit;
  logic                                home_rsp_valid;
  amu_pkg::amu_home_rsp_flit_t         home_rsp_flit;
  logic                                home_rsp_credit;
  logic                                home_snp_valid;
  amu_pkg::amu_home_snp_flit_t         home_snp_flit;
  logic                                home_snp_credit;
  logic                                home_link_up;
  logic                         [11:0] amu_paddr;
  logic                                amu_psel;
  logic                                amu_penable;
  logic                                amu_pwrite;
  logic                         [31:0] amu_pwdata;
  logic                         [31:0] amu_prdata;
  logic                                amu_pready;
  logic                                amu_pslverr;
  logic                                amu_irq;

  // HOME NODE PORTS
  logic                                req_valid;
  hn_req_flit_t                        req_flit;
  logic                                req_credit;
  logic                                wb_valid;
  hn_wb_flit_t                         wb_flit;
  logic                                wb_credit;
  logic                                srsp_valid;
  hn_srsp_flit_t                       srsp_flit;
  logic                                srsp_credit;
  logic                                snp_valid;
  hn_snp_flit_t                        snp_flit;
  logic                                snp_credit;
  logic                                gnt_valid;
  hn_gnt_flit_t                        gnt_flit;
  logic                                gnt_credit;
  logic                                rsp_valid;
  hn_rsp_flit_t                        rsp_flit;
  logic                                rsp_credit;
  logic                                mesh_link_up;
  logic                                mrd_valid;
  hn_mrd_flit_t                        mrd_flit;
  logic                                mrd_credit;
  logic                                mwr_valid;
  hn_mwr_flit_t                        mwr_flit;
  logic                                mwr_credit;
  logic                                mrsp_valid;
  hn_mrsp_flit_t                       mrsp_flit;
  logic                                mrsp_credit;
  logic                                mem_link_up;
  logic                         [11:0] hn_paddr;
  logic                                hn_psel;
  logic                                hn_penable;
  logic                                hn_pwrite;
  logic                         [31:0] hn_pwdata;
  logic                         [31:0] hn_prdata;
  logic                                hn_pready;
  logic                                hn_pslverr;
  logic                                hn_irq;

  amu_top #(
      .FP_EN          (1'b1),
      .SYNC_EN        (1'b1),
      .LINES          (AMU_LINES),
      .EVICT_LOW_WATER(AMU_EVICT_LOW_WATER)
  ) u_amu (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .fab_req_valid_i   (fab_req_valid),
      .fab_req_flit_i    (fab_req_flit),
      .fab_req_credit_o  (fab_req_credit),
      .fab_rsp_valid_o   (fab_rsp_valid),
      .fab_rsp_flit_o    (fab_rsp_flit),
      .fab_rsp_credit_i  (fab_rsp_credit),
      .fab_link_up_o     (fab_link_up),
      .home_req_valid_o  (home_req_valid),
      .home_req_flit_o   (home_req_flit),
      .home_req_credit_i (home_req_credit),
      .home_wb_valid_o   (home_wb_valid),
      .home_wb_flit_o    (home_wb_flit),
      .home_wb_credit_i  (home_wb_credit),
      .home_srsp_valid_o (home_srsp_valid),
      .home_srsp_flit_o  (home_srsp_flit),
      .home_srsp_credit_i(home_srsp_credit),
      .home_gnt_valid_i  (home_gnt_valid),
      .home_gnt_flit_i   (home_gnt_flit),
      .home_gnt_credit_o (home_gnt_credit),
      .home_rsp_valid_i  (home_rsp_valid),
      .home_rsp_flit_i   (home_rsp_flit),
      .home_rsp_credit_o (home_rsp_credit),
      .home_snp_valid_i  (home_snp_valid),
      .home_snp_flit_i   (home_snp_flit),
      .home_snp_credit_o (home_snp_credit),
      .home_link_up_o    (home_link_up),
      .apb_paddr_i       (amu_paddr),
      .apb_psel_i        (amu_psel),
      .apb_penable_i     (amu_penable),
      .apb_pwrite_i      (amu_pwrite),
      .apb_pwdata_i      (amu_pwdata),
      .apb_pstrb_i       (4'hF),
      .apb_pprot_i       (3'b000),
      .apb_prdata_o      (amu_prdata),
      .apb_pready_o      (amu_pready),
      .apb_pslverr_o     (amu_pslverr),
      .irq_o             (amu_irq)
  );

  amu_hn_top #(
      .SF_SETS      (SF_SETS),
      .SF_WAYS      (SF_WAYS),
      .SF_BANKS     (SF_BANKS),
      .REQ_TRACKERS (REQ_TRACKERS),
      .WB_TRACKERS  (WB_TRACKERS),
      .BI_TRACKERS  (BI_TRACKERS),
      .WRITE_SLOTS  (WRITE_SLOTS),
      .RESERVE_SLOTS(RESERVE_SLOTS)
  ) u_hn (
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
      .apb_paddr_i   (hn_paddr),
      .apb_psel_i    (hn_psel),
      .apb_penable_i (hn_penable),
      .apb_pwrite_i  (hn_pwrite),
      .apb_pwdata_i  (hn_pwdata),
      .apb_pstrb_i   (4'hF),
      .apb_pprot_i   (3'b000),
      .apb_prdata_o  (hn_prdata),
      .apb_pready_o  (hn_pready),
      .apb_pslverr_o (hn_pslverr),
      .irq_o         (hn_irq)
  );

  // PORT PROPERTIES
  `include "amu_assert.svh"

  `AMU_ASSERT(amu_valids_known_a, !$isunknown({fab_rsp_valid, home_req_valid, home_wb_valid,
                                               home_srsp_valid}), clk, rst_n)
  `AMU_ASSERT(hn_valids_known_a, !$isunknown
              ({snp_valid, gnt_valid, rsp_valid, mrd_valid, mwr_valid}), clk, rst_n)
  `AMU_ASSERT(credits_known_a, !$isunknown({fab_req_credit, home_gnt_credit, home_rsp_credit,
                                            home_snp_credit, req_credit, wb_credit, srsp_credit,
                                            mrsp_credit}), clk, rst_n)

  // ENVIRONMENT
  sys_env   env;
  sys_tests tests;

  initial begin
    string name;
    int unsigned seed;
    int unsigned limit;
    if (!$value$plusargs("TEST=%s", name)) name = "sys_shared_lines";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    test_name = name;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    data_salt = mix64(64'(seed));
    env = new(REQ_TRACKERS + WB_TRACKERS + BI_TRACKERS, WRITE_SLOTS);
    if ($value$plusargs("MAX_CYCLES=%d", limit)) env.max_cycles = limit;
    tests = new(env);
    $display(
        "INFO test %s seed %0d SF_SETS %0d SF_WAYS %0d SF_BANKS %0d REQ_TRACKERS %0d AMU LINES %0d EVICT_LOW_WATER %0d",
        name, seed, SF_SETS, SF_WAYS, SF_BANKS, REQ_TRACKERS, AMU_LINES, AMU_EVICT_LOW_WATER);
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
    fab_req_valid = env.fabric.req_valid;
    fab_req_flit = env.fabric.req_flit;
    fab_rsp_credit = env.fabric.rsp_credit;
    home_req_credit = env.mesh.amu_req_credit;
    home_wb_credit = env.mesh.amu_wb_credit;
    home_srsp_credit = env.mesh.amu_srsp_credit;
    home_gnt_valid = env.mesh.amu_gnt_valid;
    home_gnt_flit = env.mesh.amu_gnt_flit;
    home_rsp_valid = env.mesh.amu_rsp_valid;
    home_rsp_flit = env.mesh.amu_rsp_flit;
    home_snp_valid = env.mesh.amu_snp_valid;
    home_snp_flit = env.mesh.amu_snp_flit;
    req_valid = env.mesh.hn_req_valid;
    req_flit = env.mesh.hn_req_flit;
    wb_valid = env.mesh.hn_wb_valid;
    wb_flit = env.mesh.hn_wb_flit;
    srsp_valid = env.mesh.hn_srsp_valid;
    srsp_flit = env.mesh.hn_srsp_flit;
    snp_credit = env.mesh.hn_snp_credit;
    gnt_credit = env.mesh.hn_gnt_credit;
    rsp_credit = env.mesh.hn_rsp_credit;
    mrd_credit = env.mem.mrd_credit;
    mwr_credit = env.mem.mwr_credit;
    mrsp_valid = env.mem.mrsp_valid;
    mrsp_flit = env.mem.mrsp_flit;
    amu_paddr = env.amu_apb.paddr;
    amu_psel = env.amu_apb.psel;
    amu_penable = env.amu_apb.penable;
    amu_pwrite = env.amu_apb.pwrite;
    amu_pwdata = env.amu_apb.pwdata;
    hn_paddr = env.hn_apb.paddr;
    hn_psel = env.hn_apb.psel;
    hn_penable = env.hn_apb.penable;
    hn_pwrite = env.hn_apb.pwrite;
    hn_pwdata = env.hn_apb.pwdata;
  endfunction

  function automatic void sample_outputs();
    env.o_fab_req_credit = fab_req_credit;
    env.o_fab_rsp_valid = fab_rsp_valid;
    env.o_fab_rsp_flit = fab_rsp_flit;
    env.o_fab_link_up = fab_link_up;
    env.o_home_req_valid = home_req_valid;
    env.o_home_req_flit = home_req_flit;
    env.o_home_wb_valid = home_wb_valid;
    env.o_home_wb_flit = home_wb_flit;
    env.o_home_srsp_valid = home_srsp_valid;
    env.o_home_srsp_flit = home_srsp_flit;
    env.o_home_gnt_credit = home_gnt_credit;
    env.o_home_rsp_credit = home_rsp_credit;
    env.o_home_snp_credit = home_snp_credit;
    env.o_home_link_up = home_link_up;
    env.o_amu_prdata = amu_prdata;
    env.o_amu_pready = amu_pready;
    env.o_amu_pslverr = amu_pslverr;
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
    env.o_hn_prdata = hn_prdata;
    env.o_hn_pready = hn_pready;
    env.o_hn_pslverr = hn_pslverr;
    env.o_hn_irq = hn_irq;
  endfunction

endmodule
