// Top-level testbench of the atomic unit.
module amu_tb
  import amu_pkg::*;
  import amu_tb_pkg::*;
#(
    parameter bit FP_EN = 1'b1,
    parameter bit SYNC_EN = 1'b1,
    parameter int unsigned LINES = amu_pkg::LINES,
    parameter int unsigned ENTRIES = amu_pkg::ENTRIES,
    parameter int unsigned FETCH_SLOTS = amu_pkg::FETCH_SLOTS,
    parameter int unsigned WB_IDS = amu_pkg::WB_IDS,
    parameter int unsigned EVICT_LOW_WATER = amu_pkg::EVICT_LOW_WATER,
    parameter int unsigned BARRIERS = amu_pkg::BARRIERS,
    parameter int unsigned MONITOR_KEYS = amu_pkg::MONITOR_KEYS,
    parameter int unsigned FILL_BUFS = amu_pkg::FILL_BUFS
);
  timeunit 1ns; timeprecision 100ps;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT PORTS
  logic                                 fab_req_valid;
  amu_req_flit_t                        fab_req_flit;
  logic                                 fab_req_credit;
  logic                                 fab_rsp_valid;
  amu_rsp_flit_t                        fab_rsp_flit;
  logic                                 fab_rsp_credit;
  logic                                 fab_link_up;
  logic                                 home_req_valid;
  amu_home_req_flit_t                   home_req_flit;
  logic                                 home_req_credit;
  logic                                 home_wb_valid;
  amu_home_wb_flit_t                    home_wb_flit;
  logic                                 home_wb_credit;
  logic                                 home_srsp_valid;
  amu_home_srsp_flit_t                  home_srsp_flit;
  logic                                 home_srsp_credit;
  logic                                 home_gnt_valid;
  amu_home_gnt_flit_t                   home_gnt_flit;
  logic                                 home_gnt_credit;
  logic                                 home_rsp_valid;
  amu_home_rsp_flit_t                   home_rsp_flit;
  logic                                 home_rsp_credit;
  logic                                 home_snp_valid;
  amu_home_snp_flit_t                   home_snp_flit;
  logic                                 home_snp_credit;
  logic                                 home_link_up;
  logic                [APB_ADDR_W-1:0] apb_paddr;
  logic                                 apb_psel;
  logic                                 apb_penable;
  logic                                 apb_pwrite;
  logic                [APB_DATA_W-1:0] apb_pwdata;
  logic                [           3:0] apb_pstrb;
  logic                [           2:0] apb_pprot;
  logic                [APB_DATA_W-1:0] apb_prdata;
  logic                                 apb_pready;
  logic                                 apb_pslverr;
  logic                                 irq;

  amu_top #(
      .FP_EN          (FP_EN),
      .SYNC_EN        (SYNC_EN),
      .LINES          (LINES),
      .ENTRIES        (ENTRIES),
      .FETCH_SLOTS    (FETCH_SLOTS),
      .WB_IDS         (WB_IDS),
      .EVICT_LOW_WATER(EVICT_LOW_WATER),
      .BARRIERS       (BARRIERS),
      .MONITOR_KEYS   (MONITOR_KEYS),
      .FILL_BUFS      (FILL_BUFS)
  ) u_dut (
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
      .apb_paddr_i       (apb_paddr),
      .apb_psel_i        (apb_psel),
      .apb_penable_i     (apb_penable),
      .apb_pwrite_i      (apb_pwrite),
      .apb_pwdata_i      (apb_pwdata),
      .apb_pstrb_i       (apb_pstrb),
      .apb_pprot_i       (apb_pprot),
      .apb_prdata_o      (apb_prdata),
      .apb_pready_o      (apb_pready),
      .apb_pslverr_o     (apb_pslverr),
      .irq_o             (irq)
  );

  // ENVIRONMENT
  amu_tb_cfg   cfg;
  amu_tb_env   env;
  amu_tb_tests tests;

  initial begin
    string name;
    int unsigned seed;
    int unsigned rule;
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    test_name = name;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    cfg = new();
    cfg.seed = seed;
    cfg.fp_en = FP_EN;
    cfg.sync_en = SYNC_EN;
    cfg.lines = LINES;
    cfg.entries = ENTRIES;
    cfg.fetch_slots = FETCH_SLOTS;
    cfg.wb_ids = WB_IDS;
    cfg.evict_low_water = EVICT_LOW_WATER;
    cfg.barriers = BARRIERS;
    cfg.monitor_keys = MONITOR_KEYS;
    cfg.gnt_credits = FILL_BUFS;
    env = new(cfg);
    // +PROGRESS_RULE=0 looks past the forward-progress rule while a failure is reduced
    if ($value$plusargs("PROGRESS_RULE=%d", rule)) env.model.progress_rule = rule != 0;
    tests = new(env);
    $display(
        "INFO test %s seed %0d LINES %0d ENTRIES %0d FETCH_SLOTS %0d WB_IDS %0d FILL_BUFS %0d BARRIERS %0d MONITOR_KEYS %0d FP_EN %0d SYNC_EN %0d",
        name, seed, LINES, ENTRIES, FETCH_SLOTS, WB_IDS, FILL_BUFS, BARRIERS, MONITOR_KEYS, FP_EN, SYNC_EN);
    // Reset falls after time zero, so the asynchronous reset sees an edge
    // and the flops leave their random power-up state before the first clock.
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
      // credit output as it stands before this cycle's inputs are driven
      env.early_fab_req_credit = fab_req_credit;
      env.home.early_gnt_credit = home_gnt_credit;
      env.home.early_rsp_credit = home_rsp_credit;
      env.home.early_snp_credit = home_snp_credit;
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
    fab_req_valid = env.i_fab_req_valid;
    fab_req_flit = env.i_fab_req_flit;
    fab_rsp_credit = env.i_fab_rsp_credit;
    home_req_credit = env.i_home_req_credit;
    home_wb_credit = env.i_home_wb_credit;
    home_srsp_credit = env.i_home_srsp_credit;
    home_gnt_valid = env.i_home_gnt_valid;
    home_gnt_flit = env.i_home_gnt_flit;
    home_rsp_valid = env.i_home_rsp_valid;
    home_rsp_flit = env.i_home_rsp_flit;
    home_snp_valid = env.i_home_snp_valid;
    home_snp_flit = env.i_home_snp_flit;
    apb_paddr = env.i_apb_paddr;
    apb_psel = env.i_apb_psel;
    apb_penable = env.i_apb_penable;
    apb_pwrite = env.i_apb_pwrite;
    apb_pwdata = env.i_apb_pwdata;
    apb_pstrb = env.i_apb_pstrb;
    apb_pprot = env.i_apb_pprot;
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
    env.o_apb_prdata = apb_prdata;
    env.o_apb_pready = apb_pready;
    env.o_apb_pslverr = apb_pslverr;
    env.o_irq = irq;
`ifdef AMU_TB_UNIT_EN_W
    tests.on_unit_en(env.cycle, 64'(u_dut.u_power_ctrl.unit_en_o));
`endif
    tests.p2_drops = u_dut.u_line_dir.u_line_chain.p2_drop_count_q;
  endfunction

endmodule
