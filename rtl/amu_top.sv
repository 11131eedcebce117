// Top level of the atomic unit with its fabric port, home port and APB registers.
module amu_top
  import amu_pkg::*;
#(
    parameter bit FP_EN = 1'b1,
    parameter bit SYNC_EN = 1'b1,
    // The package defaults are named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES = amu_pkg::LINES,
    parameter int unsigned ENTRIES = amu_pkg::ENTRIES,
    parameter int unsigned FETCH_SLOTS = amu_pkg::FETCH_SLOTS,
    parameter int unsigned WB_IDS = amu_pkg::WB_IDS,
    parameter int unsigned EVICT_LOW_WATER = amu_pkg::EVICT_LOW_WATER,
    parameter int unsigned BARRIERS = amu_pkg::BARRIERS,
    parameter int unsigned MONITOR_KEYS = amu_pkg::MONITOR_KEYS,
    parameter int unsigned FILL_BUFS = amu_pkg::FILL_BUFS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // FABRIC PORT
    input  logic                                 fab_req_valid_i,
    input  amu_req_flit_t                        fab_req_flit_i,
    output logic                                 fab_req_credit_o,
    output logic                                 fab_rsp_valid_o,
    output amu_rsp_flit_t                        fab_rsp_flit_o,
    input  logic                                 fab_rsp_credit_i,
    output logic                                 fab_link_up_o,
    // HOME PORT
    output logic                                 home_req_valid_o,
    output amu_home_req_flit_t                   home_req_flit_o,
    input  logic                                 home_req_credit_i,
    output logic                                 home_wb_valid_o,
    output amu_home_wb_flit_t                    home_wb_flit_o,
    input  logic                                 home_wb_credit_i,
    output logic                                 home_srsp_valid_o,
    output amu_home_srsp_flit_t                  home_srsp_flit_o,
    input  logic                                 home_srsp_credit_i,
    input  logic                                 home_gnt_valid_i,
    input  amu_home_gnt_flit_t                   home_gnt_flit_i,
    output logic                                 home_gnt_credit_o,
    input  logic                                 home_rsp_valid_i,
    input  amu_home_rsp_flit_t                   home_rsp_flit_i,
    output logic                                 home_rsp_credit_o,
    input  logic                                 home_snp_valid_i,
    input  amu_home_snp_flit_t                   home_snp_flit_i,
    output logic                                 home_snp_credit_o,
    output logic                                 home_link_up_o,
    // APB
    input  logic                [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic                                 apb_psel_i,
    input  logic                                 apb_penable_i,
    input  logic                                 apb_pwrite_i,
    input  logic                [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic                [           3:0] apb_pstrb_i,
    input  logic                [           2:0] apb_pprot_i,
    output logic                [APB_DATA_W-1:0] apb_prdata_o,
    output logic                                 apb_pready_o,
    output logic                                 apb_pslverr_o,
    output logic                                 irq_o
);

  `include "amu_assert.svh"

  // RESET
  logic rst_n;
  logic released;

  amu_reset_sync u_reset_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rst_no    (rst_n),
      .released_o(released)
  );

  // CLOCK GATES
  // Every unit outside the always-on part runs on its own gated clock. The
  // power control enables a unit from registered state only, so an enable
  // is settled long before the latch of its gate closes.
  amu_unit_vec_t unit_en;
  amu_unit_vec_t unit_clk;
  amu_unit_vec_t work;

  for (genvar u = 0; u < UNITS; u++) begin : g_gate
    amu_clock_gate u_clock_gate (
        .clk_i(clk_i),
        .en_i (unit_en[u]),
        .clk_o(unit_clk[u])
    );
  end

  // DRAIN
  // CTRL.DRAIN, sticky until reset. It stops request credits, makes the
  // evictor give back every idle line, and is the wake of every monitor key
  // in the sync engine.
  logic            drain;
  logic            drain_done;

  // PORTS
  // Link-up, every credit counter and the request and snoop front buffers
  // are always on.
  logic            fab_link_up;
  logic            home_link_up;
  logic            req_taken;
  logic            head_valid;
  amu_req_flit_t   head;
  logic            head_failed;
  logic            dec_ready;
  amu_fail_line_t  fail_line;
  req_count_t      tail_count;
  amu_req_flit_t   tail_head;
  logic            tail_head_failed;
  logic            tail_push;
  logic            tail_pop;
  logic            credits_home;
  logic            rsp_credit;
  logic            rsp_spend;
  logic            req_credit;
  logic            req_spend;
  logic            wb_credit;
  logic            wb_spend;
  logic            srsp_credit_held;
  logic            srsp_spend;
  logic            home_credits_back;
  gnt_count_t      gnt_used;
  logic            gnt_take;
  logic            rsp_take;
  amu_snp_lookup_t snp_lookup;
  logic            snp_same_line;
  snp_count_t      snp_busy;
  logic            port_proto_err;

  amu_ports #(
      .FILL_BUFS(FILL_BUFS)
  ) u_ports (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .drain_i            (drain),
      .coh_en_i           (unit_en[UNIT_COH_REQ]),
      .fab_link_up_o      (fab_link_up),
      .home_link_up_o     (home_link_up),
      .fab_req_valid_i    (fab_req_valid_i),
      .fab_req_flit_i     (fab_req_flit_i),
      .fab_req_credit_o   (fab_req_credit_o),
      .req_taken_o        (req_taken),
      .head_valid_o       (head_valid),
      .head_o             (head),
      .head_failed_o      (head_failed),
      .head_pop_i         (dec_ready),
      .fail_line_i        (fail_line),
      .tail_count_i       (tail_count),
      .tail_head_i        (tail_head),
      .tail_head_failed_i (tail_head_failed),
      .tail_push_o        (tail_push),
      .tail_pop_o         (tail_pop),
      .credits_home_o     (credits_home),
      .fab_rsp_credit_i   (fab_rsp_credit_i),
      .rsp_spend_i        (rsp_spend),
      .rsp_credit_o       (rsp_credit),
      .home_req_credit_i  (home_req_credit_i),
      .req_spend_i        (req_spend),
      .req_credit_o       (req_credit),
      .home_wb_credit_i   (home_wb_credit_i),
      .wb_spend_i         (wb_spend),
      .wb_credit_o        (wb_credit),
      .home_srsp_credit_i (home_srsp_credit_i),
      .srsp_spend_i       (srsp_spend),
      .srsp_credit_o      (srsp_credit_held),
      .home_credits_back_o(home_credits_back),
      .home_gnt_valid_i   (home_gnt_valid_i),
      .home_gnt_credit_o  (home_gnt_credit_o),
      .gnt_used_i         (gnt_used),
      .gnt_take_o         (gnt_take),
      .home_rsp_valid_i   (home_rsp_valid_i),
      .home_rsp_credit_o  (home_rsp_credit_o),
      .rsp_take_o         (rsp_take),
      .home_snp_valid_i   (home_snp_valid_i),
      .home_snp_flit_i    (home_snp_flit_i),
      .home_snp_credit_o  (home_snp_credit_o),
      .snp_lookup_o       (snp_lookup),
      .snp_same_line_o    (snp_same_line),
      .snp_tracked_i      (snp_busy),
      .home_srsp_valid_i  (home_srsp_valid_o),
      .home_srsp_flit_i   (home_srsp_flit_o),
      .proto_err_o        (port_proto_err)
  );

  assign fab_link_up_o  = fab_link_up;
  assign home_link_up_o = home_link_up;

  // INGRESS
  logic         dec_valid;
  amu_dec_req_t dec_req;

  amu_ingress #(
      .FP_EN   (FP_EN),
      .SYNC_EN (SYNC_EN),
      .BARRIERS(BARRIERS)
  ) u_ingress (
      .clk_i             (unit_clk[UNIT_INGRESS]),
      .rst_ni            (rst_n),
      .fab_req_flit_i    (fab_req_flit_i),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .head_failed_i     (head_failed),
      .tail_push_i       (tail_push),
      .tail_pop_i        (tail_pop),
      .tail_count_o      (tail_count),
      .tail_head_o       (tail_head),
      .tail_head_failed_o(tail_head_failed),
      .dec_valid_o       (dec_valid),
      .dec_req_o         (dec_req),
      .fail_line_i       (fail_line)
  );

  // SYNC ENGINE SIGNALS
  // The monitor's outputs are read only when SYNC_EN is 1. Barrier ops are
  // counted as the port takes them in, so barrier setups keep their order
  // with them. Every barrier op taken in with the engine built decodes
  // without error and reaches E2, and a dropped flit is never counted.
  logic          [LINES-1:0] keyed;
  /* verilator lint_off UNUSEDSIGNAL */
  amu_sync_op_t              sync_op;
  amu_mon_evt_t              mon_evt;
  entry_t                    wait_next;
  logic                      port_barrier_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  amu_sync_rsp_t             sync_rsp;
  amu_link_evt_t             wait_link;
  amu_wake_evt_t             wait_wake;

  // The count runs one cycle behind the port, so the engine's clock can be
  // enabled from this register like every other gated unit.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      port_barrier_op_q <= 1'b0;
    end else begin
      port_barrier_op_q <= SYNC_EN && req_taken
          && (fab_req_flit_i.opcode inside {OP_BARRIER_ARRIVE, OP_WAIT_BARRIER});
    end
  end

  // LINE DIRECTORY AND REQUEST TABLE
  logic             entry_avail;
  logic             entry_avail2;
  entry_t           alloc_entry;
  logic             alloc;
  amu_issue_t       alloc_issue;
  logic             link;
  entry_t           link_prev;
  entry_t           head_entry;
  amu_issue_t       head_issue;
  entry_t           head_next;
  amu_issue_t       issue;
  amu_payload_t     payload;
  amu_cpl_t         cpl;
  amu_line_evt_t    line_evt;
  amu_fetch_req_t   fetch;
  amu_grant_evt_t   grant;
  amu_evict_req_t   evict;
  logic             evict_ready;
  amu_wb_ack_evt_t  wb_ack;
  // Snoop releases are read by the wait monitor only.
  /* verilator lint_off UNUSEDSIGNAL */
  amu_slot_evt_t    line_release;
  /* verilator lint_on UNUSEDSIGNAL */
  amu_err_evt_t     err_evt;
  logic             lines_busy;
  logic             lines_held;
  logic             table_empty;
  logic             table_busy;

  // Snoops between the directory and the coherent requester
  slot_t            snp_query_slot;
  logic             snp_fetch_known;
  logic             snp_proto_err;
  amu_snp_pending_t snp_pending;
  amu_snp_answer_t  snp_answer;
  logic             srsp_credit;
  logic             srsp_flit_free;
  amu_snp_read_t    snp_read;
  logic             snp_read_gnt;

  amu_line_dir #(
      .LINES          (LINES),
      .EVICT_LOW_WATER(EVICT_LOW_WATER),
      .FP_EN          (FP_EN)
  ) u_line_dir (
      .clk_i            (unit_clk[UNIT_LINE_DIR]),
      .rst_ni           (rst_n),
      .dec_valid_i      (dec_valid),
      .dec_req_i        (dec_req),
      .dec_ready_o      (dec_ready),
      .entry_avail_i    (entry_avail),
      .entry_avail2_i   (entry_avail2),
      .alloc_entry_i    (alloc_entry),
      .alloc_o          (alloc),
      .alloc_issue_o    (alloc_issue),
      .link_o           (link),
      .link_prev_o      (link_prev),
      .head_entry_o     (head_entry),
      .head_issue_i     (head_issue),
      .head_next_i      (head_next),
      .issue_o          (issue),
      .line_evt_i       (line_evt),
      .fetch_o          (fetch),
      .grant_i          (grant),
      .fail_line_o      (fail_line),
      .evict_o          (evict),
      .evict_ready_i    (evict_ready),
      .wb_ack_i         (wb_ack),
      .keyed_i          (keyed),
      .release_o        (line_release),
      .drain_i          (drain),
      .snp_lookup_i     (snp_lookup),
      .snp_same_line_i  (snp_same_line),
      .snp_busy_o       (snp_busy),
      .snp_query_slot_o (snp_query_slot),
      .snp_fetch_known_i(snp_fetch_known),
      .snp_proto_err_o  (snp_proto_err),
      .snp_pending_o    (snp_pending),
      .snp_answer_o     (snp_answer),
      .srsp_credit_i    (srsp_credit),
      .srsp_flit_free_i (srsp_flit_free),
      .snp_read_o       (snp_read),
      .snp_read_gnt_i   (snp_read_gnt),
      .busy_o           (lines_busy),
      .held_o           (lines_held)
  );

  amu_req_table #(
      .ENTRIES(ENTRIES)
  ) u_req_table (
      .clk_i          (unit_clk[UNIT_REQ_TABLE]),
      .rst_ni         (rst_n),
      .entry_avail_o  (entry_avail),
      .entry_avail2_o (entry_avail2),
      .alloc_entry_o  (alloc_entry),
      .alloc_i        (alloc),
      .alloc_issue_i  (alloc_issue),
      .link_i         (link),
      .link_prev_i    (link_prev),
      .head_entry_i   (head_entry),
      .head_issue_o   (head_issue),
      .head_next_o    (head_next),
      .issue_i        (issue),
      .payload_o      (payload),
      .cpl_i          (cpl),
      .wait_link_i    (wait_link),
      .wait_wake_i    (wait_wake),
      .wait_next_o    (wait_next),
      .fab_rsp_valid_o(fab_rsp_valid_o),
      .fab_rsp_flit_o (fab_rsp_flit_o),
      .rsp_credit_i   (rsp_credit),
      .rsp_spend_o    (rsp_spend),
      .err_evt_o      (err_evt),
      .empty_o        (table_empty),
      .busy_o         (table_busy)
  );

  // EXECUTE AND LINE STORE
  logic                                   ls_rd_en;
  slot_t                                  ls_rd_slot;
  logic              [WORDS_PER_LINE-1:0] ls_rd_bank_en;
  line_data_t                             ls_rd_data;
  logic                                   ls_wr_en;
  logic              [WORDS_PER_LINE-1:0] ls_wr_bank_en;
  slot_t                                  ls_wr_slot;
  line_lane_mask_t                        ls_wr_lane_en;
  line_data_t                             ls_wr_data;
  fill_idx_t                              fill_rd_idx;
  word_idx_t                              fill_rd_word;
  data_t                                  fill_rd_data;
  fill_idx_t                              fill_line_idx;
  line_data_t                             fill_line;
  amu_fill_release_t                      fill_release;
  amu_victim_req_t                        victim_req;
  logic                                   victim_gnt;
  amu_victim_data_t                       victim_data;

  amu_exec #(
      .FP_EN  (FP_EN),
      .SYNC_EN(SYNC_EN),
      .LINES  (LINES)
  ) u_exec (
      .clk_i          (unit_clk[UNIT_EXEC]),
      .rst_ni         (rst_n),
      .issue_i        (issue),
      .payload_i      (payload),
      .cpl_o          (cpl),
      .line_evt_o     (line_evt),
      .ls_rd_en_o     (ls_rd_en),
      .ls_rd_slot_o   (ls_rd_slot),
      .ls_rd_bank_en_o(ls_rd_bank_en),
      .ls_rd_data_i   (ls_rd_data),
      .ls_wr_en_o     (ls_wr_en),
      .ls_wr_bank_en_o(ls_wr_bank_en),
      .ls_wr_slot_o   (ls_wr_slot),
      .ls_wr_lane_en_o(ls_wr_lane_en),
      .ls_wr_data_o   (ls_wr_data),
      .fill_rd_idx_o  (fill_rd_idx),
      .fill_rd_word_o (fill_rd_word),
      .fill_rd_data_i (fill_rd_data),
      .fill_line_idx_o(fill_line_idx),
      .fill_line_i    (fill_line),
      .fill_release_o (fill_release),
      .victim_req_i   (victim_req),
      .victim_gnt_o   (victim_gnt),
      .victim_data_o  (victim_data),
      .sync_op_o      (sync_op),
      .sync_rsp_i     (sync_rsp),
      .mon_evt_o      (mon_evt)
  );

  amu_line_store #(
      .LINES(LINES)
  ) u_line_store (
      .clk_i       (unit_clk[UNIT_LINE_STORE]),
      .rst_ni      (rst_n),
      .rd_en_i     (ls_rd_en),
      .rd_slot_i   (ls_rd_slot),
      .rd_bank_en_i(ls_rd_bank_en),
      .rd_data_o   (ls_rd_data),
      .wr_en_i     (ls_wr_en),
      .wr_bank_en_i(ls_wr_bank_en),
      .wr_slot_i   (ls_wr_slot),
      .wr_lane_en_i(ls_wr_lane_en),
      .wr_data_i   (ls_wr_data)
  );

  // COHERENT REQUESTER
  backoff_t retry_backoff;
  logic     proto_err;
  logic     coh_idle;

  amu_coh_req #(
      .LINES      (LINES),
      .FETCH_SLOTS(FETCH_SLOTS),
      .WB_IDS     (WB_IDS),
      .FILL_BUFS  (FILL_BUFS)
  ) u_coh_req (
      .clk_i            (unit_clk[UNIT_COH_REQ]),
      .rst_ni           (rst_n),
      .link_up_i        (home_link_up),
      .fetch_i          (fetch),
      .grant_o          (grant),
      .evict_i          (evict),
      .evict_ready_o    (evict_ready),
      .wb_ack_o         (wb_ack),
      .snp_lookup_i     (snp_lookup),
      .snp_query_slot_i (snp_query_slot),
      .snp_fetch_known_o(snp_fetch_known),
      .snp_proto_err_i  (snp_proto_err),
      .snp_pending_i    (snp_pending),
      .snp_answer_i     (snp_answer),
      .srsp_credit_o    (srsp_credit),
      .srsp_flit_free_o (srsp_flit_free),
      .snp_read_i       (snp_read),
      .snp_read_gnt_o   (snp_read_gnt),
      .fill_rd_idx_i    (fill_rd_idx),
      .fill_rd_word_i   (fill_rd_word),
      .fill_rd_data_o   (fill_rd_data),
      .fill_line_idx_i  (fill_line_idx),
      .fill_line_o      (fill_line),
      .fill_release_i   (fill_release),
      .victim_req_o     (victim_req),
      .victim_gnt_i     (victim_gnt),
      .victim_data_i    (victim_data),
      .home_req_valid_o (home_req_valid_o),
      .home_req_flit_o  (home_req_flit_o),
      .req_credit_i     (req_credit),
      .req_spend_o      (req_spend),
      .home_wb_valid_o  (home_wb_valid_o),
      .home_wb_flit_o   (home_wb_flit_o),
      .wb_credit_i      (wb_credit),
      .wb_spend_o       (wb_spend),
      .home_srsp_valid_o(home_srsp_valid_o),
      .home_srsp_flit_o (home_srsp_flit_o),
      .srsp_credit_i    (srsp_credit_held),
      .srsp_spend_o     (srsp_spend),
      .home_gnt_valid_i (home_gnt_valid_i),
      .home_gnt_flit_i  (home_gnt_flit_i),
      .gnt_take_i       (gnt_take),
      .gnt_used_o       (gnt_used),
      .home_rsp_flit_i  (home_rsp_flit_i),
      .rsp_take_i       (rsp_take),
      .retry_backoff_i  (retry_backoff),
      .proto_err_o      (proto_err),
      .idle_o           (coh_idle)
  );

  // SYNC ENGINE
  // Barrier setups and reads are used only when SYNC_EN is 1.
  /* verilator lint_off UNUSEDSIGNAL */
  amu_bar_setup_t                  bar_setup;
  barrier_id_t                     bar_read_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [APB_DATA_W-1:0] bar_read_config;
  logic           [APB_DATA_W-1:0] bar_read_gen;
  logic           [APB_DATA_W-1:0] bar_read_status;
  logic                            bar_setup_held;
  logic                            sync_busy;

  if (SYNC_EN) begin : g_sync
    amu_sync #(
        .LINES       (LINES),
        .ENTRIES     (ENTRIES),
        .BARRIERS    (BARRIERS),
        .MONITOR_KEYS(MONITOR_KEYS)
    ) u_sync (
        .clk_i        (unit_clk[UNIT_SYNC]),
        .rst_ni       (rst_n),
        .op_i         (sync_op),
        .rsp_o        (sync_rsp),
        .mon_evt_i    (mon_evt),
        .release_i    (line_release),
        .drain_i      (drain),
        .keyed_o      (keyed),
        .link_o       (wait_link),
        .wake_o       (wait_wake),
        .wake_next_i  (wait_next),
        .port_op_i    (port_barrier_op_q),
        .setup_i      (bar_setup),
        .setup_held_o (bar_setup_held),
        .read_sel_i   (bar_read_sel),
        .read_config_o(bar_read_config),
        .read_gen_o   (bar_read_gen),
        .read_status_o(bar_read_status),
        .busy_o       (sync_busy)
    );

    // A gated engine sees no op, event, setup or counted port op.
    `AMU_ASSERT(SyncGatedIdle,
                !unit_en[UNIT_SYNC] |-> !sync_op.valid && !mon_evt.valid && !line_release.valid && !bar_setup.valid && !port_barrier_op_q,
                clk_i, rst_n)
  end else begin : g_no_sync
    // The engine's gate stays in the vector so enable indices do not move.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_sync_clk;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_sync_clk = unit_clk[UNIT_SYNC];
    assign sync_rsp        = '0;
    assign keyed           = '0;
    assign wait_link       = '0;
    assign wait_wake       = '0;
    assign bar_read_config = '0;
    assign bar_read_gen    = '0;
    assign bar_read_status = '0;
    assign bar_setup_held  = 1'b0;
    assign sync_busy       = 1'b0;
  end

  // REGISTERS
  // STATUS.IDLE means no request in the unit and no line in transfer. Held
  // lines do not count.
  logic                  idle;
  logic                  drain_empty;
  logic                  idle_gate_en;
  logic                  apb_ready;
  logic                  apb_hold;
  logic                  apb_pending;
  logic [APB_DATA_W-1:0] reg_rdata;
  logic                  reg_mapped;

  assign idle = !head_valid && table_empty && !lines_busy && coh_idle;

  // The drain is done once every request credit is back and the FIFO empty,
  // every request answered, every line given back, no snoop in progress and
  // every home credit back.
  assign drain_empty = credits_home && table_empty && !lines_busy && !lines_held && coh_idle
      && !snp_lookup.valid && (snp_busy == '0) && home_credits_back;

  // The APB port completes every transfer and registers its read data, so the
  // register bank behind it is only clocked for accesses and events.
  amu_apb_port u_apb_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .released_i   (released),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .rdata_i      (reg_rdata),
      .mapped_i     (reg_mapped),
      .hold_i       (apb_hold),
      .ready_o      (apb_ready),
      .pending_o    (apb_pending)
  );

  amu_regs #(
      .FP_EN  (FP_EN),
      .SYNC_EN(SYNC_EN)
  ) u_regs (
      .clk_i          (unit_clk[UNIT_REGS]),
      .rst_ni         (rst_n),
      .apb_paddr_i    (apb_paddr_i),
      .apb_psel_i     (apb_psel_i),
      .apb_penable_i  (apb_penable_i),
      .apb_pwrite_i   (apb_pwrite_i),
      .apb_pwdata_i   (apb_pwdata_i),
      .apb_pstrb_i    (apb_pstrb_i),
      .apb_pprot_i    (apb_pprot_i),
      .apb_ready_i    (apb_ready),
      .rdata_o        (reg_rdata),
      .mapped_o       (reg_mapped),
      .hold_o         (apb_hold),
      .err_evt_i      (err_evt),
      .proto_err_i    (proto_err || port_proto_err),
      .idle_i         (idle),
      .drain_empty_i  (drain_empty),
      .retry_backoff_o(retry_backoff),
      .drain_o        (drain),
      .drain_done_o   (drain_done),
      .idle_gate_en_o (idle_gate_en),
      .irq_o          (irq_o),
      .bar_setup_o    (bar_setup),
      .bar_held_i     (bar_setup_held),
      .bar_select_o   (bar_read_sel),
      .bar_config_i   (bar_read_config),
      .bar_gen_i      (bar_read_gen),
      .bar_status_i   (bar_read_status)
  );

  // POWER CONTROL
  // Work is taken from registered state: the front buffers, the table, the
  // line states, the snoop trackers and the coherent requester. An op issued
  // from a busy table leaves exec and the line store at most 3 cycles after
  // its entry is freed, well inside the quiet cycles. Entries that hold a
  // parked wait are not work, because every wake arrives as a request, a
  // snoop, a Grant or an APB write, and the walker that answers woken
  // waiters keeps the table clocked through sync_busy.
  logic core_work;

  assign core_work = head_valid || snp_lookup.valid || table_busy || lines_busy
      || (snp_busy != '0) || !coh_idle || (drain && lines_held);

  always_comb begin
    work = '0;
    work[UNIT_INGRESS] = head_valid;
    work[UNIT_LINE_DIR] = core_work;
    work[UNIT_REQ_TABLE] = head_valid || table_busy || lines_busy || sync_busy;
    work[UNIT_EXEC] = core_work;
    work[UNIT_LINE_STORE] = core_work;
    work[UNIT_COH_REQ] = core_work;
    work[UNIT_REGS]       = apb_pending || err_evt.valid || proto_err || port_proto_err
        || (drain && drain_empty && !drain_done);
    // Barrier setups arrive through APB, and a drain wakes every key.
    work[UNIT_SYNC] = SYNC_EN && (core_work || sync_busy || port_barrier_op_q || apb_pending
        || drain);
  end

  amu_power_ctrl u_power_ctrl (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .gate_en_i(idle_gate_en),
      .work_i   (work),
      .unit_en_o(unit_en)
  );

  // ASSERTIONS
  `AMU_ASSERT(LinkUpLate, !$past(rst_n) |-> !fab_link_up && !home_link_up, clk_i, rst_n)
  `AMU_ASSERT(LinksTogether, fab_link_up == home_link_up, clk_i, rst_n)
  `AMU_ASSERT(IssueOnlyLinkedUp, issue.valid |-> fab_link_up, clk_i, rst_n)
  `AMU_ASSERT(RspOnlyLinkedUp, fab_rsp_valid_o |-> fab_link_up, clk_i, rst_n)
  `AMU_ASSERT(HomeReqOnlyLinkedUp, home_req_valid_o |-> home_link_up, clk_i, rst_n)
  `AMU_ASSERT_KNOWN(FabLinkUpKnown, fab_link_up_o, clk_i, rst_n)
  `AMU_ASSERT_KNOWN(HomeLinkUpKnown, home_link_up_o, clk_i, rst_n)
  `AMU_ASSERT_KNOWN(RspValidKnown, fab_rsp_valid_o, clk_i, rst_n)
  `AMU_ASSERT_KNOWN(HomeReqValidKnown, home_req_valid_o, clk_i, rst_n)
  `AMU_ASSERT_KNOWN(HomeWbValidKnown, home_wb_valid_o, clk_i, rst_n)
  `AMU_ASSERT_KNOWN(HomeSrspValidKnown, home_srsp_valid_o, clk_i, rst_n)
  `AMU_ASSERT_KNOWN(IrqKnown, irq_o, clk_i, rst_n)

  // A gated unit has no input event, so no beat, credit or write is lost.
  `AMU_ASSERT(IngressGatedIdle, !unit_en[UNIT_INGRESS] |-> !tail_push && !tail_pop, clk_i, rst_n)
  `AMU_ASSERT(
      LineDirGatedIdle,
      !unit_en[UNIT_LINE_DIR] |-> !dec_valid && !snp_lookup.valid && !grant.valid && !wb_ack.valid && !line_evt.valid && !issue.valid && !alloc,
      clk_i, rst_n)
  `AMU_ASSERT(
      ReqTableGatedIdle,
      !unit_en[UNIT_REQ_TABLE] |-> !alloc && !issue.valid && !cpl.valid && !fab_rsp_valid_o && !wait_link.valid && !wait_wake.valid,
      clk_i, rst_n)
  `AMU_ASSERT(
      ApbGatedIdle,
      !unit_en[UNIT_REGS] |-> !apb_hold && !(apb_psel_i && apb_penable_i && apb_ready),
      clk_i, rst_n)
  // Parked waits alone keep no unit clocked.
  `AMU_COVER(GatedWithWaitsParked, !table_empty && !table_busy && (unit_en == '0))
  `AMU_ASSERT(
      ExecGatedIdle,
      !unit_en[UNIT_EXEC] |-> !issue.valid && !victim_req.valid && !victim_data.valid && !cpl.valid && !line_evt.valid,
      clk_i, rst_n)
  `AMU_ASSERT(LineStoreGatedIdle, !unit_en[UNIT_LINE_STORE] |-> !ls_rd_en && !ls_wr_en, clk_i,
              rst_n)
  `AMU_ASSERT(
      CohReqGatedIdle,
      !unit_en[UNIT_COH_REQ] |-> !fetch.valid && !evict.valid && !snp_lookup.valid && !fill_release.valid && !snp_answer.valid && !snp_read.valid && !victim_data.valid && !grant.valid && !wb_ack.valid && !home_req_valid_o && !home_wb_valid_o && !home_srsp_valid_o,
      clk_i, rst_n)
  `AMU_ASSERT(
      RegsGatedIdle,
      !unit_en[UNIT_REGS] |-> !(apb_psel_i && apb_penable_i && apb_ready) && !err_evt.valid && !proto_err && !port_proto_err,
      clk_i, rst_n)
  `AMU_ASSERT(DrainDoneMeansEmpty, drain_done |-> drain, clk_i, rst_n)

endmodule
