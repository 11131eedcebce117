  // APB MASTER
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                     output logic slverr, output int unsigned waits);
    paddr   = addr;
    pwrite  = write;
    pwdata  = write ? wdata : 32'($urandom());
    pstrb   = 4'($urandom());
    psel    = 1'b1;
    penable = 1'b0;
    tick();
    penable = 1'b1;
    waits   = 0;
    #1;
    while (pready !== 1'b1) begin
      check(pready === 1'b0, "PREADY unknown");
      check(pslverr === 1'b0 && prdata === '0, "PSLVERR or PRDATA driven in a wait state");
      tick();
      #1;
      waits++;
      if (waits > 1000) begin
        check(0, "APB transfer never completed");
        break;
      end
    end
    rdata  = prdata;
    slverr = pslverr;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 12'($urandom());
    pwrite  = 1'($urandom());
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] rdata);
    logic slverr;
    int unsigned waits;
    apb(1'b0, addr, '0, rdata, slverr, waits);
    check(!slverr, $sformatf("PSLVERR on read of 0x%03h", addr));
    check(waits == 0, $sformatf("read of 0x%03h took %0d wait states", addr, waits));
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] rdata;
    logic slverr;
    int unsigned waits;
    apb(1'b1, addr, wdata, rdata, slverr, waits);
    check(!slverr, $sformatf("PSLVERR on write of 0x%03h", addr));
    check(waits == 0, $sformatf("write of 0x%03h took %0d wait states", addr, waits));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string name);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    check(rdata === expected, $sformatf("%s reads 0x%08h, expected 0x%08h", name, rdata, expected));
  endtask

  // REGS: RESET AND PREADY
  task automatic regs_reset();
    logic [31:0] rdata;
    logic slverr;
    int unsigned waits;
    regs_rst_n      = 1'b0;
    released        = 1'b0;
    regs_sweep_done = 1'b0;
    repeat (2) tick();
    regs_rst_n = 1'b1;
    check(!irq, "irq_o high after reset");

    // A read started before the release waits for the sweep. PREADY rises in
    // the cycle after both have happened.
    fork
      apb(1'b0, 12'h000, '0, rdata, slverr, waits);
      begin
        repeat (3) tick();
        released = 1'b1;
        repeat (4) tick();
        regs_sweep_done = 1'b1;
      end
    join
    check(waits == 7, $sformatf("first transfer waited %0d cycles, expected 7", waits));
    check(rdata == EXPECTED_ID && !slverr, "first transfer after the sweep read the wrong ID");
  endtask

  // REGS: IDENTITY, PARAMETERS AND STATUS
  task automatic regs_identity();
    expect_reg(12'h000, EXPECTED_ID, "ID");
    expect_reg(12'h004, EXPECTED_PARAM0, "PARAM0");
    expect_reg(12'h008, EXPECTED_PARAM1, "PARAM1");
    busy = 1'b0;
    expect_reg(12'h00C, 32'h0000_0401, "STATUS idle");
    busy = 1'b1;
    expect_reg(12'h00C, 32'h0000_0403, "STATUS busy");
    busy = 1'b0;

    // Writes to read-only registers are ignored without error.
    reg_write(12'h000, 32'hFFFF_FFFF);
    reg_write(12'h004, 32'h0);
    reg_write(12'h00C, 32'hFFFF_FFFF);
    expect_reg(12'h000, EXPECTED_ID, "ID after write");
    expect_reg(12'h004, EXPECTED_PARAM0, "PARAM0 after write");
    expect_reg(12'h00C, 32'h0000_0401, "STATUS after write");
  endtask

  // REGS: UNMAPPED ADDRESSES
  task automatic regs_unmapped();
    logic [11:0] holes[13] = '{
        12'h014,
        12'h018,
        12'h01C,
        12'h034,
        12'h03C,
        12'h060,
        12'h07C,
        12'h098,
        12'h100,
        12'hFFC,
        12'h001,
        12'h042,
        12'h083
    };
    foreach (holes[i]) begin
      logic [31:0] rdata;
      logic slverr;
      int unsigned waits;
      apb(1'b0, holes[i], '0, rdata, slverr, waits);
      check(slverr && rdata == '0 && waits == 0, $sformatf(
            "read of unmapped 0x%03h: PSLVERR %0b data 0x%08h", holes[i], slverr, rdata));
      apb(1'b1, holes[i], 32'hFFFF_FFFF, rdata, slverr, waits);
      check(slverr && waits == 0, $sformatf("write of unmapped 0x%03h without PSLVERR", holes[i]));
    end
    // Nothing mapped moved because of those writes.
    expect_reg(12'h010, 32'd1024, "RESERVE_TIMEOUT after unmapped writes");
    expect_reg(12'h020, 32'h0, "ERR_STATUS after unmapped writes");
    expect_reg(12'h024, 32'h0, "ERR_IRQ_EN after unmapped writes");
    for (int w = 0; w < 8; w++) expect_reg(12'h040 + 12'(4 * w), 32'hFFFF_FFFF, "NODE_MASK");
  endtask

  // REGS: CONFIGURATION
  task automatic regs_config();
    node_vec_t expected_mask = '1;
    expect_reg(12'h010, 32'd1024, "RESERVE_TIMEOUT reset");
    check(reserve_timeout == 16'd1024, "reserve_timeout_o not 1024 after reset");
    reg_write(12'h010, 32'h0000_0000);
    expect_reg(12'h010, 32'h0, "RESERVE_TIMEOUT 0");
    check(reserve_timeout == 16'd1, "a time-out of 0 does not act as 1");
    reg_write(12'h010, 32'hABCD_1234);
    expect_reg(12'h010, 32'h0000_1234, "RESERVE_TIMEOUT 16 bits");
    check(reserve_timeout == 16'h1234, "reserve_timeout_o does not follow the register");

    check(node_mask == expected_mask, "NODE_MASK not all ones after reset");
    for (int w = 0; w < 8; w++) begin
      logic [31:0] value = $urandom();
      reg_write(12'h040 + 12'(4 * w), value);
      expected_mask[w*32+:32] = value;
    end
    for (int w = 0; w < 8; w++) begin
      expect_reg(12'h040 + 12'(4 * w), expected_mask[w*32+:32], $sformatf("NODE_MASK%0d", w));
    end
    check(node_mask == expected_mask, "node_mask_o does not follow the registers");
    // Node n is bit n%32 of word n/32.
    reg_write(12'h04C, 32'h0000_0005);
    check(node_mask[96] && !node_mask[97] && node_mask[98] && !node_mask[127],
          "node 96..127 not in word 3");
  endtask

  // REGS: ERRORS, CAPTURE AND INTERRUPT
  function automatic hn_err_evt_t make_err(err_bits_t bits);
    hn_err_evt_t e;
    e.bits      = bits;
    e.node      = node_t'($urandom());
    e.id        = id_t'($urandom());
    e.op        = hn_op_e'($urandom_range(10));
    e.line_addr = {10'($urandom()), 32'($urandom())};
    return e;
  endfunction

  task automatic pulse_errors(hn_err_evt_t [ERR_SRCS-1:0] events);
    err_in = events;
    tick();
    err_in = '0;
  endtask

  task automatic expect_capture(hn_err_evt_t e, int unsigned bit_index, string what);
    expect_reg(12'h028, {1'b1, 7'b0, 4'(bit_index), 4'(e.op), e.id, e.node}, {what, " CAPTURE0"});
    expect_reg(12'h02C, e.line_addr[31:0], {what, " CAPTURE1"});
    expect_reg(12'h030, {22'b0, e.line_addr[41:32]}, {what, " CAPTURE2"});
  endtask

  task automatic regs_errors();
    hn_err_evt_t [ERR_SRCS-1:0] events;
    hn_err_evt_t first;
    expect_reg(12'h020, 32'h0, "ERR_STATUS reset");
    expect_reg(12'h024, 32'h0, "ERR_IRQ_EN reset");
    expect_reg(12'h028, 32'h0, "CAPTURE0 reset");

    // Two sources in one cycle: the lower source is captured.
    events = '0;
    events[4] = make_err(5'b10000);  // memory unit, MEM_WRITE
    events[3] = make_err(5'b00001);  // snoop unit, PROTOCOL
    first = events[3];
    pulse_errors(events);
    expect_reg(12'h020, 32'h11, "ERR_STATUS after two sources");
    expect_capture(first, 0, "lower source");
    check(!irq, "irq_o high with interrupts disabled");

    // Later errors leave the capture as it is, and the status is sticky.
    events = '0;
    events[0] = make_err(5'b00001);
    events[2] = make_err(5'b01000);
    pulse_errors(events);
    repeat (5) tick();
    expect_reg(12'h020, 32'h19, "ERR_STATUS sticky");
    expect_capture(first, 0, "kept capture");

    // Write one to clear, bit by bit
    reg_write(12'h020, 32'h0000_0001);
    expect_reg(12'h020, 32'h18, "ERR_STATUS after clearing PROTOCOL");
    expect_capture(first, 0, "capture after a status clear");
    reg_write(12'h020, 32'hFFFF_FFE0);
    expect_reg(12'h020, 32'h18, "ERR_STATUS after writing only unused bits");

    // Re-arm. An event of two bits names the lower bit.
    reg_write(12'h028, 32'h0000_0000);
    expect_capture(first, 0, "capture after writing 0 to the valid bit");
    reg_write(12'h028, 32'h8000_0000);
    begin
      logic [31:0] rdata;
      reg_read(12'h028, rdata);
      check(!rdata[31], "CAPTURE0 still valid after re-arm");
    end
    events = '0;
    events[1] = make_err(5'b00110);  // ingress, DECODE and NODE
    first = events[1];
    pulse_errors(events);
    expect_capture(first, 1, "two-bit event");
    expect_reg(12'h020, 32'h1E, "ERR_STATUS after the two-bit event");

    // A new error wins over its clear in the same cycle, and an error in the
    // cycle of the re-arm write is captured.
    reg_write(12'h020, 32'h1F);
    reg_write(12'h028, 32'h8000_0000);
    events = '0;
    events[2] = make_err(5'b01000);
    pulse_errors(events);
    expect_reg(12'h020, 32'h08, "ERR_STATUS before the clash");
    events = '0;
    events[0] = make_err(5'b01001);
    first = events[0];
    fork
      begin
        logic        [31:0] rdata;
        logic               slverr;
        int unsigned        waits;
        apb(1'b1, 12'h020, 32'h0000_0009, rdata, slverr, waits);
      end
      begin
        tick();
        err_in = events;
        tick();
        err_in = '0;
      end
    join
    expect_reg(12'h020, 32'h09, "ERR_STATUS after a set and clear in one cycle");
    fork
      begin
        logic        [31:0] rdata;
        logic               slverr;
        int unsigned        waits;
        apb(1'b1, 12'h028, 32'h8000_0000, rdata, slverr, waits);
      end
      begin
        tick();
        err_in = events;
        tick();
        err_in = '0;
      end
    join
    expect_capture(first, 0, "error in the cycle of the re-arm");

    // A lone event from the highest source
    reg_write(12'h028, 32'h8000_0000);
    events = '0;
    events[4] = make_err(5'b10000);
    first = events[4];
    pulse_errors(events);
    expect_capture(first, 4, "memory write error");

    // Interrupt: follows the enabled sticky bits.
    reg_write(12'h020, 32'h1F);
    expect_reg(12'h020, 32'h0, "ERR_STATUS cleared");
    reg_write(12'h024, 32'h0000_0008);
    expect_reg(12'h024, 32'h8, "ERR_IRQ_EN");
    tick();
    check(!irq, "irq_o high with no status bit");
    events = '0;
    events[2] = make_err(5'b00001);
    pulse_errors(events);
    tick();
    check(!irq, "irq_o high for a disabled bit");
    events[2] = make_err(5'b01000);
    pulse_errors(events);
    tick();
    check(irq, "irq_o low for an enabled bit");
    reg_write(12'h020, 32'h0000_0001);
    tick();
    check(irq, "irq_o fell when another bit was cleared");
    reg_write(12'h020, 32'h0000_0008);
    tick();
    check(!irq, "irq_o high after its bit was cleared");
    reg_write(12'h024, 32'h0000_0001);
    tick();
    check(!irq, "irq_o high with PROTOCOL enabled but clear");
    reg_write(12'h024, 32'h0);
  endtask

  // REGS: COUNTERS
  task automatic regs_counters();
    int unsigned expected[6];
    logic [11:0] addr[6] = '{12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094};
    for (int i = 0; i < 6; i++) expect_reg(addr[i], 32'h0, "counter reset");
    repeat (500) begin
      cnt_in = 12'($urandom());
      expected[0] += int'(cnt_in[0].lookup);
      expected[1] += int'(cnt_in[0].sf_miss);
      expected[2] += int'(cnt_in[0].back_inval);
      expected[3] += int'(cnt_in[1].retry);
      expected[4] += int'(cnt_in[1].reserve_timeout);
      expected[5] += int'(cnt_in[0].stale_wb);
      tick();
    end
    cnt_in = '0;
    for (int i = 0; i < 6; i++) begin
      expect_reg(addr[i], 32'(expected[i]), $sformatf("counter at 0x%03h", addr[i]));
      reg_write(addr[i], 32'hFFFF_FFFF);
      expect_reg(addr[i], 32'(expected[i]), "counter after a write");
    end
  endtask

  // The counter is forced near its top, because counting 2^32 events takes
  // too long.
  task automatic regs_counter_wrap();
    force u_regs.counter_q[3] = 32'hFFFF_FFFE;
    tick();
    release u_regs.counter_q[3];
    cnt_in[1].retry = 1'b1;
    repeat (3) tick();
    cnt_in = '0;
    expect_reg(12'h08C, 32'h0000_0001, "RETRIES after wrap");
  endtask
