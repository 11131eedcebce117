// APB4 configuration, status and error registers behind the always-on APB port.
module amu_regs
  import amu_pkg::*;
#(
    parameter bit FP_EN   = 1'b0,
    parameter bit SYNC_EN = 1'b0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic         [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic                          apb_psel_i,
    input  logic                          apb_penable_i,
    input  logic                          apb_pwrite_i,
    // Every write is a full word and no access is refused by protection. No
    // field reaches the top bits of the write data.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic         [           3:0] apb_pstrb_i,
    input  logic         [           2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          apb_ready_i,      // reset released
    output logic         [APB_DATA_W-1:0] rdata_o,
    output logic                          mapped_o,
    output logic                          hold_o,           // PREADY low for a setup write
    input  amu_err_evt_t                  err_evt_i,
    input  logic                          proto_err_i,
    input  logic                          idle_i,
    input  logic                          drain_empty_i,    // every drain condition holds
    output backoff_t                      retry_backoff_o,
    output logic                          drain_o,
    output logic                          drain_done_o,
    output logic                          idle_gate_en_o,
    output logic                          irq_o,

    // BARRIERS
    output amu_bar_setup_t                  bar_setup_o,
    input  logic                            bar_held_i,
    output barrier_id_t                     bar_select_o,
    input  logic           [APB_DATA_W-1:0] bar_config_i,
    input  logic           [APB_DATA_W-1:0] bar_gen_i,
    input  logic           [APB_DATA_W-1:0] bar_status_i
);

  `include "amu_assert.svh"

  typedef logic [ERR_BITS-1:0] err_bits_t;

  typedef struct packed {
    logic        valid;
    logic [6:0]  reserved;
    amu_status_e status;
    amu_opcode_e opcode;
    txn_t        txn;
    src_t        src;
  } err_capture_t;

  // STATE
  logic                          drain_q;
  logic                          drain_done_q;
  logic                          idle_gate_en_q;
  backoff_t                      backoff_q;
  err_bits_t                     err_status_q;
  err_bits_t                     err_status_d;
  err_bits_t                     err_irq_en_q;
  err_bits_t                     err_irq_en_d;
  err_capture_t                  capture_q;
  err_capture_t                  capture_d;
  logic                          irq_q;
  barrier_id_t                   bar_select_q;

  // ACCESS DECODE
  // A transfer completes in its first access cycle once the reset has
  // released, unless it is a setup write still held.
  logic                          setup_write;
  logic                          setup_access;
  logic                          setup_issued_q;
  logic                          hold;
  logic                          access;
  logic                          write;
  logic                          mapped;
  logic         [APB_DATA_W-1:0] rdata;

  assign setup_write  = apb_pwrite_i && (apb_paddr_i inside {REG_BAR_CONFIG, REG_BAR_GEN});
  assign setup_access = SYNC_EN && apb_psel_i && apb_penable_i && apb_ready_i && setup_write;
  assign hold         = setup_access && (!setup_issued_q || bar_held_i);
  assign access       = apb_psel_i && apb_penable_i && apb_ready_i && !hold;
  assign write        = access && apb_pwrite_i;
  assign hold_o       = hold;

  always_comb begin
    mapped = 1'b1;
    rdata  = '0;
    unique case (apb_paddr_i)
      REG_ID: rdata = AMU_ID_VALUE;
      REG_FEATURE: rdata = APB_DATA_W'({SYNC_EN, FP_EN});
      REG_CTRL: rdata = APB_DATA_W'({idle_gate_en_q, drain_q});
      REG_STATUS: rdata = APB_DATA_W'({idle_i, drain_done_q});
      REG_RETRY_BACKOFF: rdata = APB_DATA_W'(backoff_q);
      REG_ERR_STATUS: rdata = APB_DATA_W'(err_status_q);
      REG_ERR_IRQ_EN: rdata = APB_DATA_W'(err_irq_en_q);
      REG_ERR_CAPTURE: rdata = capture_q;
      // Barrier registers read as zero when the synchronization engine is not built.
      REG_BAR_SELECT: rdata = SYNC_EN ? APB_DATA_W'(bar_select_q) : '0;
      REG_BAR_CONFIG: rdata = SYNC_EN ? bar_config_i : '0;
      REG_BAR_GEN: rdata = SYNC_EN ? bar_gen_i : '0;
      REG_BAR_STATUS: rdata = SYNC_EN ? bar_status_i : '0;
      default: mapped = 1'b0;
    endcase
    // Without the engine a setup write has nothing to apply it.
    if (!SYNC_EN && setup_write) begin
      mapped = 1'b0;
    end
  end

  assign rdata_o  = rdata;
  assign mapped_o = mapped;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q        <= 1'b0;
      idle_gate_en_q <= 1'b1;
      backoff_q      <= backoff_t'(RETRY_BACKOFF_RESET);
    end else if (write) begin
      if (apb_paddr_i == REG_CTRL) begin
        drain_q        <= drain_q || apb_pwdata_i[0];
        idle_gate_en_q <= apb_pwdata_i[1];
      end
      if (apb_paddr_i == REG_RETRY_BACKOFF) begin
        backoff_q <= apb_pwdata_i[BACKOFF_W-1:0];
      end
    end
  end

  // DRAIN DONE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_done_q <= 1'b0;
    end else if (drain_q && drain_empty_i) begin
      drain_done_q <= 1'b1;
    end
  end

  // A backoff of zero behaves as one cycle.
  assign retry_backoff_o = (backoff_q == '0) ? backoff_t'(1) : backoff_q;
  assign drain_o = drain_q;
  assign drain_done_o = drain_done_q;
  assign idle_gate_en_o = idle_gate_en_q;

  // BARRIER SETUP
  // A write of BAR_CONFIG or BAR_GEN goes to the barrier unit in its first
  // access cycle, which orders it against the barrier ops on the request
  // port, and the transfer is held until the unit has applied it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_select_q <= '0;
    end else if (SYNC_EN && write && (apb_paddr_i == REG_BAR_SELECT)) begin
      bar_select_q <= apb_pwdata_i[BARRIER_ID_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_issued_q <= 1'b0;
    end else begin
      setup_issued_q <= hold;
    end
  end

  always_comb begin
    bar_setup_o         = '0;
    bar_setup_o.valid   = setup_access && !setup_issued_q;
    bar_setup_o.kind    = (apb_paddr_i == REG_BAR_GEN) ? BAR_SETUP_GEN : BAR_SETUP_CONFIG;
    bar_setup_o.barrier = bar_select_q;
    bar_setup_o.data    = apb_pwdata_i;
  end

  assign bar_select_o = bar_select_q;

  // ERROR STATUS
  err_bits_t err_set;
  err_bits_t err_clear;
  err_bits_t err_kept;

  always_comb begin
    err_set = '0;
    if (err_evt_i.valid) begin
      unique case (err_evt_i.status)
        ST_ERR_OPCODE: err_set[ERR_BIT_OPCODE] = 1'b1;
        ST_ERR_SIZE: err_set[ERR_BIT_SIZE] = 1'b1;
        ST_ERR_ALIGN: err_set[ERR_BIT_ALIGN] = 1'b1;
        ST_ERR_UNSUPPORTED: err_set[ERR_BIT_UNSUPPORTED] = 1'b1;
        ST_ERR_BARRIER: err_set[ERR_BIT_BARRIER] = 1'b1;
        ST_ERR_FETCH: err_set[ERR_BIT_FETCH] = 1'b1;
        default: ;
      endcase
    end
    err_set[ERR_BIT_PROTOCOL] = proto_err_i;
  end

  // A new error wins over a write-one-to-clear of its bit in the same cycle.
  assign err_clear = (write && (apb_paddr_i == REG_ERR_STATUS)) ? apb_pwdata_i[ERR_BITS-1:0] : '0;
  assign err_kept = err_status_q & ~err_clear;
  assign err_status_d = err_kept | err_set;

  assign err_irq_en_d = (write && (apb_paddr_i == REG_ERR_IRQ_EN)) ?
      apb_pwdata_i[ERR_BITS-1:0] : err_irq_en_q;

  // The capture is freed when the status is all zero, including a clear in
  // this cycle, so an error arriving with that clear is captured.
  always_comb begin
    capture_d = capture_q;
    if (err_kept == '0) begin
      capture_d = '0;
    end
    if (err_evt_i.valid && !capture_d.valid) begin
      capture_d.valid  = 1'b1;
      capture_d.status = err_evt_i.status;
      capture_d.opcode = err_evt_i.opcode;
      capture_d.txn    = err_evt_i.txn;
      capture_d.src    = err_evt_i.src;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      err_irq_en_q <= '0;
      capture_q    <= '0;
      irq_q        <= 1'b0;
    end else begin
      err_status_q <= err_status_d;
      err_irq_en_q <= err_irq_en_d;
      capture_q    <= capture_d;
      irq_q        <= |(err_status_d & err_irq_en_d);
    end
  end

  assign irq_o = irq_q;

  // ASSERTIONS
  // Register invariants
  `AMU_ASSERT(ErrEventIsError, err_evt_i.valid |-> |err_set[ERR_BIT_FETCH:ERR_BIT_OPCODE])
  `AMU_ASSERT(CaptureHasStatus, capture_q.valid |-> (err_status_q != '0))
  `AMU_ASSERT(IrqFollowsStatus, irq_o == |(err_status_q & err_irq_en_q))
  `AMU_ASSERT(DrainSticky, drain_o |=> drain_o)
  `AMU_ASSERT(DrainDoneSticky, drain_done_q |=> drain_done_q)
  `AMU_ASSERT(DrainDoneAfterDrain, drain_done_q |-> drain_q)
  `AMU_ASSERT(SetupInWriteAccess, bar_setup_o.valid |-> hold && apb_pwrite_i)
  `AMU_ASSERT(SetupOncePerTransfer, bar_setup_o.valid |=> !bar_setup_o.valid)
  `AMU_ASSERT(HeldOnlyInTransfer, bar_held_i |-> setup_issued_q && setup_access)
  if (!SYNC_EN) begin : g_no_sync
    `AMU_ASSERT(NoSetupWithoutSync, !bar_setup_o.valid && !hold_o)
    `AMU_ASSERT(SetupWriteRefused, apb_psel_i && setup_write |-> !mapped_o)
    `AMU_ASSERT(NoSelectWithoutSync, bar_select_o == '0)
  end
  `AMU_ASSERT_KNOWN(IrqKnown, irq_o)

  `AMU_COVER(ErrorWithClear, err_evt_i.valid && (err_clear != '0))
  `AMU_COVER(SlaveError, access && !mapped)
  `AMU_COVER(SetupWriteHeld, hold && setup_issued_q)

endmodule
