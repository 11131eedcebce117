// Response sender with the direct path, the result RAM, the done queue and the response credits.
module amu_rsp_send
  import amu_pkg::*;
#(
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned ENTRIES = amu_pkg::ENTRIES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  amu_cpl_t      cpl_i,
    input  amu_wake_evt_t wake_i,           // a parked wait is woken
    output logic          fab_rsp_valid_o,
    output amu_rsp_flit_t fab_rsp_flit_o,
    input  logic          rsp_credit_i,     // a response credit is held, counted always-on
    output logic          rsp_spend_o,
    output amu_err_evt_t  err_evt_o,
    output logic          free_valid_o,     // the entry's response leaves the port this cycle
    output entry_t        free_entry_o,
    output logic          [$clog2(ENTRIES+1)-1:0] parked_count_o  // entries holding a parked wait
);

  `include "amu_assert.svh"

  localparam int unsigned ENTRY_IW = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned OPCODE_W = $bits(amu_opcode_e);
  localparam int unsigned RSP_W = $bits(amu_rsp_flit_t);
  localparam int unsigned RESULT_W = OPCODE_W + RSP_W;
  localparam bit RESULT_FLOPS = (ENTRIES * RESULT_W) <= 4096;

  typedef logic [ENTRY_IW-1:0] entry_idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  // CREDITS
  logic                         credit_spend;

  // DONE QUEUE
  entry_idx_t                   done_q         [ENTRIES];
  entry_idx_t                   done_wr_q;
  entry_idx_t                   done_rd_q;
  count_t                       done_count_q;
  logic                         done_empty;

  // OUTPUT REGISTER
  logic                         rsp_valid_q;
  amu_rsp_flit_t                rsp_flit_q;
  amu_opcode_e                  rsp_opcode_q;
  entry_t                       rsp_entry_q;

  // RESULT RAM READ
  logic                         read_pending_q;
  entry_t                       read_entry_q;
  logic          [RESULT_W-1:0] read_data;
  amu_opcode_e                  read_opcode;
  amu_rsp_flit_t                read_rsp;

  logic                         direct;
  logic                         push;
  logic                         pop;

  // PARKED WAITS
  // A wait that parks completes WOKEN, and that response is written to the
  // result RAM at once. Its wake only queues the entry, through a second
  // push port, so a wake never needs the RAM write port.
  logic                         park;
  logic                         answer;
  logic                         wake_push;

  assign park = cpl_i.valid && (cpl_i.rsp.status == ST_WOKEN);
  assign answer = cpl_i.valid && !park;
  assign wake_push = wake_i.valid;

  assign done_empty = done_count_q == '0;

  // Parked waits are counted so that their entries can be told apart from
  // work. A waiter's entry is work again from its wake.
  count_t parked_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_count_q <= '0;
    end else begin
      parked_count_q <= parked_count_q + count_t'(park) - count_t'(wake_push);
    end
  end

  assign parked_count_o = parked_count_q;

  // A completion goes straight to the output register when nothing is queued
  // ahead of it, so a hit is answered in the cycle after E3.
  assign direct = answer && done_empty && !read_pending_q && rsp_credit_i;
  assign push = answer && !direct;
  assign pop = !done_empty && rsp_credit_i;
  assign credit_spend = direct || pop;
  assign rsp_spend_o = credit_spend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wr_q    <= '0;
      done_rd_q    <= '0;
      done_count_q <= '0;
    end else begin
      done_wr_q <= done_wr_q + entry_idx_t'(push) + entry_idx_t'(wake_push);
      if (pop) begin
        done_rd_q <= done_rd_q + entry_idx_t'(1);
      end
      done_count_q <= done_count_q + count_t'(push) + count_t'(wake_push) - count_t'(pop);
    end
  end

  // Queue slots hold data only and are not reset.
  always_ff @(posedge clk_i) begin
    if (push) begin
      done_q[done_wr_q] <= entry_idx_t'(cpl_i.entry);
    end
    if (wake_push) begin
      done_q[done_wr_q+entry_idx_t'(push)] <= entry_idx_t'(wake_i.entry);
    end
  end

  amu_ram_1r1w #(
      .DEPTH     (ENTRIES),
      .WIDTH     (RESULT_W),
      .LANE_W    (RESULT_W),
      .FLOP_ARRAY(RESULT_FLOPS)
  ) u_result_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (pop),
      .rd_addr_i   (done_q[done_rd_q]),
      .rd_data_o   (read_data),
      .wr_en_i     (push || park),
      .wr_addr_i   (entry_idx_t'(cpl_i.entry)),
      .wr_lane_en_i(1'b1),
      .wr_data_i   ({cpl_i.opcode, cpl_i.rsp})
  );

  assign {read_opcode, read_rsp} = read_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_entry_q   <= '0;
    end else begin
      read_pending_q <= pop;
      if (pop) begin
        read_entry_q <= entry_t'(done_q[done_rd_q]);
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      rsp_flit_q   <= '0;
      rsp_opcode_q <= OP_SWAP;
      rsp_entry_q  <= '0;
    end else begin
      rsp_valid_q <= read_pending_q || direct;
      if (read_pending_q) begin
        rsp_flit_q   <= read_rsp;
        rsp_opcode_q <= read_opcode;
        rsp_entry_q  <= read_entry_q;
      end else if (direct) begin
        rsp_flit_q   <= cpl_i.rsp;
        rsp_opcode_q <= cpl_i.opcode;
        rsp_entry_q  <= cpl_i.entry;
      end
    end
  end

  assign fab_rsp_valid_o = rsp_valid_q;
  assign fab_rsp_flit_o = rsp_flit_q;
  assign free_valid_o = rsp_valid_q;
  assign free_entry_o = rsp_entry_q;

  always_comb begin
    err_evt_o        = '0;
    err_evt_o.valid  = rsp_valid_q && rsp_flit_q.status[3];
    err_evt_o.status = rsp_flit_q.status;
    err_evt_o.src    = rsp_flit_q.src;
    err_evt_o.txn    = rsp_flit_q.txn;
    err_evt_o.opcode = rsp_opcode_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Entries whose WOKEN response waits in the result RAM
  logic [ENTRIES-1:0] parked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
    end else begin
      if (wake_push) begin
        parked_q[entry_idx_t'(wake_i.entry)] <= 1'b0;
      end
      if (park) begin
        parked_q[entry_idx_t'(cpl_i.entry)] <= 1'b1;
      end
    end
  end
`endif

  `AMU_ASSERT(WakeOnlyParked, wake_push |-> parked_q[entry_idx_t'(wake_i.entry)])
  `AMU_ASSERT(ParkedCount, int'(parked_count_q) == $countones(parked_q))
  `AMU_ASSERT(ParkOnce, park |-> !parked_q[entry_idx_t'(cpl_i.entry)])
  `AMU_ASSERT(DoneQueueNoOverflow,
              int'(done_count_q) + int'(push) + int'(wake_push) - int'(pop) <= ENTRIES)
  `AMU_ASSERT(DoneQueueNoUnderflow, pop |-> !done_empty)
  `AMU_ASSERT(DoneQueueBounded, int'(done_count_q) <= ENTRIES)
  `AMU_ASSERT(OneLoadPerCycle, !(read_pending_q && direct))
  `AMU_ASSERT_KNOWN(RspValidKnown, fab_rsp_valid_o)
  `AMU_ASSERT_KNOWN(ErrValidKnown, err_evt_o.valid)
  `AMU_ASSERT(CplKnown, cpl_i.valid |-> !$isunknown({cpl_i.entry, cpl_i.rsp.status}))

  `AMU_ASSERT(WakeEntryKnown, wake_i.valid |-> !$isunknown(wake_i.entry))
  `AMU_ASSERT(ParkOnlyWaits,
              park |-> cpl_i.opcode inside {OP_WAIT_ADDR, OP_WAIT_BARRIER} && cpl_i.rsp.data == '0)

  `AMU_COVER(DirectResponse, direct)
  `AMU_COVER(QueuedResponse, push)
  `AMU_COVER(NoCreditHeld, cpl_i.valid && !rsp_credit_i)
  `AMU_COVER(WakeWithCompletion, wake_push && push)

endmodule
