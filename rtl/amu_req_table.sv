// Request table with the free list, entry records, chain links, payload RAM and response path.
module amu_req_table
  import amu_pkg::*;
#(
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned ENTRIES = amu_pkg::ENTRIES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // ALLOCATION
    output logic          entry_avail_o,    // one entry free
    output logic          entry_avail2_o,   // two entries free
    output entry_t        alloc_entry_o,
    input  logic          alloc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The slot, fill and issue flags of the new entry belong to the line directory.
    input  amu_issue_t    alloc_issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          link_i,           // the new entry follows link_prev_i
    input  entry_t        link_prev_i,
    // HEAD READ
    input  entry_t        head_entry_i,
    output amu_issue_t    head_issue_o,
    output entry_t        head_next_o,
    // EXECUTE
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the entry of a table issue is needed here, for the payload read in E1.
    input  amu_issue_t    issue_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output amu_payload_t  payload_o,
    input  amu_cpl_t      cpl_i,
    // WAIT MONITOR
    input  amu_link_evt_t wait_link_i,      // parked entry joins a waiter list
    input  amu_wake_evt_t wait_wake_i,      // woken waiter to answer
    output entry_t        wait_next_o,      // next waiter after wait_wake_i
    // RESPONSE PORT
    output logic          fab_rsp_valid_o,
    output amu_rsp_flit_t fab_rsp_flit_o,
    input  logic          rsp_credit_i,     // a response credit is held
    output logic          rsp_spend_o,
    output amu_err_evt_t  err_evt_o,
    output logic          empty_o,          // no entry in use
    output logic          busy_o            // an entry in use holds no parked wait
);

  `include "amu_assert.svh"

  localparam int unsigned ENTRY_IW = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned PAYLOAD_W = $bits(amu_payload_t);
  localparam bit PAYLOAD_FLOPS = (ENTRIES * PAYLOAD_W) <= 4096;

  typedef logic [ENTRY_IW-1:0] entry_idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  if (ENTRIES < 8 || ENTRIES > amu_pkg::ENTRIES || (ENTRIES & (ENTRIES - 1)) != 0) begin : g_entries_check
    $error("amu_req_table ENTRIES must be a power of two from 8 to %0d", amu_pkg::ENTRIES);
  end

  // Log-depth search for the lowest set bit.
  function automatic entry_idx_t first_index(input logic [ENTRIES-1:0] vec);
    logic       [ENTRIES-1:0] below;
    logic       [ENTRIES-1:0] first;
    logic       [ENTRIES-1:0] sel;
    entry_idx_t               idx;
    below = vec;
    for (int shift = 1; shift < ENTRIES; shift = shift * 2) begin
      below = below | (below << shift);
    end
    first = vec & ~(below << 1);
    for (int b = 0; b < ENTRY_IW; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        sel[e] = first[e] && ((e >> b) & 1) == 1;
      end
      idx[b] = |sel;
    end
    return idx;
  endfunction

  // FREE LIST
  count_t               parked_count;
  logic   [ENTRIES-1:0] free_q;
  count_t               free_count_q;
  logic                 free_valid;
  // Bits above the build's entry count stay zero.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t               free_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_entry_o  = entry_t'(first_index(free_q));
  assign entry_avail_o  = free_count_q != '0;
  assign entry_avail2_o = free_count_q > count_t'(1);
  assign empty_o        = free_count_q == count_t'(ENTRIES);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      free_count_q <= count_t'(ENTRIES);
    end else begin
      if (alloc_i) begin
        free_q[entry_idx_t'(alloc_entry_o)] <= 1'b0;
      end
      if (free_valid) begin
        free_q[entry_idx_t'(free_entry)] <= 1'b1;
      end
      free_count_q <= free_count_q - count_t'(alloc_i) + count_t'(free_valid);
    end
  end

  // ENTRY RECORDS
  // Fields are written at allocation and read only while the entry is in use,
  // so they are not reset.
  amu_opcode_e opcode_q[ENTRIES];
  amu_size_e   size_q  [ENTRIES];
  word_idx_t   word_q  [ENTRIES];
  lane_mask_t  lanes_q [ENTRIES];
  amu_status_e status_q[ENTRIES];
  entry_t      next_q  [ENTRIES];

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      opcode_q[entry_idx_t'(alloc_entry_o)] <= alloc_issue_i.opcode;
      size_q[entry_idx_t'(alloc_entry_o)]   <= alloc_issue_i.size;
      word_q[entry_idx_t'(alloc_entry_o)]   <= alloc_issue_i.word;
      lanes_q[entry_idx_t'(alloc_entry_o)]  <= alloc_issue_i.lanes;
      status_q[entry_idx_t'(alloc_entry_o)] <= alloc_issue_i.status;
    end
    if (link_i) begin
      next_q[entry_idx_t'(link_prev_i)] <= alloc_entry_o;
    end
    // A parked entry has left its line chain, so its next pointer is free
    // to link the waiters of its key.
    if (wait_link_i.valid) begin
      next_q[entry_idx_t'(wait_link_i.entry)] <= wait_link_i.next;
    end
  end

  // HEAD READ
  always_comb begin
    head_issue_o            = '0;
    head_issue_o.entry      = head_entry_i;
    head_issue_o.word       = word_q[entry_idx_t'(head_entry_i)];
    head_issue_o.lanes      = lanes_q[entry_idx_t'(head_entry_i)];
    head_issue_o.opcode     = opcode_q[entry_idx_t'(head_entry_i)];
    head_issue_o.size       = size_q[entry_idx_t'(head_entry_i)];
    head_issue_o.status     = status_q[entry_idx_t'(head_entry_i)];
    head_issue_o.from_table = 1'b1;
  end

  assign head_next_o = next_q[entry_idx_t'(head_entry_i)];

  // PAYLOAD RAM
  // Written at allocation, read in E1 for a table issue, so exec has the
  // operands in E2.
  logic       e1_read_q;
  entry_idx_t e1_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_read_q  <= 1'b0;
      e1_entry_q <= '0;
    end else begin
      e1_read_q <= issue_i.valid && issue_i.from_table;
      if (issue_i.valid && issue_i.from_table) begin
        e1_entry_q <= entry_idx_t'(issue_i.entry);
      end
    end
  end

  amu_ram_1r1w #(
      .DEPTH     (ENTRIES),
      .WIDTH     (PAYLOAD_W),
      .LANE_W    (PAYLOAD_W),
      .FLOP_ARRAY(PAYLOAD_FLOPS)
  ) u_payload_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (e1_read_q),
      .rd_addr_i   (e1_entry_q),
      .rd_data_o   (payload_o),
      .wr_en_i     (alloc_i),
      .wr_addr_i   (entry_idx_t'(alloc_entry_o)),
      .wr_lane_en_i(1'b1),
      .wr_data_i   (alloc_issue_i.payload)
  );

  // WAITER LISTS
  assign wait_next_o = next_q[entry_idx_t'(wait_wake_i.entry)];

  // RESPONSES
  amu_rsp_send #(
      .ENTRIES(ENTRIES)
  ) u_rsp_send (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cpl_i          (cpl_i),
      .wake_i         (wait_wake_i),
      .fab_rsp_valid_o(fab_rsp_valid_o),
      .fab_rsp_flit_o (fab_rsp_flit_o),
      .rsp_credit_i   (rsp_credit_i),
      .rsp_spend_o    (rsp_spend_o),
      .err_evt_o      (err_evt_o),
      .free_valid_o   (free_valid),
      .free_entry_o   (free_entry),
      .parked_count_o (parked_count)
  );

  assign busy_o = (free_count_q + parked_count) != count_t'(ENTRIES);

  // ASSERTIONS
  `AMU_ASSERT(AllocFromFree, alloc_i |-> entry_avail_o && free_q[entry_idx_t'(alloc_entry_o)])
  `AMU_ASSERT(FreeCount, int'(free_count_q) == $countones(free_q))
  `AMU_ASSERT(FreeOnlyInUse, free_valid |-> !free_q[entry_idx_t'(free_entry)])
  `AMU_ASSERT(CplInUse, cpl_i.valid |-> !free_q[entry_idx_t'(cpl_i.entry)])
  `AMU_ASSERT(LinkBehindInUse, link_i |-> alloc_i && !free_q[entry_idx_t'(link_prev_i)])
  // Fast-path ops carry their operands in the issue, so only table issues read the payload RAM.
  `AMU_ASSERT(PayloadReadOnlyForTable, e1_read_q |-> $past(issue_i.valid && issue_i.from_table))
  `AMU_ASSERT(TableIssueInUse,
              issue_i.valid && issue_i.from_table |-> !free_q[entry_idx_t'(issue_i.entry)])
  `AMU_ASSERT(EntryInRange, alloc_i |-> int'(alloc_entry_o) < ENTRIES)
  `AMU_ASSERT(
      WaitLinkInUse,
      wait_link_i.valid |-> !free_q[entry_idx_t'(wait_link_i.entry)] && !free_q[entry_idx_t'(wait_link_i.next)])
  `AMU_ASSERT(WaitLinkNotChained,
              wait_link_i.valid |-> !(link_i && link_prev_i == wait_link_i.entry))
  `AMU_ASSERT(WaitWakeInUse, wait_wake_i.valid |-> !free_q[entry_idx_t'(wait_wake_i.entry)])
  `AMU_ASSERT(ParkedWithinUse, int'(free_count_q) + int'(parked_count) <= ENTRIES)
  `AMU_ASSERT(EmptyNotBusy, empty_o |-> !busy_o)
  `AMU_ASSERT_KNOWN(BusyKnown, busy_o)
  `AMU_ASSERT_KNOWN(AllocKnown, alloc_i)
  `AMU_ASSERT_KNOWN(EntryAvailKnown, entry_avail_o)

endmodule
