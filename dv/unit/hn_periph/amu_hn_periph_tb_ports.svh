  // PORT PEER MODELS
  // The peer counts the credits it holds from the cycle the credit output
  // shows one, and the error and credit monitors record every cycle.
  int unsigned peer_credits[4];
  int unsigned credit_cycles[4][$];
  hn_err_evt_t err_seen[$];
  int unsigned err_cycles[$];

  always @(negedge clk) begin
    logic [3:0] credit_now;
    credit_now = {mrsp_credit, srsp_credit, wb_credit, req_credit};
    for (int ch = 0; ch < 4; ch++) begin
      if ($isunknown(credit_now[ch])) check(0, $sformatf("credit output %0d unknown", ch));
      if (credit_now[ch] === 1'b1) begin
        peer_credits[ch]++;
        credit_cycles[ch].push_back(cycle);
      end
    end
    if ($isunknown(ports_err)) check(0, "ports err_o unknown");
    else if (ports_err.bits != '0) begin
      err_seen.push_back(ports_err);
      err_cycles.push_back(cycle);
    end
  end

  function automatic hn_req_flit_t random_req();
    hn_req_flit_t f;
    f.node      = node_t'($urandom());
    f.opcode    = 2'($urandom_range(2));
    f.id        = id_t'($urandom());
    f.line_addr = {10'($urandom()), 32'($urandom())};
    return f;
  endfunction

  function automatic hn_wb_flit_t random_wb();
    hn_wb_flit_t f;
    f.node      = node_t'($urandom());
    f.kind      = 2'($urandom_range(2));
    f.id        = id_t'($urandom());
    f.line_addr = {10'($urandom()), 32'($urandom())};
    f.mask      = {$urandom(), $urandom()};
    for (int w = 0; w < LINE_W / 32; w++) f.data[w*32+:32] = $urandom();
    return f;
  endfunction

  function automatic hn_srsp_flit_t random_srsp();
    hn_srsp_flit_t f;
    f.node      = node_t'($urandom());
    f.kind      = 2'($urandom_range(2));
    f.state     = hn_snp_state_e'($urandom_range(1));
    f.id        = id_t'($urandom());
    f.line_addr = {10'($urandom()), 32'($urandom())};
    for (int w = 0; w < LINE_W / 32; w++) f.data[w*32+:32] = $urandom();
    return f;
  endfunction

  function automatic hn_mrsp_flit_t random_mrsp();
    hn_mrsp_flit_t f;
    f.kind  = hn_mrsp_kind_e'($urandom_range(1));
    f.tag   = trk_t'($urandom());
    f.error = 1'($urandom_range(1));
    for (int w = 0; w < LINE_W / 32; w++) f.data[w*32+:32] = $urandom();
    return f;
  endfunction

  // Sends one flit for a cycle on a channel, with or without a credit.
  task automatic send_flit(channel_e ch, hn_req_flit_t rf, hn_wb_flit_t wf, hn_srsp_flit_t sf,
                           hn_mrsp_flit_t mf);
    unique case (ch)
      CH_REQ: begin
        req_valid = 1'b1;
        req_flit  = rf;
      end
      CH_WB: begin
        wb_valid = 1'b1;
        wb_flit  = wf;
      end
      CH_SRSP: begin
        srsp_valid = 1'b1;
        srsp_flit  = sf;
      end
      default: begin
        mrsp_valid = 1'b1;
        mrsp_flit  = mf;
      end
    endcase
    if (peer_credits[ch] > 0) peer_credits[ch]--;
  endtask

  task automatic idle_inputs();
    req_valid  = 1'b0;
    wb_valid   = 1'b0;
    srsp_valid = 1'b0;
    mrsp_valid = 1'b0;
    req_flit   = random_req();
    wb_flit    = random_wb();
    srsp_flit  = random_srsp();
    mrsp_flit  = random_mrsp();
  endtask

  // Waits until every credit of the link-up grant and of earlier pops is in.
  task automatic settle(int unsigned cycles);
    repeat (cycles) begin
      idle_inputs();
      tick();
    end
  endtask

  // PORTS: RESET AND LINK-UP
  int unsigned link_cycle;

  task automatic ports_reset_and_link_up(int unsigned sweep_cycles);
    ports_rst_n = 1'b0;
    sweep_done  = 1'b0;
    out_credit  = '0;
    out_send    = '0;
    idle_inputs();
    repeat (3) begin
      // Flits and credits while in reset are never taken.
      req_valid  = 1'b1;
      out_credit = '1;
      tick();
      check(!mesh_link_up && !mem_link_up, "link-up high in reset");
      check(!req_credit && !wb_credit && !srsp_credit && !mrsp_credit, "credit returned in reset");
      check(!req_head_valid && !wb_head_valid && !srsp_head_valid && !mrsp_head_valid,
            "FIFO head valid in reset");
    end
    idle_inputs();
    out_credit = '0;
    foreach (peer_credits[ch]) begin
      peer_credits[ch] = 0;
      credit_cycles[ch].delete();
    end
    ports_rst_n = 1'b1;
    repeat (sweep_cycles) begin
      tick();
      check(!mesh_link_up && !mem_link_up, "link-up high before the sweep has ended");
      check(!req_credit && !wb_credit && !srsp_credit && !mrsp_credit,
            "credit returned before link-up");
      check(out_credit_ok == '0, "outbound credit before link-up");
    end
    err_seen.delete();
    err_cycles.delete();

    // A REQ flit and peer credits before link-up: the flit is dropped with
    // PROTOCOL and the credits are not counted.
    begin
      hn_req_flit_t early = random_req();
      send_flit(CH_REQ, early, random_wb(), random_srsp(), random_mrsp());
      out_credit = '1;
      tick();
      idle_inputs();
      out_credit = '0;
      tick();
      tick();
      check(err_seen.size() == 1, "no single PROTOCOL event for a flit before link-up");
      if (err_seen.size() > 0) begin
        check(err_seen[0].bits == 5'b00001, "early flit error is not PROTOCOL alone");
        check(err_seen[0].node == early.node && err_seen[0].line_addr == early.line_addr,
              "early flit error does not name its node and line");
      end
      check(!req_head_valid, "flit before link-up entered the FIFO");
      check(out_credit_ok == '0, "credit before link-up was counted");
      err_seen.delete();
      err_cycles.delete();
    end

    sweep_done = 1'b1;
    #1;
    check(!mesh_link_up && !mem_link_up, "link-up high in the cycle of sweep_done");
    link_cycle = cycle + 1;
    tick();
    check(mesh_link_up && mem_link_up, "link-up not high the cycle after sweep_done");
    settle(12);
    check(mesh_link_up && mem_link_up, "link-up fell");
    for (int ch = 0; ch < 4; ch++) begin
      check(credit_cycles[ch].size() == CHANNEL_CREDITS[ch], $sformatf(
            "channel %0d returned %0d credits after link-up, expected %0d",
            ch,
            credit_cycles[ch].size(),
            CHANNEL_CREDITS[ch]
            ));
      foreach (credit_cycles[ch][i]) begin
        check(credit_cycles[ch][i] == link_cycle + 1 + i, $sformatf(
              "channel %0d credit %0d in cycle %0d, expected %0d",
              ch,
              i,
              credit_cycles[ch][i],
              link_cycle + 1 + i
              ));
      end
    end
    check(err_seen.size() == 0, "error event during link-up");
  endtask

  // PORTS: FIFO, CREDITS AND DROPS OF ONE CHANNEL
  // The peer fills the FIFO with every credit it holds, then sends one more,
  // which must be dropped with a PROTOCOL event naming its node and line.
  // Pops then return the credits one per cycle.
  task automatic ports_channel(channel_e ch);
    hn_req_flit_t req_sent[$];
    hn_wb_flit_t wb_sent[$];
    hn_srsp_flit_t srsp_sent[$];
    hn_mrsp_flit_t mrsp_sent[$];
    int unsigned depth = CHANNEL_CREDITS[ch];
    int unsigned first_pop_cycle;
    int unsigned credits_before;
    hn_req_flit_t extra_req;
    hn_wb_flit_t extra_wb;
    hn_srsp_flit_t extra_srsp;

    check(peer_credits[ch] == depth, $sformatf(
          "peer holds %0d credits on channel %0d, expected %0d", peer_credits[ch], ch, depth));
    err_seen.delete();

    for (int n = 0; n < depth; n++) begin
      hn_req_flit_t  rf = random_req();
      hn_wb_flit_t   wf = random_wb();
      hn_srsp_flit_t sf = random_srsp();
      hn_mrsp_flit_t mf = random_mrsp();
      send_flit(ch, rf, wf, sf, mf);
      req_sent.push_back(rf);
      wb_sent.push_back(wf);
      srsp_sent.push_back(sf);
      mrsp_sent.push_back(mf);
      tick();
      idle_inputs();
      // The first flit is at the head in the next cycle.
      if (n == 0) begin
        #1;
        unique case (ch)
          CH_REQ: check(req_head_valid && req_head == rf, "REQ flit not at the head a cycle later");
          CH_WB: check(wb_head_valid && wb_head == wf, "WB flit not at the head a cycle later");
          CH_SRSP:
          check(srsp_head_valid && srsp_head == sf, "SRSP flit not at the head a cycle later");
          default:
          check(mrsp_head_valid && mrsp_head == mf, "MRSP flit not at the head a cycle later");
        endcase
      end
    end
    check(peer_credits[ch] == 0, "peer still holds credits after filling the FIFO");

    // One flit without a credit
    extra_req  = random_req();
    extra_wb   = random_wb();
    extra_srsp = random_srsp();
    send_flit(ch, extra_req, extra_wb, extra_srsp, random_mrsp());
    tick();
    idle_inputs();
    tick();
    tick();
    check(err_seen.size() == 1, $sformatf(
          "%0d error events for one dropped flit on channel %0d", err_seen.size(), ch));
    if (err_seen.size() > 0) begin
      check(err_seen[0].bits == 5'b00001, "dropped flit error is not PROTOCOL alone");
      unique case (ch)
        CH_REQ:
        check(err_seen[0].node == extra_req.node && err_seen[0].line_addr == extra_req.line_addr,
              "REQ drop does not name the flit's node and line");
        CH_WB:
        check(err_seen[0].node == extra_wb.node && err_seen[0].line_addr == extra_wb.line_addr,
              "WB drop does not name the flit's node and line");
        CH_SRSP:
        check(err_seen[0].node == extra_srsp.node && err_seen[0].line_addr == extra_srsp.line_addr,
              "SRSP drop does not name the flit's node and line");
        default: ;
      endcase
    end
    check(credit_cycles[ch].size() == depth, "credit returned while the FIFO was full");

    // Pop every entry on consecutive cycles, checking order and credits.
    credits_before  = credit_cycles[ch].size();
    first_pop_cycle = cycle;
    for (int n = 0; n < depth; n++) begin
      unique case (ch)
        CH_REQ: begin
          check(req_head_valid && req_head == req_sent[n], $sformatf("REQ head %0d wrong", n));
          req_pop = 1'b1;
        end
        CH_WB: begin
          check(wb_head_valid && wb_head == wb_sent[n], $sformatf("WB head %0d wrong", n));
          wb_pop = 1'b1;
        end
        CH_SRSP: begin
          check(srsp_head_valid && srsp_head == srsp_sent[n], $sformatf("SRSP head %0d wrong", n));
          srsp_pop = 1'b1;
        end
        default: begin
          check(mrsp_head_valid && mrsp_head == mrsp_sent[n], $sformatf("MRSP head %0d wrong", n));
          mrsp_pop = 1'b1;
        end
      endcase
      tick();
      {req_pop, wb_pop, srsp_pop, mrsp_pop} = '0;
    end
    check(!req_head_valid && !wb_head_valid && !srsp_head_valid && !mrsp_head_valid,
          "FIFO not empty after popping every entry");
    settle(depth + 4);
    check(credit_cycles[ch].size() == credits_before + depth, $sformatf(
          "channel %0d returned %0d credits for %0d pops",
          ch,
          credit_cycles[ch].size() - credits_before,
          depth
          ));
    for (int i = credits_before + 1; i < credit_cycles[ch].size(); i++) begin
      check(credit_cycles[ch][i] > credit_cycles[ch][i-1], "two credits returned in one cycle");
    end
    if (credit_cycles[ch].size() > credits_before) begin
      check(credit_cycles[ch][credits_before] > first_pop_cycle, "credit returned before its pop");
    end
    check(peer_credits[ch] == depth, "peer does not hold the full count again");
    check(err_seen.size() == 1, "extra error event on the channel");
    err_seen.delete();
  endtask

  // PORTS: STREAMING
  // The peer sends whenever it holds a credit while the consumer pops at
  // random. Every flit must arrive once and in order, and nothing is dropped.
  task automatic ports_stream(int unsigned cycles);
    hn_req_flit_t sent[$];
    int unsigned received = 0;
    err_seen.delete();
    repeat (cycles) begin
      idle_inputs();
      if (peer_credits[CH_REQ] > 0 && $urandom_range(3) != 0) begin
        hn_req_flit_t rf = random_req();
        send_flit(CH_REQ, rf, random_wb(), random_srsp(), random_mrsp());
        sent.push_back(rf);
      end
      req_pop = req_head_valid && ($urandom_range(2) != 0);
      if (req_pop) begin
        check(sent.size() > received && req_head == sent[received], "stream head out of order");
        received++;
      end
      tick();
      req_pop = 1'b0;
    end
    idle_inputs();
    while (req_head_valid) begin
      check(req_head == sent[received], "stream head out of order while draining");
      received++;
      req_pop = 1'b1;
      tick();
      req_pop = 1'b0;
    end
    settle(12);
    check(received == sent.size(), $sformatf(
          "%0d of %0d streamed flits arrived", received, sent.size()));
    check(peer_credits[CH_REQ] == CHANNEL_CREDITS[CH_REQ], "stream lost REQ credits");
    check(err_seen.size() == 0, "error event while streaming on credits");
    $display("INFO streamed %0d REQ flits", sent.size());
  endtask

  // PORTS: OUTBOUND COUNTERS
  task automatic ports_outbound();
    int unsigned count[5];
    // Random credits and sends on every channel against a count of our own
    repeat (600) begin
      for (int ch = 0; ch < 5; ch++) begin
        check(
            out_credit_ok[ch] == (count[ch] != 0), $sformatf(
            "outbound channel %0d credit_ok %0b with %0d credits", ch, out_credit_ok[ch], count[ch]
            ));
        out_credit[ch] = (count[ch] < MAX_PEER_CREDITS) && ($urandom_range(2) == 0);
        out_send[ch]   = out_credit_ok[ch] && ($urandom_range(2) == 0);
        count[ch]      = count[ch] + int'(out_credit[ch]) - int'(out_send[ch]);
      end
      tick();
    end
    out_credit = '0;
    out_send   = '0;

    // The peer's maximum of 127 is held and spent one by one.
    for (int ch = 0; ch < 5; ch++) begin
      while (count[ch] > 0) begin
        out_send[ch] = 1'b1;
        count[ch]--;
        tick();
      end
      out_send[ch] = 1'b0;
    end
    tick();
    check(out_credit_ok == '0, "credit_ok high after every credit was spent");
    out_credit[OUT_GNT] = 1'b1;
    repeat (MAX_PEER_CREDITS) tick();
    out_credit[OUT_GNT] = 1'b0;
    for (int n = 0; n < MAX_PEER_CREDITS; n++) begin
      check(out_credit_ok[OUT_GNT], $sformatf("GNT credit_ok low after %0d of 127 sends", n));
      out_send[OUT_GNT] = 1'b1;
      tick();
    end
    out_send[OUT_GNT] = 1'b0;
    tick();
    check(!out_credit_ok[OUT_GNT], "GNT credit_ok high after 127 sends");
  endtask

  // PORTS: RESET WHILE LINKED UP
  task automatic ports_midway_reset();
    out_credit[OUT_SNP] = 1'b1;
    tick();
    tick();
    out_credit[OUT_SNP] = 1'b0;
    check(out_credit_ok[OUT_SNP], "SNP credit not counted");
    ports_reset_and_link_up(5);
    check(out_credit_ok == '0, "outbound credits survived a reset");
  endtask
