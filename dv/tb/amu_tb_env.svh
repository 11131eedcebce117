// ENVIRONMENT
// The top module calls drive() just after each rising edge and sample() at
// the falling edge, so sampled outputs include any combinational path from
// the inputs driven in the same cycle.
class amu_tb_env;
  amu_tb_cfg                            cfg;
  amu_mem                               mem;
  amu_ref_model                         model;
  amu_fab_driver                        drv;
  amu_rsp_sink                          sink;
  amu_home_model                        home;
  amu_apb_driver                        apb;

  int unsigned                          cycle;
  event                                 tick;
  bit                                   rst_n                = 1'b0;
  bit                                   reset_request;
  bit                                   release_request;
  bit                                   garbage;
  bit                                   checks_on;
  int unsigned                          reset_cycle;
  int unsigned                          release_cycle;
  bit                                   release_seen;
  int unsigned                          fab_link_rise_cycle;
  int unsigned                          pready_first_cycle;
  bit                                   fab_link_q;
  bit                                   home_link_q;
  int unsigned                          max_cycles           = 3_000_000;
  int unsigned                          apb_watchdog         = 2000;
  bit                                   apb_keep_on_reset;  // the master holds its transfer open
  amu_req_flit_t                        stray_flit;  // sent once without a request credit
  bit                                   stray_pending;
  int unsigned                          stray_not_before;
  int unsigned                          stray_cycle;
  // Flits sent without a credit while the fabric holds none, in a window of
  // cycles. One goes out only in a cycle in which the unit returns no credit,
  // so the fabric's count and the unit's agree that none is held. With
  // stray_on_credit it goes out only in a cycle in which the unit returns
  // one, which the fabric may use from the next cycle.
  amu_req_flit_t                        stray_queue[$];
  int unsigned                          stray_from;
  int unsigned                          stray_until;
  int unsigned                          stray_sent_cycles[$];
  bit                                   stray_now;
  bit                                   stray_on_credit;  // strays go only in a credit return cycle
  logic                                 early_fab_req_credit;

  // DUT INPUTS
  logic                                 i_fab_req_valid;
  amu_req_flit_t                        i_fab_req_flit;
  logic                                 i_fab_rsp_credit;
  logic                                 i_home_req_credit;
  logic                                 i_home_wb_credit;
  logic                                 i_home_srsp_credit;
  logic                                 i_home_gnt_valid;
  amu_home_gnt_flit_t                   i_home_gnt_flit;
  logic                                 i_home_rsp_valid;
  amu_home_rsp_flit_t                   i_home_rsp_flit;
  logic                                 i_home_snp_valid;
  amu_home_snp_flit_t                   i_home_snp_flit;
  logic                [APB_ADDR_W-1:0] i_apb_paddr;
  logic                                 i_apb_psel;
  logic                                 i_apb_penable;
  logic                                 i_apb_pwrite;
  logic                [APB_DATA_W-1:0] i_apb_pwdata;
  logic                [           3:0] i_apb_pstrb;
  logic                [           2:0] i_apb_pprot;

  // DUT OUTPUTS
  logic                                 o_fab_req_credit;
  logic                                 o_fab_rsp_valid;
  amu_rsp_flit_t                        o_fab_rsp_flit;
  logic                                 o_fab_link_up;
  logic                                 o_home_req_valid;
  amu_home_req_flit_t                   o_home_req_flit;
  logic                                 o_home_wb_valid;
  amu_home_wb_flit_t                    o_home_wb_flit;
  logic                                 o_home_srsp_valid;
  amu_home_srsp_flit_t                  o_home_srsp_flit;
  logic                                 o_home_gnt_credit;
  logic                                 o_home_rsp_credit;
  logic                                 o_home_snp_credit;
  logic                                 o_home_link_up;
  logic                [APB_DATA_W-1:0] o_apb_prdata;
  logic                                 o_apb_pready;
  logic                                 o_apb_pslverr;
  logic                                 o_irq;

  function new(amu_tb_cfg cfg);
    this.cfg = cfg;
    mem = new(cfg.seed);
    model = new(cfg, mem);
    drv = new(cfg, model);
    sink = new(cfg, model);
    home = new(cfg, mem, model);
    apb = new();
    {i_fab_req_valid, i_fab_req_flit, i_fab_rsp_credit, i_home_req_credit, i_home_wb_credit,
     i_home_srsp_credit, i_home_gnt_valid, i_home_gnt_flit, i_home_rsp_valid, i_home_rsp_flit,
     i_home_snp_valid, i_home_snp_flit} = '0;
    {i_apb_paddr, i_apb_psel, i_apb_penable, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb,
     i_apb_pprot} = '0;
  endfunction

  // DRIVE
  function void drive();
    if (reset_request) begin
      reset_request = 1'b0;
      rst_n = 1'b0;
      reset_cycle = cycle;
      model.on_unit_reset(cycle);
      if (!apb_keep_on_reset) apb.abort();
    end else if (release_request) begin
      release_request = 1'b0;
      rst_n = 1'b1;
      release_cycle = cycle;
      release_seen = 1'b1;
      pready_first_cycle = 0;
      model.sync.on_reset_release(cycle);
    end

    drv.drive(cycle, !rst_n);
    sink.drive(cycle, !rst_n);
    home.drive(cycle);
    if (rst_n) apb.drive(cycle);

    i_fab_req_valid = drv.req_valid;
    i_fab_req_flit = drv.req_flit;
    // A stray flit goes out only while the fabric holds no credit, so that
    // it meets a full ingress FIFO.
    if (stray_pending && rst_n && cycle >= stray_not_before && !drv.req_valid && drv.credits == 0)
    begin
      stray_pending = 1'b0;
      stray_cycle = cycle;
      i_fab_req_valid = 1'b1;
      i_fab_req_flit = stray_flit;
      model.on_stray_flit(stray_flit, cycle);
      tb_trace(cycle, $sformatf("fab req without a credit, %s src %0d txn %0d", op_name(
               stray_flit.opcode), stray_flit.src, stray_flit.txn));
    end
    stray_now = 1'b0;
    if (stray_queue.size() > 0 && rst_n && cycle >= stray_from && cycle <= stray_until &&
        !i_fab_req_valid && drv.credits == 0 && early_fab_req_credit === stray_on_credit) begin
      amu_req_flit_t flit = stray_queue.pop_front();
      stray_now = 1'b1;
      stray_sent_cycles.push_back(cycle);
      i_fab_req_valid = 1'b1;
      i_fab_req_flit = flit;
      model.on_stray_flit(flit, cycle);
      tb_trace(cycle, $sformatf("fab req without a credit, %s src %0d txn %0d", op_name(flit.opcode),
                                flit.src, flit.txn));
    end
    i_fab_rsp_credit = sink.credit;
    i_home_req_credit = home.rx_req.credit;
    i_home_wb_credit = home.rx_wb.credit;
    i_home_srsp_credit = home.rx_srsp.credit;
    i_home_gnt_valid = home.gnt_valid;
    i_home_gnt_flit = home.gnt_flit;
    i_home_rsp_valid = home.rsp_valid;
    i_home_rsp_flit = home.rsp_flit;
    i_home_snp_valid = home.snp_valid;
    i_home_snp_flit = home.snp_flit;
    i_apb_paddr = apb.paddr;
    i_apb_psel = apb.psel;
    i_apb_penable = apb.penable;
    i_apb_pwrite = apb.pwrite;
    i_apb_pwdata = apb.pwdata;
    i_apb_pstrb = apb.pstrb;
    i_apb_pprot = apb.pprot;

    // inputs while in reset must be ignored, so drive noise on every one
    if (!rst_n && garbage) begin
      i_fab_req_valid = chance(50);
      i_fab_req_flit = {rand64(), rand64(), rand64(), rand64()};
      i_fab_rsp_credit = chance(50);
      i_home_req_credit = chance(50);
      i_home_wb_credit = chance(50);
      i_home_srsp_credit = chance(50);
      i_home_gnt_valid = chance(50);
      i_home_gnt_flit = {$urandom(), {8{rand64()}}};
      i_home_rsp_valid = chance(50);
      i_home_rsp_flit = $urandom();
      i_home_snp_valid = chance(50);
      i_home_snp_flit = rand64();
      i_apb_psel = chance(70);
      i_apb_penable = chance(70);
      i_apb_pwrite = 1'b1;
      i_apb_paddr = chance(50) ? REG_ERR_IRQ_EN : REG_RETRY_BACKOFF;
      i_apb_pwdata = $urandom();
      i_apb_pstrb = 4'hF;
    end
  endfunction

  // SAMPLE
  function void sample ();
    if (checks_on && !rst_n) begin
      if (o_fab_link_up || o_home_link_up)
        tb_fail($sformatf("link-up high in reset in cycle %0d", cycle));
      if (o_apb_pready || o_apb_pslverr)
        tb_fail($sformatf("PREADY or PSLVERR high in reset in cycle %0d", cycle));
      if (o_fab_req_credit || o_fab_rsp_valid || o_home_req_valid || o_home_wb_valid ||
          o_home_srsp_valid || o_home_gnt_credit || o_home_rsp_credit || o_home_snp_credit || o_irq)
        tb_fail($sformatf("valid, credit or irq_o output high in reset in cycle %0d", cycle));
    end

    // both link-ups rise on the third rising edge after rst_ni rises
    if (checks_on && rst_n && release_seen && (o_fab_link_up != fab_link_q || o_home_link_up != home_link_q)) begin
      if (!o_fab_link_up || !o_home_link_up || cycle != release_cycle + 3)
        tb_fail($sformatf(
                "link-up fabric %0d home %0d in cycle %0d, rst_ni rose in cycle %0d",
                o_fab_link_up,
                o_home_link_up,
                cycle,
                release_cycle
                ));
      fab_link_rise_cycle = cycle;
    end
    if (checks_on && rst_n && o_apb_pready && pready_first_cycle == 0) pready_first_cycle = cycle;

    // Out of reset every APB transfer completes in its first access cycle,
    // except a setup write, which the sync model checks.
    if (checks_on && rst_n && apb.current != null && apb.access && !o_apb_pready &&
        cycle > release_cycle + 2 && !(cfg.sync_en && model.sync.is_setup_write(apb.current)))
      tb_fail($sformatf("APB wait state on 0x%03h in cycle %0d", apb.current.addr, cycle));

    if (checks_on) begin
      home.sample(cycle, o_home_link_up, o_home_req_valid, o_home_req_flit, o_home_wb_valid,
                  o_home_wb_flit, o_home_srsp_valid, o_home_srsp_flit, o_home_gnt_credit,
                  o_home_rsp_credit, o_home_snp_credit);
      sink.sample(cycle, o_fab_link_up, o_fab_rsp_valid, o_fab_rsp_flit);
      if (o_fab_req_credit && (!o_fab_link_up || !fab_link_q))
        tb_fail($sformatf(
                "request credit returned before the cycle after link-up rose, cycle %0d", cycle));
      if (stray_now && o_fab_req_credit !== stray_on_credit)
        tb_fail($sformatf(
                "request credit output changed within cycle %0d after a flit without a credit was driven, so the cycle cannot be classified",
                cycle
                ));
      drv.sample(cycle, o_fab_req_credit, o_fab_link_up);
      if (rst_n) apb.sample(cycle, o_apb_pready, o_apb_prdata, o_apb_pslverr);
      watchdog();
    end
    fab_link_q  = o_fab_link_up;
    home_link_q = o_home_link_up;
    cycle++;
    if (cycle > max_cycles) tb_fail($sformatf("test still running after %0d cycles", max_cycles));
  endfunction

  function void watchdog();
    int unsigned last = model.last_progress;
    if (drv.last_send_cycle > last) last = drv.last_send_cycle;
    if ((model.outstanding.size() != 0 || drv.queue.size() != 0) && rst_n &&
        cycle > last + cfg.watchdog_cycles)
      tb_fail($sformatf(
              "no progress for %0d cycles with %0d requests outstanding, %0d queued",
              cfg.watchdog_cycles,
              model.outstanding.size(),
              drv.queue.size()
              ));
    if (apb.current != null && cycle > apb.current.start_cycle + apb_watchdog)
      tb_fail(
          $sformatf(
          "APB transfer to 0x%03h not completed after %0d cycles", apb.current.addr, apb_watchdog));
  endfunction
endclass
