// Flow of every transaction once its lookup has decided, with the answers to requesters.
module amu_hn_flow
  import amu_hn_pkg::*;
#(
    // The top-level sizes shadow the package defaults on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned REQ_TRACKERS = amu_hn_pkg::REQ_TRACKERS,
    parameter int unsigned WB_TRACKERS = amu_hn_pkg::WB_TRACKERS,
    parameter int unsigned BI_TRACKERS = amu_hn_pkg::BI_TRACKERS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  hn_rec_t       rec_i          [MAX_TRACKERS],
    input  hn_sf_result_t result_i,
    input  hn_trk_evt_t   error_start_i,
    output hn_trk_evt_t   restore_o,
    input  logic          restore_ready_i,
    input  hn_trk_evt_t   restored_i,
    output hn_trk_evt_t   end_o,
    // RETRY FROM INGRESS
    input  logic          retry_valid_i,
    input  hn_rsp_flit_t  retry_flit_i,
    output logic          retry_ready_o,
    // SNOOP UNIT
    output hn_fanout_t    fanout_o,
    input  logic          fanout_ready_i,
    input  hn_snp_done_t  snp_done_i,
    input  hn_gack_t      gack_i,
    // MEMORY AND LINE BUFFER
    output hn_mrd_req_t   mrd_o,
    input  logic          mrd_ready_i,
    input  hn_mem_done_t  mem_done_i,
    input  logic          slot_avail_i,
    input  slot_t         slot_free_i,
    output hn_slot_take_t slot_take_o,
    output hn_buf_rd_t    buf_rd_o,
    input  logic          gnt_credit_ok_i,
    input  logic          mwr_credit_ok_i,
    // RSP CHANNEL
    input  logic          rsp_credit_ok_i,
    output logic          rsp_send_o,
    output logic          rsp_valid_o,
    output hn_rsp_flit_t  rsp_flit_o,
    output hn_err_evt_t   err_o
);

  `include "amu_assert.svh"

  localparam int unsigned TRACKERS = REQ_TRACKERS + WB_TRACKERS + BI_TRACKERS;
  localparam int unsigned WB_BASE = REQ_TRACKERS;
  localparam int unsigned BI_BASE = REQ_TRACKERS + WB_TRACKERS;
  localparam int unsigned INDEX_W = $clog2(TRACKERS);
  localparam int unsigned REQ_INDEX_W = $clog2(REQ_TRACKERS);

  if (TRACKERS > MAX_TRACKERS || REQ_TRACKERS < 2) begin : g_size_check
    $error("amu_hn_flow needs 2 or more REQ trackers and at most %0d in all", MAX_TRACKERS);
  end

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [REQ_INDEX_W-1:0] req_index_t;

  localparam trk_vec_t REQ_POOL = trk_vec_t'((TRACKERS)'(1) << REQ_TRACKERS) - trk_vec_t'(1);
  localparam trk_vec_t BI_POOL = ~(trk_vec_t'((TRACKERS)'(1) << BI_BASE) - trk_vec_t'(1));
  localparam trk_vec_t WB_POOL = ~REQ_POOL & ~BI_POOL;

  function automatic trk_vec_t trk_bit(input logic valid, input trk_t trk);
    trk_vec_t vec;
    for (int t = 0; t < TRACKERS; t++) begin
      vec[t] = valid && trk == trk_t'(t);
    end
    return vec;
  endfunction

  function automatic logic has(input trk_vec_t vec, input trk_t trk);
    return |(vec & trk_bit(1'b1, trk));
  endfunction

  // RECORD CLASSES
  trk_vec_t read_once;
  trk_vec_t write_unique;

  always_comb begin
    for (int t = 0; t < TRACKERS; t++) begin
      read_once[t]    = rec_i[t].op == OP_READ_ONCE;
      write_unique[t] = rec_i[t].op == OP_WRITE_UNIQUE;
    end
  end

  // FLOW STATE
  trk_vec_t active_q;  // flow started, not ended
  trk_vec_t active_d;
  trk_vec_t snoop_wait_q;  // fan-out asked, answers not all in
  trk_vec_t snoop_wait_d;
  trk_vec_t read_later_q;  // owner may give the data, else read memory
  trk_vec_t read_later_d;
  trk_vec_t mem_wait_q;  // memory read asked, data not yet in
  trk_vec_t mem_wait_d;
  trk_vec_t data_q;  // Grant data in the line buffer, or a read error
  trk_vec_t data_d;
  trk_vec_t gnt_owed_q;
  trk_vec_t gnt_owed_d;
  trk_vec_t gnt_error_q;
  trk_vec_t gnt_error_d;
  trk_vec_t gack_wait_q;
  trk_vec_t gack_wait_d;
  trk_vec_t mwr_owed_q;
  trk_vec_t mwr_owed_d;
  trk_vec_t mwr_masked_q;
  trk_vec_t mwr_masked_d;
  trk_vec_t answer_owed_q;  // WbAck or Comp
  trk_vec_t answer_owed_d;
  trk_vec_t restore_wait_q;
  trk_vec_t restore_wait_d;
  hn_gnt_state_e [TRACKERS-1:0] gnt_state_q;

  trk_vec_t todo;
  trk_vec_t todo_but_gack;
  trk_vec_t done;
  trk_vec_t only_gack;

  // EVENTS
  logic result_req;
  logic result_wb;
  logic victim_start;
  logic snoop_read;
  logic gack_waiting;
  logic gack_match;
  logic gack_ok;
  trk_vec_t result_start;
  trk_vec_t victim_hit;
  trk_vec_t error_hit;
  trk_vec_t snoop_done_hit;
  trk_vec_t mem_done_hit;
  trk_vec_t gack_hit;
  trk_vec_t restored_hit;
  trk_vec_t read_gnt_hit;
  trk_vec_t read_mwr_hit;
  trk_vec_t answer_hit;
  trk_vec_t end_hit;

  // SENDERS
  trk_vec_t fanout_waiting;
  logic mrd_direct_valid;
  req_index_t mrd_direct_trk;
  logic [REQ_TRACKERS-1:0] mrd_defer;
  req_index_t mrd_index;
  logic [REQ_TRACKERS-1:0] mrd_waiting;
  req_index_t restore_index;
  logic answer_sent;
  trk_t answer_trk;

  assign result_req = result_i.valid && int'(result_i.trk) < REQ_TRACKERS;
  assign result_wb = result_i.valid && int'(result_i.trk) >= REQ_TRACKERS;
  assign victim_start = result_i.valid && result_i.victim;
  assign snoop_read = snp_done_i.valid && has(read_later_q, snp_done_i.trk) && !snp_done_i.got_data;

  assign gack_waiting = has(gack_wait_q, gack_i.trk);
  assign gack_match = gack_i.hit && gack_waiting && rec_i[gack_i.trk].node == gack_i.node &&
      rec_i[gack_i.trk].id == gack_i.id;
  assign gack_ok = gack_i.valid && gack_match;

  assign result_start = trk_bit(result_i.valid, result_i.trk);
  assign victim_hit = trk_bit(victim_start, result_i.bi_trk);
  assign error_hit = trk_bit(error_start_i.valid, error_start_i.trk);
  assign snoop_done_hit = trk_bit(snp_done_i.valid, snp_done_i.trk);
  assign mem_done_hit = trk_bit(mem_done_i.valid, mem_done_i.trk);
  assign gack_hit = trk_bit(gack_ok, gack_i.trk);
  assign restored_hit = trk_bit(restored_i.valid, restored_i.trk);
  assign read_gnt_hit = trk_bit(buf_rd_o.valid && buf_rd_o.gnt, buf_rd_o.trk);
  assign read_mwr_hit = trk_bit(buf_rd_o.valid && buf_rd_o.mwr, buf_rd_o.trk);
  assign answer_hit = trk_bit(answer_sent, answer_trk);
  assign end_hit = trk_bit(end_o.valid, end_o.trk);

  // FAN-OUT
  amu_hn_flow_fanout #(
      .TRACKERS(TRACKERS),
      .INDEX_W (INDEX_W)
  ) u_fanout (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rec_i         (rec_i),
      .result_i      (result_i),
      .fanout_o      (fanout_o),
      .fanout_ready_i(fanout_ready_i),
      .waiting_o     (fanout_waiting)
  );

  // MEMORY READS
  // A read at the lookup goes first when an owner's answer asks for one in
  // the same cycle.
  assign mrd_direct_valid = (result_i.valid && result_i.mem_read) || snoop_read;
  assign mrd_direct_trk = req_index_t'((result_i.valid && result_i.mem_read) ?
      result_i.trk : snp_done_i.trk);
  assign mrd_defer = (result_i.valid && result_i.mem_read && snoop_read) ?
      snoop_done_hit[REQ_TRACKERS-1:0] : '0;

  /* verilator lint_off PINCONNECTEMPTY */
  amu_hn_flow_send #(
      .WIDTH  (REQ_TRACKERS),
      .INDEX_W(REQ_INDEX_W)
  ) u_mrd_send (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .direct_valid_i(mrd_direct_valid),
      .direct_index_i(mrd_direct_trk),
      .defer_i       (mrd_defer),
      .ready_i       (mrd_ready_i),
      .valid_o       (mrd_o.valid),
      .index_o       (mrd_index),
      .direct_o      (),
      .waiting_o     (mrd_waiting)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign mrd_o.trk       = trk_t'(mrd_index);
  assign mrd_o.line_addr = rec_i[trk_t'(mrd_index)].line_addr;

  // RESTORE LOOKUPS
  /* verilator lint_off PINCONNECTEMPTY */
  amu_hn_flow_send #(
      .WIDTH  (REQ_TRACKERS),
      .INDEX_W(REQ_INDEX_W)
  ) u_restore_send (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .direct_valid_i(mem_done_i.valid && mem_done_i.error),
      .direct_index_i(req_index_t'(mem_done_i.trk)),
      .defer_i       ('0),
      .ready_i       (restore_ready_i),
      .valid_o       (restore_o.valid),
      .index_o       (restore_index),
      .direct_o      (),
      .waiting_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign restore_o.trk = trk_t'(restore_index);

  // LINE BUFFER READS
  amu_hn_flow_read #(
      .TRACKERS(TRACKERS),
      .INDEX_W (INDEX_W)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_i          (rec_i),
      .gnt_ready_i    (gnt_owed_q & data_q & ~snoop_wait_q & ~mem_wait_q),
      .mwr_ready_i    (mwr_owed_q & ~snoop_wait_q),
      .gnt_state_i    (gnt_state_q),
      .gnt_error_i    (gnt_error_q),
      .mwr_masked_i   (mwr_masked_q),
      .gnt_credit_ok_i(gnt_credit_ok_i),
      .mwr_credit_ok_i(mwr_credit_ok_i),
      .slot_avail_i   (slot_avail_i),
      .slot_free_i    (slot_free_i),
      .buf_rd_o       (buf_rd_o),
      .slot_take_o    (slot_take_o)
  );

  // ANSWERS ON RSP
  hn_rec_t wb_rec[WB_TRACKERS];

  always_comb begin
    for (int w = 0; w < WB_TRACKERS; w++) begin
      wb_rec[w] = rec_i[WB_BASE+w];
    end
  end

  amu_hn_flow_rsp #(
      .REQ_TRACKERS(REQ_TRACKERS),
      .WB_TRACKERS (WB_TRACKERS)
  ) u_rsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .retry_valid_i  (retry_valid_i),
      .retry_flit_i   (retry_flit_i),
      .retry_ready_o  (retry_ready_o),
      .answer_i       (answer_owed_q[WB_BASE+:WB_TRACKERS]),
      .wb_rec_i       (wb_rec),
      .rsp_credit_ok_i(rsp_credit_ok_i),
      .rsp_send_o     (rsp_send_o),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_flit_o     (rsp_flit_o),
      .sent_o         (answer_sent),
      .sent_trk_o     (answer_trk)
  );

  // FLOWS
  // Every tracker owns a set of wait bits. Its start sets them from the
  // lookup result, its events clear them, and it is done once none is left.
  always_comb begin
    active_d       = active_q;
    snoop_wait_d   = snoop_wait_q;
    read_later_d   = read_later_q;
    mem_wait_d     = mem_wait_q;
    data_d         = data_q;
    gnt_owed_d     = gnt_owed_q;
    gnt_error_d    = gnt_error_q;
    gack_wait_d    = gack_wait_q;
    mwr_owed_d     = mwr_owed_q;
    mwr_masked_d   = mwr_masked_q;
    answer_owed_d  = answer_owed_q;
    restore_wait_d = restore_wait_q;

    for (int t = 0; t < TRACKERS; t++) begin
      // Lookup decided
      if (result_start[t] && REQ_POOL[t]) begin
        active_d[t]     = 1'b1;
        snoop_wait_d[t] = result_i.snoop;
        read_later_d[t] = result_i.owner_data;
        mem_wait_d[t]   = result_i.mem_read;
        gnt_owed_d[t]   = 1'b1;
      end
      if (result_start[t] && WB_POOL[t]) begin
        active_d[t]      = 1'b1;
        snoop_wait_d[t]  = result_i.snoop;
        mwr_owed_d[t]    = write_unique[t] || result_i.write_mem;
        mwr_masked_d[t]  = write_unique[t];
        answer_owed_d[t] = !write_unique[t];
      end
      if (victim_hit[t]) begin
        active_d[t]     = 1'b1;
        snoop_wait_d[t] = 1'b1;
      end

      // Error allocations are answered without a lookup
      if (error_hit[t]) begin
        active_d[t]      = 1'b1;
        data_d[t]        = REQ_POOL[t];
        gnt_owed_d[t]    = REQ_POOL[t];
        gnt_error_d[t]   = REQ_POOL[t];
        answer_owed_d[t] = WB_POOL[t];
      end

      // Snoop answers all in. An owner that gave no data leaves the read to
      // memory, and data from an owner or victim holder goes to memory too.
      if (snoop_done_hit[t]) begin
        snoop_wait_d[t] = 1'b0;
        read_later_d[t] = 1'b0;
        if (read_later_q[t] && !snp_done_i.got_data) begin
          mem_wait_d[t] = 1'b1;
        end
        if (read_later_q[t] && snp_done_i.got_data) begin
          data_d[t]     = 1'b1;
          mwr_owed_d[t] = 1'b1;
        end
        if (BI_POOL[t] && snp_done_i.got_data) begin
          mwr_owed_d[t] = 1'b1;
        end
        if (WB_POOL[t] && snp_done_i.got_data) begin
          mwr_masked_d[t] = 1'b0;
        end
      end

      // Memory data, or a read error that turns the Grant into an error
      if (mem_done_hit[t]) begin
        mem_wait_d[t] = 1'b0;
        data_d[t]     = 1'b1;
        if (mem_done_i.error) begin
          gnt_error_d[t]    = 1'b1;
          restore_wait_d[t] = 1'b1;
        end
      end

      // Line buffer read
      if (read_gnt_hit[t]) begin
        gnt_owed_d[t]  = 1'b0;
        gack_wait_d[t] = !read_once[t];
      end
      if (read_mwr_hit[t]) begin
        mwr_owed_d[t] = 1'b0;
        if (write_unique[t]) begin
          answer_owed_d[t] = 1'b1;
        end
      end

      if (answer_hit[t]) begin
        answer_owed_d[t] = 1'b0;
      end
      if (gack_hit[t]) begin
        gack_wait_d[t] = 1'b0;
      end
      if (restored_hit[t]) begin
        restore_wait_d[t] = 1'b0;
      end

      if (end_hit[t]) begin
        active_d[t]     = 1'b0;
        data_d[t]       = 1'b0;
        gnt_error_d[t]  = 1'b0;
        mwr_masked_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= '0;
      snoop_wait_q   <= '0;
      read_later_q   <= '0;
      mem_wait_q     <= '0;
      data_q         <= '0;
      gnt_owed_q     <= '0;
      gnt_error_q    <= '0;
      gack_wait_q    <= '0;
      mwr_owed_q     <= '0;
      mwr_masked_q   <= '0;
      answer_owed_q  <= '0;
      restore_wait_q <= '0;
    end else begin
      active_q       <= active_d;
      snoop_wait_q   <= snoop_wait_d;
      read_later_q   <= read_later_d;
      mem_wait_q     <= mem_wait_d;
      data_q         <= data_d;
      gnt_owed_q     <= gnt_owed_d;
      gnt_error_q    <= gnt_error_d;
      gack_wait_q    <= gack_wait_d;
      mwr_owed_q     <= mwr_owed_d;
      mwr_masked_q   <= mwr_masked_d;
      answer_owed_q  <= answer_owed_d;
      restore_wait_q <= restore_wait_d;
    end
  end

  // The granted state is only read while the Grant is owed.
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < REQ_TRACKERS; t++) begin
      if (result_start[t]) begin
        gnt_state_q[t] <= result_i.grant_state;
      end
    end
  end

  for (genvar t = REQ_TRACKERS; t < TRACKERS; t++) begin : g_no_grant
    assign gnt_state_q[t] = GNT_INVALID;
  end

  // END PICK
  logic   gack_end;
  index_t end_index;

  assign todo_but_gack = snoop_wait_q | read_later_q | mem_wait_q | gnt_owed_q | mwr_owed_q |
      answer_owed_q | restore_wait_q;
  assign todo = todo_but_gack | gack_wait_q;
  assign done = active_q & ~todo;
  assign only_gack = active_q & gack_wait_q & ~todo_but_gack;
  assign gack_end = gack_ok && has(only_gack, gack_i.trk);

  amu_hn_flow_end #(
      .TRACKERS(TRACKERS),
      .INDEX_W (INDEX_W)
  ) u_end (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .done_i      (done),
      .gack_end_i  (gack_end),
      .gack_index_i(index_t'(gack_i.trk)),
      .end_valid_o (end_o.valid),
      .end_index_o (end_index)
  );

  assign end_o.trk = trk_t'(end_index);

  // ERROR EVENTS
  amu_hn_flow_err u_err (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_error_i(mem_done_i.valid && mem_done_i.error),
      .read_rec_i  (rec_i[mem_done_i.trk]),
      .stray_gack_i(gack_i.valid && !gack_match),
      .gack_node_i (gack_i.node),
      .gack_id_i   (gack_i.id),
      .gack_line_i (gack_i.line_addr),
      .err_o       (err_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  trk_vec_t granted_q;  // a Grant was read for the transaction
  trk_vec_t answered_q;  // a WbAck or Comp was sent for it
  logic     result_idle;
  logic     victim_idle;
  logic     error_idle;
  logic     snoop_expected;
  logic     snoop_data_expected;
  logic     mem_expected;
  logic     grant_first;
  logic     answer_first;
  logic     end_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q  <= '0;
      answered_q <= '0;
    end else begin
      granted_q  <= (granted_q | read_gnt_hit) & ~end_hit;
      answered_q <= (answered_q | answer_hit) & ~end_hit;
    end
  end

  assign result_idle = int'(result_i.trk) < BI_BASE && !has(active_q, result_i.trk);
  assign victim_idle = int'(result_i.bi_trk) >= BI_BASE && int'(result_i.bi_trk) < TRACKERS && !has(
      active_q, result_i.bi_trk
  );
  assign error_idle = int'(error_start_i.trk) < BI_BASE && !has(active_q, error_start_i.trk);
  assign snoop_expected = has(snoop_wait_q, snp_done_i.trk) && !has(fanout_waiting, snp_done_i.trk);
  assign snoop_data_expected = has(read_later_q, snp_done_i.trk) || !has(REQ_POOL, snp_done_i.trk);
  assign mem_expected = int'(mem_done_i.trk) < REQ_TRACKERS && has(
      mem_wait_q, mem_done_i.trk
  ) && !mrd_waiting[req_index_t'(mem_done_i.trk)];
  assign grant_first = has(REQ_POOL, buf_rd_o.trk) && !has(granted_q, buf_rd_o.trk);
  assign answer_first = has(WB_POOL, answer_trk) && !has(answered_q, answer_trk);
  assign end_clear = !has(todo, end_o.trk) || (gack_end && end_o.trk == gack_i.trk);

  `AMU_ASSERT_KNOWN(ResultValidKnown, result_i.valid)
  `AMU_ASSERT_KNOWN(ErrorStartKnown, error_start_i.valid)
  `AMU_ASSERT_KNOWN(SnoopDoneKnown, snp_done_i.valid)
  `AMU_ASSERT_KNOWN(MemDoneKnown, mem_done_i.valid)
  `AMU_ASSERT_KNOWN(GackKnown, gack_i.valid)
  `AMU_ASSERT_KNOWN(RestoredKnown, restored_i.valid)
  `AMU_ASSERT_KNOWN(EndKnown, end_o.valid)
  `AMU_ASSERT_KNOWN(FanoutValidKnown, fanout_o.valid)
  `AMU_ASSERT_KNOWN(MrdValidKnown, mrd_o.valid)
  `AMU_ASSERT_KNOWN(RestoreValidKnown, restore_o.valid)
  `AMU_ASSERT_KNOWN(ErrKnown, err_o.bits)

  // Starts
  `AMU_ASSERT(ResultTrackerIdle, result_i.valid |-> result_idle)
  `AMU_ASSERT(VictimTrackerIdle, victim_start |-> victim_idle)
  `AMU_ASSERT(ErrorTrackerIdle, error_start_i.valid |-> error_idle)
  `AMU_ASSERT(StartsDistinct,
              (result_start & (victim_hit | error_hit)) == '0 && (victim_hit & error_hit) == '0)
  `AMU_ASSERT(ResultNeverWaits, result_i.valid |-> !result_i.wait_way)
  `AMU_ASSERT(RequestHasData, result_req |-> result_i.mem_read != result_i.owner_data)
  `AMU_ASSERT(WriteNeverReads, result_wb |-> !result_i.mem_read)
  `AMU_ASSERT(StaleWritesNothing, result_i.valid && result_i.stale |-> !result_i.write_mem)
  `AMU_ASSERT(
      MissSnoopsNobody,
      result_i.valid && !result_i.hit |-> !result_i.snoop && !result_i.owner_data && !result_i.write_mem)

  // Answers from the snoop unit and memory
  `AMU_ASSERT(SnoopDoneExpected, snp_done_i.valid |-> snoop_expected)
  `AMU_ASSERT(SnoopDataExpected, snp_done_i.valid && snp_done_i.got_data |-> snoop_data_expected)
  `AMU_ASSERT(MemDoneExpected, mem_done_i.valid |-> mem_expected)
  `AMU_ASSERT(RestoredExpected, restored_i.valid |-> has(restore_wait_q, restored_i.trk))

  // Answers to requesters
  `AMU_ASSERT(OneGrantPerRequest, buf_rd_o.valid && buf_rd_o.gnt |-> grant_first)
  `AMU_ASSERT(OneAnswerPerWrite, answer_sent |-> answer_first)
  `AMU_ASSERT(RequestGranted, end_o.valid && has(REQ_POOL, end_o.trk) |-> has(granted_q, end_o.trk))
  `AMU_ASSERT(WriteAnswered, end_o.valid && has(WB_POOL, end_o.trk) |-> has(answered_q, end_o.trk))
  `AMU_ASSERT(GrantWithCredit, buf_rd_o.valid && buf_rd_o.gnt |-> gnt_credit_ok_i)
  `AMU_ASSERT(WriteWithCredit, buf_rd_o.valid && buf_rd_o.mwr |-> mwr_credit_ok_i && slot_avail_i)

  // Ends
  `AMU_ASSERT(EndOfActive, end_o.valid |-> has(active_q, end_o.trk))
  `AMU_ASSERT(EndAfterAnswers, end_o.valid |-> end_clear)
  `AMU_ASSERT(EndNotWithStart,
              end_o.valid |-> (end_hit & (result_start | victim_hit | error_hit)) == '0)
  `AMU_ASSERT(OneEndPerCycle, $onehot0(end_hit))
  `AMU_ASSERT(IdleHasNoWork, (~active_q & (todo | data_q)) == '0)

  `AMU_COVER(ReadError, mem_done_i.valid && mem_done_i.error)
  `AMU_COVER(StrayGrantAck, gack_i.valid && !gack_match)
  `AMU_COVER(ReadAfterOwner, snoop_read)
  `AMU_COVER(MaskedWrite, buf_rd_o.mwr && buf_rd_o.mwr_masked)
  `AMU_COVER(GrantAckEndsTracker, gack_end && end_o.trk == gack_i.trk)
`endif

endmodule
