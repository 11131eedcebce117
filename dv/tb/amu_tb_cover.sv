// Cover points of the test plan, bound into the top-level testbench.
module amu_tb_cover
  import amu_pkg::*;
#(
    parameter bit FP_EN = 1'b1,
    parameter bit SYNC_EN = 1'b1,
    parameter int unsigned ENTRIES = amu_pkg::ENTRIES,
    parameter int unsigned WB_IDS = amu_pkg::WB_IDS,
    parameter int unsigned FILL_BUFS = amu_pkg::FILL_BUFS
) (
    input logic clk_i,
    input logic rst_ni  // the unit's synchronized reset
);

  `include "amu_assert.svh"

  localparam int unsigned EXPONENT_LSB = 23;
  localparam int unsigned WRAP_WINDOW = 15;

  // CORNER CASES
  // A snoop closes a line that holds its Grant and has not yet issued its
  // first op.
  `AMU_COVER(
      SnoopBetweenGrantAndFirstOp,
      u_dut.u_line_dir.u_snoop.close_valid_o && u_dut.u_line_dir.u_snoop.cls_state == LINE_FILLING)

  // A failed compare-and-swap on a held line reaches E5 two cycles after its
  // answer and writes no lane.
  `AMU_COVER(CasFailWritesNothing, $past(u_dut.cpl.valid && u_dut.cpl.rsp.status == ST_CMP_FAIL, 2)
             && u_dut.u_exec.e5_valid_q && !u_dut.u_exec.e5_q.fill && !u_dut.ls_wr_en)
  `AMU_COVER(
      CasFailOnFillWritesLine,
      u_dut.u_exec.e5_valid_q && u_dut.u_exec.e5_q.fill && !u_dut.u_exec.e5_q.modified && u_dut.ls_wr_en)

  // A request or snoop arrives in the cycle its unit's gate closes, or in the
  // last cycle before.
  `AMU_COVER(RequestAsGateCloses, u_dut.fab_req_valid_i && $past(u_dut.unit_en[UNIT_INGRESS])
             && !u_dut.unit_en[UNIT_INGRESS])
  `AMU_COVER(
      RequestBeforeGateCloses,
      u_dut.fab_req_valid_i && !u_dut.u_power_ctrl.work_i[UNIT_INGRESS] && u_dut.u_power_ctrl.quiet_q[UNIT_INGRESS] == 1)
  `AMU_COVER(SnoopAsGateCloses, u_dut.home_snp_valid_i && $past(u_dut.unit_en[UNIT_COH_REQ])
             && !u_dut.unit_en[UNIT_COH_REQ])

  // FP add operands
  if (FP_EN) begin : g_fp
    logic [31:0] old_word;
    logic [31:0] operand_word;
    logic        fp_valid;

    assign fp_valid = u_dut.u_exec.g_fp.u_fp_add.valid_i;
    assign old_word = u_dut.u_exec.g_fp.u_fp_add.old_word;
    assign operand_word = u_dut.u_exec.g_fp.u_fp_add.operand_word;

    function automatic logic is_nan(logic [31:0] value);
      return value[30:EXPONENT_LSB] == '1 && value[EXPONENT_LSB-1:0] != '0;
    endfunction

    function automatic logic is_infinity(logic [31:0] value);
      return value[30:EXPONENT_LSB] == '1 && value[EXPONENT_LSB-1:0] == '0;
    endfunction

    function automatic logic is_subnormal(logic [31:0] value);
      return value[30:EXPONENT_LSB] == '0 && value[EXPONENT_LSB-1:0] != '0;
    endfunction

    `AMU_COVER(FpAddNan, fp_valid && (is_nan(old_word) || is_nan(operand_word)))
    `AMU_COVER(FpAddInfinity, fp_valid && (is_infinity(old_word) || is_infinity(operand_word)))
    `AMU_COVER(FpAddOppositeInfinities, fp_valid && is_infinity(old_word) && is_infinity(
               operand_word) && old_word[31] != operand_word[31])
    `AMU_COVER(FpAddSubnormal, fp_valid && (is_subnormal(old_word) || is_subnormal(operand_word)))
    `AMU_COVER(Bf16AddSubnormal, fp_valid && u_dut.u_exec.g_fp.u_fp_add.bf16_i && (is_subnormal(
               old_word) || is_subnormal(operand_word)))
  end

  // A barrier wraps its generation while other barrier ops are still between
  // the port and E2, and a later arrival to it counts in the new generation.
  if (SYNC_EN) begin : g_sync
    logic              wrap_valid_q;
    logic              wrap_inflight_q;
    barrier_id_t       wrap_barrier_q;
    logic        [3:0] wrap_age_q;
    logic              wrap;
    logic              late_arrival;

    assign wrap = u_dut.g_sync.u_sync.u_barrier.arrive_done
        && u_dut.g_sync.u_sync.u_barrier.cur.gen == '1;
    assign late_arrival = u_dut.g_sync.u_sync.u_barrier.arrive
        && u_dut.g_sync.u_sync.u_barrier.op_ok
        && u_dut.g_sync.u_sync.u_barrier.op_i.barrier == wrap_barrier_q
        && u_dut.g_sync.u_sync.u_barrier.cur.gen == '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wrap_valid_q    <= 1'b0;
        wrap_inflight_q <= 1'b0;
        wrap_barrier_q  <= '0;
        wrap_age_q      <= '0;
      end else if (wrap) begin
        wrap_valid_q    <= 1'b1;
        wrap_inflight_q <= u_dut.g_sync.u_sync.u_barrier.inflight_q > 1;
        wrap_barrier_q  <= u_dut.g_sync.u_sync.u_barrier.op_i.barrier;
        wrap_age_q      <= '0;
      end else if (wrap_age_q != 4'(WRAP_WINDOW)) begin
        wrap_age_q <= wrap_age_q + 4'd1;
      end
    end

    `AMU_COVER(GenerationWrap, wrap)
    `AMU_COVER(GenerationWrapLateArrival,
               wrap_valid_q && wrap_inflight_q && wrap_age_q != 4'(WRAP_WINDOW) && late_arrival)

    // HELD SETUP AND MONITOR
    // The engine holds one setup and keeps its APB transfer open until the
    // barrier ops ahead of it pass E2.
    `AMU_COVER(
        SetupHeldWaiting,
        u_dut.g_sync.u_sync.u_barrier.held_q.valid && u_dut.g_sync.u_sync.u_barrier.ahead_q != '0)
    `AMU_COVER(SetupReleased, !u_dut.g_sync.u_sync.u_barrier.held_q.valid && $past(
               u_dut.g_sync.u_sync.u_barrier.held_q.valid))
    `AMU_COVER(SetupHoldsApb,
               u_dut.g_sync.u_sync.u_barrier.held_q.valid && u_dut.apb_psel_i
               && u_dut.apb_penable_i && !u_dut.apb_pready_o)
    `AMU_COVER(MonitorKeysFull, u_dut.g_sync.u_sync.u_wait_monitor.used_q == '1)
    `AMU_COVER(MonitorKeysEmpty, u_dut.g_sync.u_sync.u_wait_monitor.used_q == '0 && $past(
               u_dut.g_sync.u_sync.u_wait_monitor.used_q != '0))
    `AMU_COVER(MonitorKeysRefused,
               u_dut.sync_rsp.status == ST_NOT_PARKED && u_dut.sync_op.valid
               && !u_dut.g_sync.u_sync.u_wait_monitor.key_spare)
  end

  // INGRESS FIFO AND REQUEST CREDITS
  `AMU_COVER(IngressFifoFull, u_dut.u_ports.full)
  `AMU_COVER(IngressFifoEmpties, u_dut.u_ports.occupancy == '0 && $past
             (u_dut.u_ports.occupancy != '0))
  `AMU_COVER(IngressFifoBackPressured, u_dut.u_ports.head_valid_q && !u_dut.u_ports.head_pop_i)
  `AMU_COVER(
      RequestCreditsAllOut,
      u_dut.u_ports.credits_q == '0 && !u_dut.u_ports.pop_q && u_dut.u_ports.occupancy == '0 && u_dut.u_ports.fab_link_up_q)
  `AMU_COVER(
      RequestCreditsNoneOut,
      int'(u_dut.u_ports.credits_q) + int'(u_dut.u_ports.pop_q) + int'(u_dut.u_ports.credit_q) + int'(u_dut.u_ports.occupancy) == REQ_CREDITS && u_dut.u_ports.occupancy != '0)
  `AMU_COVER(RequestCreditsHeldByDrain, u_dut.u_ports.credits_q != '0 && u_dut.u_ports.drain_i)

  // REQUEST TABLE AND RESPONSES
  `AMU_COVER(TableFull, u_dut.u_req_table.free_count_q == '0)
  `AMU_COVER(TableEmpties, u_dut.table_empty && !$past(u_dut.table_empty))
  `AMU_COVER(TableBackPressured, u_dut.dec_valid && !u_dut.entry_avail)
  `AMU_COVER(DoneQueueFull, int'(u_dut.u_req_table.u_rsp_send.done_count_q) == ENTRIES)
  `AMU_COVER(DoneQueueEmpties, u_dut.u_req_table.u_rsp_send.done_count_q == '0 && $past
             (u_dut.u_req_table.u_rsp_send.done_count_q != '0))
  `AMU_COVER(DoneQueueBackPressured,
             u_dut.u_req_table.u_rsp_send.done_count_q != '0 && !u_dut.rsp_credit)

  // Response credits we hold, against their largest count since link-up
  credit_t rsp_peak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_peak_q <= '0;
    end else if (u_dut.u_ports.rsp_credits_q > rsp_peak_q) begin
      rsp_peak_q <= u_dut.u_ports.rsp_credits_q;
    end
  end

  `AMU_COVER(ResponseCreditsNone, u_dut.u_ports.rsp_credits_q == '0 && $past
             (u_dut.u_ports.rsp_credits_q != '0))
  `AMU_COVER(ResponseCreditsAllBack,
             rsp_peak_q != '0 && u_dut.u_ports.rsp_credits_q == rsp_peak_q && $past
             (u_dut.u_ports.rsp_credits_q < rsp_peak_q))

  // HOME OUTBOUND CREDITS
  `AMU_COVER(ReqCreditsNone,
             u_dut.u_ports.u_req_credit.count_q == '0 && u_dut.u_ports.u_req_credit.peak_q != '0)
  `AMU_COVER(
      ReqCreditsAllBack,
      u_dut.u_ports.u_req_credit.peak_q != '0 && u_dut.u_ports.u_req_credit.all_back_o && $past
      (!u_dut.u_ports.u_req_credit.all_back_o))
  `AMU_COVER(
      ReqCreditsBackPressured,
      u_dut.u_coh_req.u_fetch_slots.candidate_valid && !u_dut.u_coh_req.u_fetch_slots.credit_available)
  `AMU_COVER(WbCreditsNone,
             u_dut.u_ports.u_wb_credit.count_q == '0 && u_dut.u_ports.u_wb_credit.peak_q != '0)
  `AMU_COVER(WbCreditsAllBack,
             u_dut.u_ports.u_wb_credit.peak_q != '0 && u_dut.u_ports.u_wb_credit.all_back_o && $past
             (!u_dut.u_ports.u_wb_credit.all_back_o))
  `AMU_COVER(
      WbCreditsBackPressured,
      u_dut.u_coh_req.u_writeback.candidate_valid && !u_dut.u_coh_req.u_writeback.credit_available)
  `AMU_COVER(SrspCreditsNone,
             u_dut.u_ports.u_srsp_credit.count_q == '0 && u_dut.u_ports.u_srsp_credit.peak_q != '0)
  `AMU_COVER(
      SrspCreditsAllBack,
      u_dut.u_ports.u_srsp_credit.peak_q != '0 && u_dut.u_ports.u_srsp_credit.all_back_o && $past
      (!u_dut.u_ports.u_srsp_credit.all_back_o))
  `AMU_COVER(SrspCreditsBackPressured,
             (|u_dut.u_line_dir.u_snoop.ready) && !u_dut.u_line_dir.u_snoop.srsp_credit_i)

  // HOME INBOUND CREDITS
  `AMU_COVER(GntCreditsAllHeld, int'(u_dut.u_ports.gnt_held_q) == FILL_BUFS)
  `AMU_COVER(GntCreditsNone, u_dut.u_ports.gnt_held_q == '0 && $past
             (u_dut.u_ports.gnt_held_q != '0) && u_dut.u_ports.home_link_up_q)
  `AMU_COVER(
      GntCreditsWithheld,
      u_dut.u_ports.home_link_up_q && !u_dut.u_ports.gnt_credit_d && int'(u_dut.u_ports.gnt_held_q) < FILL_BUFS)
  `AMU_COVER(RspCreditsAllHeld, int'(u_dut.u_ports.rsp_held_q) == HRSP_CREDITS)
  `AMU_COVER(SnpCreditsAllHeld, int'(u_dut.u_ports.u_snoop_queue.held_q) == SNP_CREDITS)
  `AMU_COVER(SnpCreditsNone, u_dut.u_ports.u_snoop_queue.held_q == '0 && $past
             (u_dut.u_ports.u_snoop_queue.held_q != '0) && u_dut.u_ports.home_link_up_q)
  `AMU_COVER(
      SnpCreditsWithheld,
      u_dut.u_ports.home_link_up_q && !u_dut.u_ports.u_snoop_queue.credit_d && int'(u_dut.u_ports.u_snoop_queue.held_q) < SNP_CREDITS)

  // FILL BUFFERS AND GRANTACK QUEUE
  `AMU_COVER(FillBuffersFull, &u_dut.u_coh_req.fill_busy_q)
  `AMU_COVER(FillBuffersEmpty, u_dut.u_coh_req.fill_busy_q == '0 && $past
             (u_dut.u_coh_req.fill_busy_q != '0))
  `AMU_COVER(AckQueueFull, int'(u_dut.u_coh_req.ack_count) == FILL_BUFS)
  `AMU_COVER(AckQueueEmpties, u_dut.u_coh_req.ack_empty && $past(!u_dut.u_coh_req.ack_empty))
  `AMU_COVER(AckQueueBackPressured, !u_dut.u_coh_req.ack_empty && !u_dut.u_coh_req.ack_send)

  // FETCH SLOTS AND FETCH QUEUE
  // The queue holds at most LINES - FETCH_SLOTS lines and never fills, so its
  // deepest point is a spill past the two head registers into the RAM.
  `AMU_COVER(FetchSlotsFull, &u_dut.u_coh_req.u_fetch_slots.busy_q)
  `AMU_COVER(FetchSlotsEmpty, u_dut.u_coh_req.u_fetch_slots.busy_q == '0 && $past
             (u_dut.u_coh_req.u_fetch_slots.busy_q != '0))
  `AMU_COVER(
      FetchSlotsBackPressured,
      u_dut.u_coh_req.u_fetch_slots.candidate_valid && !u_dut.u_coh_req.u_fetch_slots.free_any)
  `AMU_COVER(FetchQueueSpills, u_dut.u_coh_req.u_fetch_slots.u_queue.ram_count_q != '0)
  `AMU_COVER(FetchQueueEmpties, u_dut.u_coh_req.u_fetch_slots.queue_empty && $past
             (!u_dut.u_coh_req.u_fetch_slots.queue_empty))
  `AMU_COVER(FetchQueueBackPressured,
             !u_dut.u_coh_req.u_fetch_slots.queue_empty && !u_dut.u_coh_req.u_fetch_slots.send_new)

  // WRITEBACK IDS AND EVICTION QUEUE
  `AMU_COVER(WbIdsFull, !u_dut.u_coh_req.u_writeback.free_any)
  `AMU_COVER(WbIdsEmpty, u_dut.u_coh_req.u_writeback.busy_q == '0 && $past
             (u_dut.u_coh_req.u_writeback.busy_q != '0))
  `AMU_COVER(WbIdsBackPressured,
             u_dut.u_line_dir.u_evictor.run_i && !u_dut.u_line_dir.u_evictor.evict_ready_i)
  `AMU_COVER(
      EvictQueueFull,
      int'(u_dut.u_coh_req.u_writeback.u_queue.head_count_q) + int'(u_dut.u_coh_req.u_writeback.u_queue.read_q) + int'(u_dut.u_coh_req.u_writeback.u_queue.ram_count_q) == WB_IDS)
  `AMU_COVER(EvictQueueEmpties, u_dut.u_coh_req.u_writeback.queue_empty && $past
             (!u_dut.u_coh_req.u_writeback.queue_empty))
  `AMU_COVER(EvictQueueBackPressured,
             !u_dut.u_coh_req.u_writeback.queue_empty && !u_dut.u_coh_req.u_writeback.serve)

  // SNOOP TRACKERS
  `AMU_COVER(SnoopTrackersFull, int'(u_dut.snp_busy) == SNP_CREDITS)
  `AMU_COVER(SnoopTrackersEmpty, u_dut.snp_busy == '0 && $past(u_dut.snp_busy != '0))

endmodule

bind amu_tb amu_tb_cover #(
    .FP_EN  (FP_EN),
    .SYNC_EN(SYNC_EN),
    .ENTRIES(ENTRIES),
    .WB_IDS   (WB_IDS),
    .FILL_BUFS(FILL_BUFS)
) u_cover (
    .clk_i (clk),
    .rst_ni(u_dut.rst_n)
);
