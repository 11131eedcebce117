// Synchronization engine with the barriers and the wait monitor.
module amu_sync
  import amu_pkg::*;
#(
    // The package defaults are named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES        = amu_pkg::LINES,
    parameter int unsigned ENTRIES      = amu_pkg::ENTRIES,
    parameter int unsigned BARRIERS     = amu_pkg::BARRIERS,
    parameter int unsigned MONITOR_KEYS = amu_pkg::MONITOR_KEYS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // EXECUTE
    input  amu_sync_op_t                    op_i,           // E2
    output amu_sync_rsp_t                   rsp_o,
    input  amu_mon_evt_t                    mon_evt_i,      // E3
    // LINE DIRECTORY AND DRAIN
    input  amu_slot_evt_t                   release_i,
    input  logic                            drain_i,
    output logic           [     LINES-1:0] keyed_o,
    // REQUEST TABLE
    output amu_link_evt_t                   link_o,
    output amu_wake_evt_t                   wake_o,
    input  entry_t                          wake_next_i,
    // REQUEST PORT AND REGISTERS
    input  logic                            port_op_i,
    input  amu_bar_setup_t                  setup_i,
    output logic                            setup_held_o,
    input  barrier_id_t                     read_sel_i,
    output logic           [APB_DATA_W-1:0] read_config_o,
    output logic           [APB_DATA_W-1:0] read_gen_o,
    output logic           [APB_DATA_W-1:0] read_status_o,
    output logic                            busy_o          // setup or wakes still to go
);

  `include "amu_assert.svh"

  // BARRIERS
  amu_status_e   bar_status;
  data_t         bar_data;
  logic          bar_match;
  amu_bar_wake_t bar_wake;
  amu_bar_wake_t bar_wake_q;
  logic          bar_busy;

  amu_barrier #(
      .BARRIERS(BARRIERS),
      .ENTRIES (ENTRIES)
  ) u_barrier (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (op_i),
      .op_status_o  (bar_status),
      .op_data_o    (bar_data),
      .op_match_o   (bar_match),
      .wake_o       (bar_wake),
      .port_op_i    (port_op_i),
      .setup_i      (setup_i),
      .setup_held_o (setup_held_o),
      .read_sel_i   (read_sel_i),
      .read_config_o(read_config_o),
      .read_gen_o   (read_gen_o),
      .read_status_o(read_status_o),
      .busy_o       (bar_busy)
  );

  // A barrier wake reaches the monitor one cycle late, in step with E3. A
  // wait that read the old generation in E2 has parked by then, so the wake
  // finds it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_wake_q <= '0;
    end else begin
      bar_wake_q <= bar_wake;
    end
  end

  // WAIT MONITOR
  logic park_ok;
  logic mon_busy;

  amu_wait_monitor #(
      .LINES       (LINES),
      .ENTRIES     (ENTRIES),
      .MONITOR_KEYS(MONITOR_KEYS)
  ) u_wait_monitor (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .op_i       (op_i),
      .park_ok_o  (park_ok),
      .mon_evt_i  (mon_evt_i),
      .release_i  (release_i),
      .bar_wake_i (bar_wake_q),
      .drain_i    (drain_i),
      .keyed_o    (keyed_o),
      .link_o     (link_o),
      .wake_o     (wake_o),
      .wake_next_i(wake_next_i),
      .busy_o     (mon_busy)
  );

  assign busy_o = bar_busy || bar_wake_q.valid || mon_busy;

  // ANSWER
  logic is_arrive;
  logic is_wait_barrier;
  logic is_wait_addr;

  assign is_arrive       = op_i.valid && (op_i.opcode == OP_BARRIER_ARRIVE);
  assign is_wait_barrier = op_i.valid && (op_i.opcode == OP_WAIT_BARRIER);
  assign is_wait_addr    = op_i.valid && (op_i.opcode == OP_WAIT_ADDR);

  always_comb begin
    rsp_o = '{status: ST_OK, data: '0, park: 1'b0};
    if (is_wait_addr && op_i.equal) begin
      if (park_ok) begin
        rsp_o.park = 1'b1;
      end else begin
        rsp_o.status = ST_NOT_PARKED;
      end
    end else if (is_arrive || is_wait_barrier) begin
      if (bar_status != ST_OK) begin
        rsp_o.status = bar_status;
      end else if (is_wait_barrier && bar_match) begin
        if (park_ok) begin
          rsp_o.park = 1'b1;
        end else begin
          rsp_o.status = ST_NOT_PARKED;
          rsp_o.data   = bar_data;
        end
      end else begin
        rsp_o.data = bar_data;
      end
    end
  end

  // ASSERTIONS
  `AMU_ASSERT(OpKnown, op_i.valid |-> !$isunknown({op_i.entry, op_i.opcode}))
  `AMU_ASSERT(OpIsSync,
              op_i.valid |-> op_i.opcode inside {OP_BARRIER_ARRIVE, OP_WAIT_BARRIER, OP_WAIT_ADDR})
  `AMU_ASSERT(BarrierStatusLegal,
              is_arrive || is_wait_barrier |-> bar_status inside {ST_OK, ST_ERR_BARRIER})
  `AMU_ASSERT(BadBarrierRefused,
              (is_arrive || is_wait_barrier) && op_i.barrier_bad |-> bar_status == ST_ERR_BARRIER)
  `AMU_ASSERT(ParkOnlyWait, rsp_o.park |-> is_wait_addr || is_wait_barrier)
  `AMU_ASSERT(ParkIsOk, rsp_o.park |-> rsp_o.status == ST_OK && rsp_o.data == '0)
  `AMU_ASSERT(ErrorDataZero, rsp_o.status[3] |-> rsp_o.data == '0 && !rsp_o.park)
  `AMU_ASSERT(ParkFollowsOp, mon_evt_i.valid && mon_evt_i.park |-> $past(rsp_o.park))
  `AMU_ASSERT_KNOWN(BarWakeKnown, bar_wake.valid)

  `AMU_COVER(WaitAddrParks, is_wait_addr && rsp_o.park)
  `AMU_COVER(WaitBarrierParks, is_wait_barrier && rsp_o.park)
  `AMU_COVER(WaitNotParked, op_i.valid && rsp_o.status == ST_NOT_PARKED)
  `AMU_COVER(BarrierRefused, op_i.valid && rsp_o.status == ST_ERR_BARRIER)

endmodule
