// Coherent requester on the home port.
`include "amu_assert.svh"

module amu_coh_req
  import amu_pkg::*;
#(
    // Top-level sizes shadow the package defaults on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES = amu_pkg::LINES,
    parameter int unsigned FETCH_SLOTS = amu_pkg::FETCH_SLOTS,
    parameter int unsigned WB_IDS = amu_pkg::WB_IDS,
    parameter int unsigned FILL_BUFS = amu_pkg::FILL_BUFS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                link_up_i,          // home link; beats ignored while low
    // LINE DIRECTORY
    input  amu_fetch_req_t      fetch_i,
    output amu_grant_evt_t      grant_o,
    input  amu_evict_req_t      evict_i,
    output logic                evict_ready_o,
    output amu_wb_ack_evt_t     wb_ack_o,
    // SNOOPS
    input  amu_snp_lookup_t     snp_lookup_i,       // looked up in the CAM this cycle
    input  slot_t               snp_query_slot_i,
    output logic                snp_fetch_known_o,
    input  logic                snp_proto_err_i,
    input  amu_snp_pending_t    snp_pending_i,      // no ReadUnique of these lines
    input  amu_snp_answer_t     snp_answer_i,
    output logic                srsp_credit_o,      // a snoop answer may take an SRSP credit
    output logic                srsp_flit_free_o,   // SnpResp may take the SRSP flit
    input  amu_snp_read_t       snp_read_i,
    output logic                snp_read_gnt_o,
    // FILL BUFFER READS FROM EXEC
    input  fill_idx_t           fill_rd_idx_i,
    input  word_idx_t           fill_rd_word_i,
    output data_t               fill_rd_data_o,
    input  fill_idx_t           fill_line_idx_i,
    output line_data_t          fill_line_o,
    input  amu_fill_release_t   fill_release_i,
    // VICTIM READS
    output amu_victim_req_t     victim_req_o,
    input  logic                victim_gnt_i,
    input  amu_victim_data_t    victim_data_i,
    // HOME PORT
    // Credits are counted by the always-on port logic.
    output logic                home_req_valid_o,
    output amu_home_req_flit_t  home_req_flit_o,
    input  logic                req_credit_i,
    output logic                req_spend_o,
    output logic                home_wb_valid_o,
    output amu_home_wb_flit_t   home_wb_flit_o,
    input  logic                wb_credit_i,
    output logic                wb_spend_o,
    output logic                home_srsp_valid_o,
    output amu_home_srsp_flit_t home_srsp_flit_o,
    input  logic                srsp_credit_i,
    output logic                srsp_spend_o,
    input  logic                home_gnt_valid_i,
    input  amu_home_gnt_flit_t  home_gnt_flit_i,
    input  logic                gnt_take_i,         // beat taken on a GNT credit
    output gnt_count_t          gnt_used_o,
    input  amu_home_rsp_flit_t  home_rsp_flit_i,
    input  logic                rsp_take_i,         // beat taken on an RSP credit
    // CONFIGURATION AND STATUS
    input  backoff_t            retry_backoff_i,
    output logic                proto_err_o,        // one-cycle pulse per protocol error
    output logic                idle_o
);

  localparam int unsigned GNT_CREDITS = FILL_BUFS;
  localparam int unsigned ACK_COUNT_W = $clog2(GNT_CREDITS + 1);

  if (FILL_BUFS < 2 || FILL_BUFS > amu_pkg::FILL_BUFS || (FILL_BUFS & (FILL_BUFS - 1)) != 0)
  begin : g_fill_bufs_check
    $error("amu_coh_req FILL_BUFS must be a power of two from 2 to %0d", amu_pkg::FILL_BUFS);
  end

  typedef struct packed {
    fetch_id_t  id;
    line_addr_t line_addr;
  } ack_entry_t;

  // GNT CHANNEL
  logic                                  gnt_beat;
  logic                                  gnt_take;
  logic                                  gnt_hit;
  logic                                  gnt_accept;
  logic                                  gnt_stray;
  slot_t                                 gnt_slot;
  line_addr_t                            gnt_line_addr;
  amu_grant_evt_t                        grant_q;

  // FILL BUFFER
  logic                [  FILL_BUFS-1:0] fill_busy_q;
  logic                [  FILL_BUFS-1:0] fill_free_onehot;
  logic                [  FILL_BUFS-1:0] fill_write;
  logic                [  FILL_BUFS-1:0] fill_alloc;
  logic                [  FILL_BUFS-1:0] fill_free;
  line_data_t          [  FILL_BUFS-1:0] fill_q;
  fill_idx_t                             fill_free_idx;
  logic                                  fill_free_any;
  gnt_count_t                            fill_count;

  // GRANTACK
  ack_entry_t                            ack_incoming;
  ack_entry_t                            ack_head;
  logic                [ACK_COUNT_W-1:0] ack_count;
  logic                                  ack_empty;
  logic                                  srsp_credit_available;
  logic                                  ack_send;
  logic                                  srsp_spend;
  logic                                  srsp_valid_q;
  amu_home_srsp_flit_t                   srsp_flit_q;

  // SNOOP ANSWERS
  logic                                  snp_plain;
  logic                                  snp_flight_q;  // SnpRespData line arrives this cycle
  line_addr_t                            snp_flight_line_q;
  amu_victim_req_t                       wb_victim_req;
  logic                                  wb_victim_gnt;
  amu_victim_data_t                      wb_victim_data;

  // RSP CHANNEL
  logic                                  rsp_take;
  logic                                  rsp_retry;
  logic                                  retry_hit;
  logic                                  retry_stray;
  logic                                  wb_ack_beat;
  logic                                  wb_ack_hit;
  logic                                  wb_ack_stray;
  logic                                  proto_err_q;

  // UNIT STATUS
  logic                                  fetch_idle;
  logic                                  wb_idle;

  // FETCH SLOTS
  amu_fetch_slots #(
      .LINES      (LINES),
      .FETCH_SLOTS(FETCH_SLOTS)
  ) u_fetch_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fetch_i         (fetch_i),
      .home_req_valid_o(home_req_valid_o),
      .home_req_flit_o (home_req_flit_o),
      .req_credit_i    (req_credit_i),
      .req_spend_o     (req_spend_o),
      .gnt_valid_i     (gnt_take),
      .gnt_id_i        (home_gnt_flit_i.id),
      .gnt_hit_o       (gnt_hit),
      .gnt_slot_o      (gnt_slot),
      .gnt_line_addr_o (gnt_line_addr),
      .retry_valid_i   (rsp_retry),
      .retry_id_i      (home_rsp_flit_i.id),
      .retry_hit_o     (retry_hit),
      .retry_backoff_i (retry_backoff_i),
      .query_slot_i    (snp_query_slot_i),
      .snp_captured_i  (snp_lookup_i),
      .snp_pending_i   (snp_pending_i),
      .query_known_o   (snp_fetch_known_o),
      .idle_o          (fetch_idle)
  );

  // GRANT
  // A beat that arrives while the home holds no GNT credit is refused by the
  // port logic.
  assign gnt_beat   = link_up_i && home_gnt_valid_i;
  assign gnt_take   = gnt_take_i;
  assign gnt_accept = gnt_take && gnt_hit;
  assign gnt_stray  = gnt_take && !gnt_hit;

  always_comb begin
    fill_free_idx = '0;
    for (int i = 0; i < FILL_BUFS; i++) begin
      fill_free_onehot[i] = !fill_busy_q[i] && &(fill_busy_q | ~({FILL_BUFS{1'b1}} >> (FILL_BUFS - i)));
      fill_free_idx |= fill_free_onehot[i] ? fill_idx_t'(i) : '0;
      fill_write[i] = gnt_beat && !home_gnt_flit_i.error && fill_free_onehot[i];
      fill_alloc[i] = gnt_accept && !home_gnt_flit_i.error && fill_free_onehot[i];
      fill_free[i]  = fill_release_i.valid && fill_release_i.idx == fill_idx_t'(i);
    end
  end

  assign fill_free_any = !(&fill_busy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_busy_q <= '0;
      grant_q <= '0;
    end else begin
      fill_busy_q   <= (fill_busy_q & ~fill_free) | fill_alloc;
      grant_q.valid <= gnt_accept;
      if (gnt_accept) begin
        grant_q.slot <= gnt_slot;
        grant_q.line_addr <= gnt_line_addr;
        grant_q.error <= home_gnt_flit_i.error;
        grant_q.fill_idx <= fill_free_idx;
      end
    end
  end

  // Grant data is written into the free entry on every data beat, before the
  // beat is checked, to keep the 2,048 enables off the fetch slot lookup. A
  // refused beat leaves the entry free. Every entry takes a whole line at
  // once, so it runs on its own clock gate instead of 512 enable muxes.
  for (genvar i = 0; i < FILL_BUFS; i++) begin : g_fill
    logic       fill_clk;
    line_data_t data_q;

    amu_clock_gate u_clock_gate (
        .clk_i(clk_i),
        .en_i (fill_write[i]),
        .clk_o(fill_clk)
    );

    always_ff @(posedge fill_clk) begin
      data_q <= home_gnt_flit_i.data;
    end

    assign fill_q[i] = data_q;
  end

  assign grant_o = grant_q;

  // FILL BUFFER READS
  // The reads are written as one-hot AND-OR selects, which map to AO222
  // cells at about half the cells of the binary mux trees of an index.
  always_comb begin
    fill_rd_data_o = '0;
    fill_line_o = '0;
    for (int i = 0; i < FILL_BUFS; i++) begin
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        if (fill_rd_idx_i == fill_idx_t'(i) && fill_rd_word_i == word_idx_t'(w)) begin
          fill_rd_data_o |= fill_q[i][w*DATA_W+:DATA_W];
        end
      end
      if (fill_line_idx_i == fill_idx_t'(i)) begin
        fill_line_o |= fill_q[i];
      end
    end
  end

  // GNT CREDITS
  // A GNT credit stands for a fill buffer entry and a GrantAck queue entry.
  // A Grant with error holds only the GrantAck entry.
  assign fill_count = gnt_count_t'($countones(fill_busy_q));
  assign gnt_used_o = (fill_count > gnt_count_t'(ack_count)) ? fill_count : gnt_count_t'(ack_count);

  // GRANTACK QUEUE
  // Every accepted Grant, with or without error, is acknowledged in order.
  // GrantAcks always pass through the queue, which keeps the SRSP sender and
  // its credit counter off the GNT input path.
  assign ack_incoming.id = home_gnt_flit_i.id;
  assign ack_incoming.line_addr = gnt_line_addr;
  assign ack_empty = ack_count == '0;

  amu_coh_fifo #(
      .DEPTH(GNT_CREDITS),
      .T    (ack_entry_t)
  ) u_ack_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (gnt_accept),
      .push_data_i(ack_incoming),
      .pop_i      (ack_send),
      .head_o     (ack_head),
      .count_o    (ack_count)
  );

  // SRSP FLIT
  // Snoop answers go ahead of GrantAcks. SnpRespData takes its credit when
  // its line read is set up and takes the flit register in the cycle the
  // line arrives, so nothing else loads the flit in that cycle.
  assign srsp_credit_available = srsp_credit_i;
  assign srsp_spend_o = srsp_spend;

  assign snp_plain = snp_answer_i.valid && !snp_answer_i.data;
  assign ack_send = !ack_empty && srsp_credit_available && !snp_answer_i.valid && !snp_flight_q;
  assign srsp_spend = snp_answer_i.valid || ack_send;
  assign srsp_credit_o = srsp_credit_available;
  assign srsp_flit_free_o = !snp_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srsp_valid_q <= 1'b0;
      snp_flight_q <= 1'b0;
    end else begin
      srsp_valid_q <= snp_flight_q || snp_plain || ack_send;
      snp_flight_q <= snp_read_gnt_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_read_gnt_o) begin
      snp_flight_line_q <= snp_read_i.line_addr;
    end
    if (snp_flight_q) begin
      srsp_flit_q.kind <= SRSP_SNP_RESP_DATA;
      srsp_flit_q.id <= '0;
      srsp_flit_q.line_addr <= snp_flight_line_q;
    end else if (snp_plain) begin
      srsp_flit_q.kind <= SRSP_SNP_RESP;
      srsp_flit_q.id <= '0;
      srsp_flit_q.line_addr <= snp_answer_i.line_addr;
    end else if (ack_send) begin
      srsp_flit_q.kind <= SRSP_GRANT_ACK;
      srsp_flit_q.id <= ack_head.id;
      srsp_flit_q.line_addr <= ack_head.line_addr;
    end
  end

  // The flit is valid for one cycle after it is loaded, so its data needs no
  // enable and is simply zero unless a SnpRespData line arrives.
  always_ff @(posedge clk_i) begin
    srsp_flit_q.data <= snp_flight_q ? victim_data_i.data : '0;
  end

  assign home_srsp_valid_o = srsp_valid_q;
  assign home_srsp_flit_o  = srsp_flit_q;

  // VICTIM READ PORT
  // A snoop release read goes ahead of a writeback read.
  always_comb begin
    victim_req_o = wb_victim_req;
    if (snp_read_i.valid) begin
      victim_req_o.valid = 1'b1;
      victim_req_o.slot  = snp_read_i.slot;
    end
    wb_victim_data = victim_data_i;
    wb_victim_data.valid = victim_data_i.valid && !snp_flight_q;
  end

  assign snp_read_gnt_o = victim_gnt_i && snp_read_i.valid;
  assign wb_victim_gnt  = victim_gnt_i && !snp_read_i.valid;

  // WRITEBACK
  amu_writeback #(
      .WB_IDS(WB_IDS)
  ) u_writeback (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .evict_i        (evict_i),
      .evict_ready_o  (evict_ready_o),
      .wb_ack_o       (wb_ack_o),
      .victim_req_o   (wb_victim_req),
      .victim_gnt_i   (wb_victim_gnt),
      .victim_data_i  (wb_victim_data),
      .home_wb_valid_o(home_wb_valid_o),
      .home_wb_flit_o (home_wb_flit_o),
      .wb_credit_i    (wb_credit_i),
      .wb_spend_o     (wb_spend_o),
      .ack_valid_i    (wb_ack_beat),
      .ack_id_i       (home_rsp_flit_i.id),
      .ack_hit_o      (wb_ack_hit),
      .idle_o         (wb_idle)
  );

  // RSP CHANNEL
  assign rsp_take = rsp_take_i;
  assign wb_ack_beat = rsp_take && home_rsp_flit_i.kind == HRSP_WB_ACK;
  assign wb_ack_stray = wb_ack_beat && !wb_ack_hit;

  assign rsp_retry = rsp_take && home_rsp_flit_i.kind == HRSP_RETRY;
  assign retry_stray = rsp_retry && !retry_hit;

  // PROTOCOL ERRORS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_err_q <= 1'b0;
    end else begin
      proto_err_q <= gnt_stray || retry_stray || wb_ack_stray || snp_proto_err_i;
    end
  end

  assign proto_err_o = proto_err_q;

  // STATUS
  assign idle_o = fetch_idle && wb_idle && ack_empty && !srsp_valid_q && !grant_q.valid
      && !snp_flight_q;

  // ASSERTIONS
  `AMU_ASSERT(a_gnt_fill_room, (gnt_accept && !home_gnt_flit_i.error) |-> fill_free_any)
  `AMU_ASSERT(a_gnt_fill_alloc_onehot, $onehot0(fill_alloc))
  `AMU_ASSERT(a_fill_release_busy, fill_release_i.valid |-> (fill_free & fill_busy_q) != '0)
  `AMU_ASSERT(a_fill_release_not_new, (fill_free & fill_alloc) == '0)
  `AMU_ASSERT(a_ack_room, gnt_accept |-> ack_count < ACK_COUNT_W'(GNT_CREDITS))
  `AMU_ASSERT(
      a_grant_fill_idx,
      (grant_o.valid && !grant_o.error) |-> ((fill_busy_q >> grant_o.fill_idx) & FILL_BUFS'(1)) != '0)
  `AMU_ASSERT(a_srsp_plain_room, snp_plain |-> srsp_credit_available && !snp_flight_q)
  `AMU_ASSERT(a_srsp_data_credit, snp_answer_i.valid |-> srsp_credit_available)
  `AMU_ASSERT(a_srsp_one_load, !(snp_flight_q && (snp_plain || ack_send)))
  `AMU_ASSERT(a_snp_flight_data, snp_flight_q |-> victim_data_i.valid)
  `AMU_ASSERT(a_snp_read_held, snp_read_i.valid && !snp_read_gnt_o |=> snp_read_i.valid && $stable
                               (snp_read_i.slot))
  `AMU_ASSERT(a_gnt_take_beat, gnt_take_i |-> gnt_beat)
  `AMU_ASSERT_KNOWN(a_release_known, fill_release_i.valid)
  `AMU_ASSERT_KNOWN(a_outputs_known, {home_srsp_valid_o, grant_o.valid, proto_err_o, idle_o})

endmodule
