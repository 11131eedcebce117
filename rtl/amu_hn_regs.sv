// APB4 registers of the home node: configuration, error status and capture, counters.
module amu_hn_regs
  import amu_hn_pkg::*;
#(
    // The top-level sizes shadow the package defaults on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned SF_SETS       = amu_hn_pkg::SF_SETS,
    parameter int unsigned SF_WAYS       = amu_hn_pkg::SF_WAYS,
    parameter int unsigned SF_BANKS      = amu_hn_pkg::SF_BANKS,
    parameter int unsigned REQ_TRACKERS  = amu_hn_pkg::REQ_TRACKERS,
    parameter int unsigned WB_TRACKERS   = amu_hn_pkg::WB_TRACKERS,
    parameter int unsigned BI_TRACKERS   = amu_hn_pkg::BI_TRACKERS,
    parameter int unsigned WRITE_SLOTS   = amu_hn_pkg::WRITE_SLOTS,
    parameter int unsigned RESERVE_SLOTS = amu_hn_pkg::RESERVE_SLOTS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                released_i,
    input  logic        [       APB_ADDR_W-1:0] apb_paddr_i,
    input  logic                                apb_psel_i,
    input  logic                                apb_penable_i,
    input  logic                                apb_pwrite_i,
    input  logic        [       APB_DATA_W-1:0] apb_pwdata_i,
    // Every write is a whole word and no access is refused by protection.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [                  3:0] apb_pstrb_i,
    input  logic        [                  2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [       APB_DATA_W-1:0] apb_prdata_o,
    output logic                                apb_pready_o,
    output logic                                apb_pslverr_o,
    input  logic                                sweep_done_i,
    input  logic                                busy_i,
    output node_vec_t                           node_mask_o,
    output logic        [RESERVE_TIMEOUT_W-1:0] reserve_timeout_o,
    input  hn_err_evt_t [         ERR_SRCS-1:0] err_i,
    // Each source drives only the counter events it owns.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hn_cnt_evt_t [                  1:0] cnt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                irq_o
);

  `include "amu_assert.svh"

  localparam int unsigned COUNTERS = 6;
  localparam int unsigned BIT_INDEX_W = 4;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [COUNTER_W-1:0] counter_t;

  typedef struct packed {
    logic                   valid;
    logic [BIT_INDEX_W-1:0] bit_index;
    hn_op_e                 op;
    id_t                    id;
    node_t                  node;
    line_addr_t             line_addr;
  } capture_t;

  typedef enum int unsigned {
    CNT_LOOKUPS,
    CNT_SF_MISSES,
    CNT_BACK_INVALS,
    CNT_RETRIES,
    CNT_RESERVE_TIMEOUTS,
    CNT_STALE_WBS
  } counter_e;

  // TRANSFER CONTROL
  // PREADY rises with the link-up outputs, in the cycle after the sweep ends,
  // and every transfer then completes in its first access cycle.
  logic ready_q;
  logic access;
  logic write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (released_i && sweep_done_i) begin
      ready_q <= 1'b1;
    end
  end

  assign access = apb_psel_i && apb_penable_i && ready_q;
  assign write  = access && apb_pwrite_i;

  // STATE
  logic      [RESERVE_TIMEOUT_W-1:0] reserve_timeout_q;
  word_t     [  NODE_MASK_WORDS-1:0] node_mask_q;
  err_bits_t                         err_status_q;
  err_bits_t                         err_status_d;
  err_bits_t                         err_irq_en_q;
  err_bits_t                         err_irq_en_d;
  capture_t                          capture_q;
  capture_t                          capture_d;
  counter_t  [         COUNTERS-1:0] counter_q;
  logic                              irq_q;

  // ADDRESS DECODE
  logic                              node_mask_hit;
  logic      [                  2:0] node_mask_word;
  logic                              mapped;
  word_t                             rdata;

  assign node_mask_hit  = (apb_paddr_i & ~APB_ADDR_W'(12'h01C)) == HN_REG_NODE_MASK0;
  assign node_mask_word = apb_paddr_i[4:2];

  always_comb begin
    mapped = 1'b1;
    rdata  = '0;
    unique case (apb_paddr_i)
      HN_REG_ID: rdata = HN_ID_VALUE;
      HN_REG_PARAM0: begin
        rdata[7:0]   = 8'($clog2(SF_SETS));
        rdata[15:8]  = 8'(SF_WAYS);
        rdata[23:16] = 8'(SF_BANKS);
      end
      HN_REG_PARAM1: begin
        rdata[7:0]   = 8'(REQ_TRACKERS);
        rdata[15:8]  = 8'(WB_TRACKERS);
        rdata[23:16] = 8'(BI_TRACKERS);
        rdata[31:24] = 8'(RESERVE_SLOTS);
      end
      HN_REG_STATUS: begin
        rdata[0]    = sweep_done_i;
        rdata[1]    = busy_i;
        rdata[15:8] = 8'(WRITE_SLOTS);
      end
      HN_REG_RESERVE_TIMEOUT: rdata = word_t'(reserve_timeout_q);
      HN_REG_ERR_STATUS: rdata = word_t'(err_status_q);
      HN_REG_ERR_IRQ_EN: rdata = word_t'(err_irq_en_q);
      HN_REG_ERR_CAPTURE0: begin
        rdata[31]    = capture_q.valid;
        rdata[23:20] = capture_q.bit_index;
        rdata[19:16] = capture_q.op;
        rdata[15:8]  = capture_q.id;
        rdata[7:0]   = capture_q.node;
      end
      HN_REG_ERR_CAPTURE1: rdata = capture_q.line_addr[31:0];
      HN_REG_ERR_CAPTURE2: rdata = word_t'(capture_q.line_addr[LINE_ADDR_W-1:32]);
      HN_REG_CNT_LOOKUPS: rdata = counter_q[CNT_LOOKUPS];
      HN_REG_CNT_SF_MISSES: rdata = counter_q[CNT_SF_MISSES];
      HN_REG_CNT_BACK_INVALS: rdata = counter_q[CNT_BACK_INVALS];
      HN_REG_CNT_RETRIES: rdata = counter_q[CNT_RETRIES];
      HN_REG_CNT_RESERVE_TIMEOUTS: rdata = counter_q[CNT_RESERVE_TIMEOUTS];
      HN_REG_CNT_STALE_WBS: rdata = counter_q[CNT_STALE_WBS];
      default: begin
        if (node_mask_hit) begin
          rdata = node_mask_q[node_mask_word];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Read data and PSLVERR are driven only in an access cycle.
  assign apb_prdata_o  = (access && !apb_pwrite_i && mapped) ? rdata : '0;
  assign apb_pslverr_o = access && !mapped;
  assign apb_pready_o  = ready_q;

  // CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_timeout_q <= RESERVE_TIMEOUT_W'(RESERVE_TIMEOUT_RESET);
      node_mask_q       <= '1;
    end else if (write) begin
      if (apb_paddr_i == HN_REG_RESERVE_TIMEOUT) begin
        reserve_timeout_q <= apb_pwdata_i[RESERVE_TIMEOUT_W-1:0];
      end
      if (node_mask_hit) begin
        node_mask_q[node_mask_word] <= apb_pwdata_i;
      end
    end
  end

  // A time-out of zero behaves as one cycle.
  assign reserve_timeout_o = (reserve_timeout_q == '0) ? RESERVE_TIMEOUT_W'(1) : reserve_timeout_q;
  assign node_mask_o = node_mask_q;

  // ERROR STATUS
  // A new error wins over a write-one-to-clear of its bit in the same cycle.
  err_bits_t err_set;
  err_bits_t err_clear;

  always_comb begin
    err_set = '0;
    for (int src = 0; src < ERR_SRCS; src++) begin
      err_set |= err_i[src].bits;
    end
  end

  assign err_clear = (write && apb_paddr_i == HN_REG_ERR_STATUS) ? apb_pwdata_i[ERR_BITS-1:0] : '0;
  assign err_status_d = (err_status_q & ~err_clear) | err_set;
  assign err_irq_en_d = (write && apb_paddr_i == HN_REG_ERR_IRQ_EN) ?
      apb_pwdata_i[ERR_BITS-1:0] : err_irq_en_q;

  // FIRST-ERROR CAPTURE
  // The lowest source with an event wins, and the lowest status bit of that
  // event names it. An event in the cycle of the re-arm write is captured.
  hn_err_evt_t                   first_evt;
  logic                          first_valid;
  logic        [BIT_INDEX_W-1:0] first_bit;
  logic                          rearm;
  logic        [   ERR_SRCS-1:0] src_active;

  always_comb begin
    first_evt   = '0;
    first_valid = 1'b0;
    for (int src = ERR_SRCS - 1; src >= 0; src--) begin
      src_active[src] = err_i[src].bits != '0;
      if (src_active[src]) begin
        first_evt   = err_i[src];
        first_valid = 1'b1;
      end
    end
    first_bit = '0;
    for (int b = ERR_BITS - 1; b >= 0; b--) begin
      if (first_evt.bits[b]) begin
        first_bit = BIT_INDEX_W'(b);
      end
    end
  end

  assign rearm = write && (apb_paddr_i == HN_REG_ERR_CAPTURE0) && apb_pwdata_i[31];

  always_comb begin
    capture_d = capture_q;
    if (rearm) begin
      capture_d.valid = 1'b0;
    end
    if (first_valid && !capture_d.valid) begin
      capture_d = '{
          valid: 1'b1,
          bit_index: first_bit,
          op: first_evt.op,
          id: first_evt.id,
          node: first_evt.node,
          line_addr: first_evt.line_addr
      };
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
      irq_q        <= |(err_status_q & err_irq_en_q);
    end
  end

  assign irq_o = irq_q;

  // COUNTERS
  logic [COUNTERS-1:0] count_evt;

  always_comb begin
    count_evt                       = '0;
    count_evt[CNT_LOOKUPS]          = cnt_i[0].lookup;
    count_evt[CNT_SF_MISSES]        = cnt_i[0].sf_miss;
    count_evt[CNT_BACK_INVALS]      = cnt_i[0].back_inval;
    count_evt[CNT_STALE_WBS]        = cnt_i[0].stale_wb;
    count_evt[CNT_RETRIES]          = cnt_i[1].retry;
    count_evt[CNT_RESERVE_TIMEOUTS] = cnt_i[1].reserve_timeout;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        if (count_evt[i]) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(PselKnown, apb_psel_i)
  `AMU_ASSERT(ControlKnown, apb_psel_i |-> !$isunknown({apb_penable_i, apb_pwrite_i, apb_paddr_i}))
  `AMU_ASSERT(WdataKnown, apb_psel_i && apb_pwrite_i |-> !$isunknown(apb_pwdata_i))
  `AMU_ASSERT(EnableNeedsSelect, apb_penable_i |-> apb_psel_i)
  `AMU_ASSERT(SetupThenAccess, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i)
  `AMU_ASSERT(HeldUntilReady,
              apb_psel_i && apb_penable_i && !ready_q |=> apb_psel_i && apb_penable_i && $stable
              (apb_paddr_i) && $stable(apb_pwrite_i))
  `AMU_ASSERT(ReadyStays, ready_q |=> ready_q)

  for (genvar src = 0; src < ERR_SRCS; src++) begin : g_src_check
    `AMU_ASSERT_KNOWN(ErrBitsKnown, err_i[src].bits)
  end
  `AMU_ASSERT(CaptureFieldsKnown, first_valid |-> !$isunknown(first_evt))
  `AMU_ASSERT_KNOWN(CountEventsKnown, count_evt)
  `AMU_ASSERT(CaptureHasStatus, capture_q.valid |-> capture_q.bit_index < BIT_INDEX_W'(ERR_BITS))
  `AMU_ASSERT(IrqFollowsStatus, irq_o == $past(|(err_status_q & err_irq_en_q)))
  `AMU_ASSERT_KNOWN(ApbOutputsKnown, {apb_pready_o, apb_pslverr_o, apb_prdata_o})
  `AMU_ASSERT_KNOWN(IrqKnown, irq_o)

  `AMU_COVER(SlaveError, apb_pslverr_o)
  `AMU_COVER(ErrorWithClear, err_set != '0 && err_clear != '0)
  `AMU_COVER(TwoSourcesMeet, $countones(src_active) > 1)
  `AMU_COVER(RearmWithError, rearm && first_valid)

endmodule
