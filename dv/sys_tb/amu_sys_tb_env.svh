// ENVIRONMENT
// The top module calls drive() just after each rising edge and sample() at
// the falling edge.
class sys_env;
  int unsigned cycle;
  event tick;
  bit rst_n = 1'b0;
  int unsigned max_cycles = 1_000_000;
  int unsigned stall_limit = 30_000;
  int unsigned last_activity;
  int unsigned hn_irq_cycle;  // first cycle of the home node's error interrupt

  sys_ref ref_model;
  sys_mem mem;
  sys_mesh mesh;
  sys_fabric fabric;
  sys_core cores[CORES];
  sys_apb_driver amu_apb;
  sys_apb_driver hn_apb;

  // AMU outputs
  logic o_fab_req_credit;
  logic o_fab_rsp_valid;
  amu_pkg::amu_rsp_flit_t o_fab_rsp_flit;
  logic o_fab_link_up;
  logic o_home_req_valid;
  amu_pkg::amu_home_req_flit_t o_home_req_flit;
  logic o_home_wb_valid;
  amu_pkg::amu_home_wb_flit_t o_home_wb_flit;
  logic o_home_srsp_valid;
  amu_pkg::amu_home_srsp_flit_t o_home_srsp_flit;
  logic o_home_gnt_credit;
  logic o_home_rsp_credit;
  logic o_home_snp_credit;
  logic o_home_link_up;
  logic [31:0] o_amu_prdata;
  logic o_amu_pready;
  logic o_amu_pslverr;

  // home node outputs
  logic o_req_credit;
  logic o_wb_credit;
  logic o_srsp_credit;
  logic o_snp_valid;
  hn_snp_flit_t o_snp_flit;
  logic o_gnt_valid;
  hn_gnt_flit_t o_gnt_flit;
  logic o_rsp_valid;
  hn_rsp_flit_t o_rsp_flit;
  logic o_mesh_link_up;
  logic o_mrd_valid;
  hn_mrd_flit_t o_mrd_flit;
  logic o_mwr_valid;
  hn_mwr_flit_t o_mwr_flit;
  logic o_mrsp_credit;
  logic o_mem_link_up;
  logic [31:0] o_hn_prdata;
  logic o_hn_pready;
  logic o_hn_pslverr;
  logic o_hn_irq;

  function new(int unsigned trackers, int unsigned write_slots);
    ref_model = new();
    mem = new(trackers, write_slots, ref_model);
    mesh = new(ref_model);
    fabric = new(ref_model);
    amu_apb = new("AMU APB");
    hn_apb = new("home node APB");
    for (int k = 0; k < CORES; k++) begin
      cores[k] = new(CORE_NODE[k], ref_model);
      mesh.cores[k] = cores[k];
    end
  endfunction

  function void drive();
    cycle++;
    if (!rst_n) return;
    mem.drive(cycle);
    fabric.drive(cycle);
    foreach (cores[k]) cores[k].drive(cycle);
    mesh.drive(cycle);
    amu_apb.drive();
    hn_apb.drive();
  endfunction

  function void sample ();
    if (!rst_n) return;

    // requesters first, so that a give-back precedes a Grant of the same cycle
    fabric.sample(cycle, o_fab_link_up, o_fab_req_credit, o_fab_rsp_valid, o_fab_rsp_flit);
    mesh.sample_amu(cycle, o_home_link_up, o_home_req_valid, o_home_req_flit, o_home_wb_valid,
                    o_home_wb_flit, o_home_srsp_valid, o_home_srsp_flit, o_home_gnt_credit,
                    o_home_rsp_credit, o_home_snp_credit);
    mem.sample(cycle, o_mem_link_up, o_mrd_valid, o_mrd_flit, o_mwr_valid, o_mwr_flit,
               o_mrsp_credit);
    mesh.sample_home(cycle, o_mesh_link_up, o_req_credit, o_wb_credit, o_srsp_credit, o_snp_valid,
                     o_snp_flit, o_gnt_valid, o_gnt_flit, o_rsp_valid, o_rsp_flit);
    amu_apb.sample(o_amu_pready, o_amu_prdata, o_amu_pslverr);
    hn_apb.sample(o_hn_pready, o_hn_prdata, o_hn_pslverr);

    if (o_hn_irq && hn_irq_cycle == 0) begin
      hn_irq_cycle = cycle;
      tb_trace(cycle, "home node error interrupt");
    end

    // watchdog
    if (o_fab_rsp_valid || o_home_req_valid || o_home_wb_valid || o_home_srsp_valid ||
        o_snp_valid || o_gnt_valid || o_rsp_valid || o_mrd_valid || o_mwr_valid || mesh.hn_req_valid ||
        mesh.hn_wb_valid || mesh.hn_srsp_valid || o_amu_pready && amu_apb.access ||
        o_hn_pready && hn_apb.access)
      last_activity = cycle;
    if (cycle >= max_cycles) tb_fail($sformatf("watchdog: %0d cycles\n%s", cycle, summary()));
    if (o_home_link_up && cycle - last_activity > stall_limit)
      tb_fail($sformatf(
              "no traffic at any port for %0d cycles, cycle %0d\n%s", stall_limit, cycle, summary()
              ));
  endfunction

  function string summary();
    string text;
    text = $sformatf(
        "  fabric: %0d sent, %0d answered, %0d queued, %0d CMP_FAIL\n",
        fabric.sent,
        fabric.answered,
        fabric.queue.size(),
        fabric.cmp_fails
    );
    text = {
      text,
      $sformatf(
          "  AMU: %0d Grants, %0d Retries, %0d snoops (%0d while fetching, %0d answered from a WriteBack, %0d before it)\n",
          mesh.amu_grants,
          mesh.amu_retries,
          mesh.amu_snoops,
          mesh.amu_snoops_fetching,
          mesh.amu_wb_snoop_data,
          mesh.amu_wb_after_snoop
      )
    };
    text = {
      text,
      $sformatf(
          "  home node: %0d Grants, %0d snoops, %0d Retries at its ports, memory %0d reads %0d writes\n",
          ref_model.grants,
          mesh.snoops_seen,
          mesh.retries_seen,
          mem.reads,
          mem.writes
      )
    };
    if (mesh.amu_wb_data_again > 0)
      text = {
        text,
        $sformatf(
            "  AMU: %0d snoops answered again with the data of a WriteBack, first %s\n",
            mesh.amu_wb_data_again,
            mesh.amu_wb_data_again_first
        )
      };
    foreach (cores[k])
    text = {
      text,
      $sformatf(
          "  core node %0d: %0d requests, %0d Retries, %0d reads, %0d writes, %0d WriteUniques, %0d give-backs, %0d snoops, %0d outstanding\n",
          cores[k].node,
          cores[k].requests,
          cores[k].retries,
          cores[k].reads,
          cores[k].writes,
          cores[k].write_uniques,
          cores[k].give_backs,
          cores[k].snoops,
          cores[k].outstanding()
      )
    };
    return text;
  endfunction

  // APB ACCESS
  task automatic apb_write(sys_apb_driver apb, bit [11:0] addr, bit [31:0] data);
    sys_apb_xfer xfer = apb.push(1'b1, addr, data);
    while (!xfer.done) @(tick);
    if (xfer.slverr) tb_fail($sformatf("%s write of %h answered PSLVERR", apb.name, addr));
  endtask

  task automatic apb_read(sys_apb_driver apb, bit [11:0] addr, output bit [31:0] data);
    sys_apb_xfer xfer = apb.push(1'b0, addr, '0);
    while (!xfer.done) @(tick);
    if (xfer.slverr) tb_fail($sformatf("%s read of %h answered PSLVERR", apb.name, addr));
    data = xfer.rdata;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(tick);
  endtask
endclass
