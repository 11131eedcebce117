  // DATA: LINE BUFFERS
  // A reference copy of every line and WriteUnique mask. Each cycle drives
  // random WB, memory and snoop writes and reads. The model applies the
  // write that the arbitration rules grant and checks the flits of each read
  // in the next cycle against the lines as they were before that cycle's write.
  line_data_t ref_line[TB_TRACKERS];
  byte_mask_t ref_mask[TB_WB_TRACKERS];

  function automatic line_data_t random_line();
    line_data_t line;
    for (int w = 0; w < LINE_W / 32; w++) line[w*32+:32] = $urandom();
    return line;
  endfunction

  function automatic line_data_t apply_mask(line_data_t old, line_data_t data, byte_mask_t en);
    for (int b = 0; b < LINE_BYTES; b++) if (en[b]) old[b*8+:8] = data[b*8+:8];
    return old;
  endfunction

  task automatic data_random(int unsigned cycles);
    bit          rd_pending = 0;
    hn_buf_rd_t  rd_last;
    line_data_t  rd_expect;
    byte_mask_t  rd_mask_expect;
    int unsigned mem_wait = 0;
    int unsigned snp_wait = 0;
    int unsigned reads = 0;
    int unsigned merges = 0;
    int unsigned both_waiting = 0;

    // Every line starts known through a WB or memory write.
    for (int t = 0; t < TB_TRACKERS; t++) begin
      if (t >= TB_REQ_TRACKERS && t < TB_REQ_TRACKERS + TB_WB_TRACKERS) begin
        wb_wr = '{valid: 1'b1, trk: trk_t'(t), byte_en: '1, data: random_line()};
        ref_line[t] = wb_wr.data;
        ref_mask[t-TB_REQ_TRACKERS] = '1;
      end else begin
        mem_wr_in = '{valid: 1'b1, trk: trk_t'(t), merge: 1'b0, data: random_line()};
        #1;
        check(mem_wr_ready, "memory write refused with nothing else waiting");
        ref_line[t] = mem_wr_in.data;
      end
      tick();
      wb_wr = '0;
      mem_wr_in = '0;
    end

    // Stimulus stops after the given cycles, and the loop runs on until
    // every held write has gone and the last read is checked.
    for (int n = 0; n < cycles || mem_wr_in.valid || snp_wr.valid || rd_pending; n++) begin
      hn_buf_rd_t rd;
      bit         mem_go;
      bit         snp_go;
      bit         more = n < cycles;

      // Read flits of the last cycle's read
      if (rd_pending) begin
        check(gnt_valid == rd_last.gnt && mwr_valid == rd_last.mwr, "read flit valids wrong");
        if (rd_last.gnt) begin
          check(
              gnt_flit.node == rd_last.gnt_node && gnt_flit.id == rd_last.gnt_id
                && gnt_flit.state == rd_last.gnt_state && gnt_flit.error == rd_last.gnt_error,
              "GNT header wrong");
          check(gnt_flit.data == rd_expect, $sformatf("GNT data of tracker %0d wrong", rd_last.trk
                ));
        end
        if (rd_last.mwr) begin
          check(mwr_flit.tag == rd_last.mwr_slot && mwr_flit.line_addr == rd_last.mwr_line,
                "MWR header wrong");
          check(mwr_flit.mask == rd_mask_expect, "MWR mask wrong");
          check(mwr_flit.data == rd_expect, $sformatf("MWR data of tracker %0d wrong", rd_last.trk
                ));
        end
      end else begin
        check(!gnt_valid && !mwr_valid, "flit without a read");
      end

      // New stimulus. Held memory and snoop writes keep their content.
      wb_wr = '0;
      if (more && $urandom_range(3) == 0) begin
        int t = TB_REQ_TRACKERS + $urandom_range(TB_WB_TRACKERS - 1);
        wb_wr = '{
            valid: 1'b1,
            trk: trk_t'(t),
            byte_en: {$urandom(), $urandom()},
            data: random_line()
        };
      end
      if (more && !mem_wr_in.valid && $urandom_range(2) == 0) begin
        int t = $urandom_range(TB_TRACKERS - 1);
        mem_wr_in = '{valid: 1'b1, trk: trk_t'(t), merge: 1'b0, data: random_line()};
      end
      if (more && !snp_wr.valid && $urandom_range(2) == 0) begin
        int t = $urandom_range(TB_TRACKERS - 1);
        bit is_wb = t >= TB_REQ_TRACKERS && t < TB_REQ_TRACKERS + TB_WB_TRACKERS;
        snp_wr = '{
            valid: 1'b1,
            trk: trk_t'(t),
            merge: is_wb && 1'($urandom_range(1)),
            data: random_line()
        };
      end
      rd = '0;
      if (more && $urandom_range(1) == 0) begin
        int t = $urandom_range(TB_TRACKERS - 1);
        bit is_wb = t >= TB_REQ_TRACKERS && t < TB_REQ_TRACKERS + TB_WB_TRACKERS;
        rd.valid = 1'b1;
        rd.trk = trk_t'(t);
        rd.gnt = 1'($urandom_range(1));
        rd.mwr = !rd.gnt || 1'($urandom_range(1));
        rd.gnt_node = node_t'($urandom());
        rd.gnt_id = id_t'($urandom());
        rd.gnt_state = hn_gnt_state_e'($urandom_range(2));
        rd.gnt_error = 1'($urandom());
        rd.mwr_slot = slot_t'($urandom());
        rd.mwr_line = {10'($urandom()), 32'($urandom())};
        rd.mwr_masked = is_wb && 1'($urandom_range(1));
      end
      buf_rd = rd;
      #1;

      // Arbitration: WB always goes, memory and snoop data take turns.
      check(!(wb_wr.valid && (mem_wr_ready || snp_wr_ready)), "ready beside a WB write");
      mem_go = mem_wr_in.valid && mem_wr_ready;
      snp_go = snp_wr.valid && snp_wr_ready;
      check(!(mem_go && snp_go), "memory and snoop writes granted together");
      if (!wb_wr.valid && (mem_wr_in.valid || snp_wr.valid)) begin
        check(mem_go || snp_go, "a waiting write was not granted in a free cycle");
      end
      if (mem_wr_in.valid && snp_wr.valid && !wb_wr.valid) both_waiting++;
      mem_wait = mem_go ? 0 : (mem_wr_in.valid ? mem_wait + int'(!wb_wr.valid) : 0);
      snp_wait = snp_go ? 0 : (snp_wr.valid ? snp_wait + int'(!wb_wr.valid) : 0);
      check(mem_wait <= 1 && snp_wait <= 1, "memory or snoop write passed over twice");

      // Expected read result, then this cycle's write
      rd_pending = rd.valid;
      if (rd.valid) begin
        rd_last = rd;
        rd_expect = ref_line[int'(rd.trk)];
        rd_mask_expect = rd.mwr_masked ? ref_mask[int'(rd.trk)-TB_REQ_TRACKERS] : '1;
        reads++;
      end
      if (wb_wr.valid) begin
        ref_line[int'(wb_wr.trk)] =
            apply_mask(ref_line[int'(wb_wr.trk)], wb_wr.data, wb_wr.byte_en);
        ref_mask[int'(wb_wr.trk)-TB_REQ_TRACKERS] = wb_wr.byte_en;
      end else if (mem_go) begin
        ref_line[int'(mem_wr_in.trk)] = mem_wr_in.data;
      end else if (snp_go) begin
        byte_mask_t en = '1;
        if (snp_wr.merge) begin
          en = ~ref_mask[int'(snp_wr.trk)-TB_REQ_TRACKERS];
          merges++;
        end
        ref_line[int'(snp_wr.trk)] = apply_mask(ref_line[int'(snp_wr.trk)], snp_wr.data, en);
      end
      tick();
      if (mem_go) mem_wr_in = '0;
      if (snp_go) snp_wr = '0;
    end
    wb_wr  = '0;
    buf_rd = '0;
    check(reads > cycles / 4 && merges > 10 && both_waiting > 10, $sformatf(
          "data test too thin: %0d reads, %0d merges, %0d contended cycles",
          reads,
          merges,
          both_waiting
          ));
    $display("INFO line buffer: %0d reads, %0d merges, %0d contended cycles", reads, merges,
             both_waiting);
  endtask

  // MEMORY: MRD
  task automatic mem_mrd();
    hn_mrd_req_t req;
    req = '{valid: 1'b1, trk: trk_t'(5), line_addr: {10'($urandom()), 32'($urandom())}};
    mrd_req = req;
    mrd_credit_ok = 1'b0;
    #1;
    check(!mrd_ready && !mrd_send, "MRD sent without a credit");
    tick();
    check(!mrd_valid, "MRD valid without a credit");
    mrd_credit_ok = 1'b1;
    #1;
    check(mrd_ready && mrd_send, "MRD not sent with a credit");
    tick();
    check(mrd_valid && mrd_flit.tag == req.trk && mrd_flit.line_addr == req.line_addr,
          "MRD flit wrong in the cycle after the send");
    // Back-to-back requests leave one per cycle.
    req.trk = trk_t'(6);
    mrd_req = req;
    tick();
    check(mrd_valid && mrd_flit.tag == trk_t'(6), "second MRD not in the next cycle");
    mrd_req = '0;
    tick();
    check(!mrd_valid, "MRD valid for more than one cycle");
    mrd_credit_ok = 1'b0;
  endtask

  // MEMORY: WRITE SLOTS AND MRSP
  hn_slot_take_t slot_kept[TB_WRITE_SLOTS];
  bit            slot_busy[TB_WRITE_SLOTS];

  task automatic take_slot();
    hn_slot_take_t take;
    check(slot_avail, "no slot offered while one is free");
    check(int'(slot_free) < TB_WRITE_SLOTS && !slot_busy[int'(slot_free)], "offered slot is busy");
    take = '{
        valid: 1'b1,
        slot: slot_free,
        line_addr: {10'($urandom()), 32'($urandom())},
        node: node_t'($urandom()),
        id: id_t'($urandom()),
        op: hn_op_e'($urandom_range(8))
    };
    slot_take = take;
    slot_kept[int'(take.slot)] = take;
    slot_busy[int'(take.slot)] = 1;
    tick();
    slot_take = '0;
  endtask

  // Puts one MRSP flit at the head until it is popped and returns the
  // error event that follows.
  task automatic mrsp(hn_mrsp_flit_t flit, output hn_err_evt_t err, output bit done_seen,
                      output hn_mem_done_t done);
    mem_head_valid = 1'b1;
    mem_head = flit;
    done_seen = 0;
    #1;
    while (!mem_pop) begin
      check(!mem_done.valid, "mem_done before the pop");
      tick();
      #1;
    end
    done_seen = mem_done.valid;
    done = mem_done;
    tick();
    mem_head_valid = 1'b0;
    mem_head = random_mrsp();
    err = mem_err;
    tick();
    check(mem_err.bits == '0, "error event longer than a cycle");
  endtask

  task automatic mem_slots();
    hn_err_evt_t   err;
    hn_mem_done_t  done;
    bit            done_seen;
    hn_mrsp_flit_t flit;
    bit            seen      [TB_WRITE_SLOTS];

    tick();
    // Every slot can be taken, each once, in back-to-back cycles.
    for (int n = 0; n < TB_WRITE_SLOTS; n++) take_slot();
    check(!slot_avail, "slot offered with every slot busy");
    foreach (slot_busy[s]) check(slot_busy[s], "a slot was offered twice");

    // Ack without error frees the slot and raises nothing.
    flit = '{kind: MRSP_WRITE_ACK, tag: trk_t'(2), error: 1'b0, data: random_line()};
    mrsp(flit, err, done_seen, done);
    slot_busy[2] = 0;
    check(err.bits == '0 && !done_seen, "clean write ack raised an event");
    check(slot_avail && slot_free == slot_t'(2), "freed slot 2 not offered");

    // Ack of a free slot: PROTOCOL and nothing changes.
    flit.tag = trk_t'(2);
    mrsp(flit, err, done_seen, done);
    check(err.bits == 5'b00001, "ack of a free slot did not raise PROTOCOL alone");
    check(slot_avail && slot_free == slot_t'(2), "ack of a free slot changed the offer");
    flit.tag = trk_t'(TB_WRITE_SLOTS);
    mrsp(flit, err, done_seen, done);
    check(err.bits == 5'b00001, "ack of a slot out of range did not raise PROTOCOL");

    // Write error reports the slot's record.
    flit = '{kind: MRSP_WRITE_ACK, tag: trk_t'(1), error: 1'b1, data: random_line()};
    mrsp(flit, err, done_seen, done);
    slot_busy[1] = 0;
    check(
        err.bits == 5'b10000 && err.node == slot_kept[1].node && err.id == slot_kept[1].id
          && err.op == slot_kept[1].op && err.line_addr == slot_kept[1].line_addr,
        "write error does not carry the slot's node, id, opcode and line");
    take_slot();
    take_slot();
    check(!slot_avail, "slot offered with every slot busy again");

    // Read data waits for the line buffer, and done comes with the write.
    flit = '{kind: MRSP_READ_DATA, tag: trk_t'(11), error: 1'b0, data: random_line()};
    mem_wr_out_ready = 1'b0;
    fork
      mrsp(flit, err, done_seen, done);
      begin
        repeat (3) begin
          #1;
          check(
              mem_wr_out.valid && mem_wr_out.trk == flit.tag && mem_wr_out.data == flit.data
                && !mem_wr_out.merge,
              "read data not offered to the line buffer");
          tick();
        end
        mem_wr_out_ready = 1'b1;
      end
    join
    check(done_seen && done.trk == flit.tag && !done.error, "mem_done not with the write");
    check(err.bits == '0, "read data raised an error");

    // A read error skips the write.
    flit = '{kind: MRSP_READ_DATA, tag: trk_t'(3), error: 1'b1, data: random_line()};
    mem_wr_out_ready = 1'b0;
    mem_head_valid = 1'b1;
    mem_head = flit;
    #1;
    check(mem_pop && !mem_wr_out.valid, "read error not popped at once without a write");
    check(mem_done.valid && mem_done.error && mem_done.trk == flit.tag, "read error not done");
    tick();
    mem_head_valid = 1'b0;
    tick();
    check(mem_err.bits == '0, "read error raised an event in the memory unit");

    // Free every slot in random order, with the slot record checked again.
    foreach (seen[s]) seen[s] = 0;
    for (int n = 0; n < TB_WRITE_SLOTS; n++) begin
      int s;
      do s = $urandom_range(TB_WRITE_SLOTS - 1); while (seen[s]);
      seen[s] = 1;
      flit = '{kind: MRSP_WRITE_ACK, tag: trk_t'(s), error: 1'b1, data: random_line()};
      mrsp(flit, err, done_seen, done);
      slot_busy[s] = 0;
      check(err.bits == 5'b10000 && err.line_addr == slot_kept[s].line_addr, $sformatf(
            "write error of slot %0d names the wrong line", s));
    end
    check(slot_avail, "no slot offered after every slot was freed");
  endtask
