  // FP OPERANDS
  int unsigned fadd_percent = 15;  // share of FADD in random_op when FP is built
  int unsigned fadd_made;

  function bit [31:0] fp_pack(bit bf16, bit sign, int unsigned exponent, bit [22:0] fraction);
    if (bf16) return {16'h0000, sign, 8'(exponent), fraction[6:0]};
    return {sign, 8'(exponent), fraction};
  endfunction

  function int unsigned fp_exponent(bit bf16, bit [31:0] value);
    return bf16 ? value[14:7] : value[30:23];
  endfunction

  function bit [22:0] fp_fraction_bits(bit bf16);
    return bf16 ? 23'($urandom_range(127)) : 23'($urandom());
  endfunction

  // Zeros, infinities, NaNs, subnormals and the ends of the normal range.
  function bit [31:0] fp_special(bit bf16, int unsigned index);
    bit [22:0] top = bf16 ? 23'h7F : 23'h7F_FFFF;
    bit [22:0] quiet = bf16 ? 23'h40 : 23'h40_0000;
    bit sign = index[0];
    case (index / 2)
      0: return fp_pack(bf16, sign, 0, 0);
      1: return fp_pack(bf16, sign, 255, 0);
      2: return fp_pack(bf16, sign, 255, quiet | (fp_fraction_bits(bf16) & (quiet - 1)));
      3: return fp_pack(bf16, sign, 255, 23'(1 + $urandom_range(int'(quiet) - 2)));
      4: return fp_pack(bf16, sign, 0, 1);
      5: return fp_pack(bf16, sign, 0, top);
      6: return fp_pack(bf16, sign, 0, fp_fraction_bits(bf16) | 1);
      7: return fp_pack(bf16, sign, 1, 0);
      8: return fp_pack(bf16, sign, 254, top);
      9: return fp_pack(bf16, sign, 127, 0);
      default: return fp_pack(bf16, sign, 1 + $urandom_range(253), fp_fraction_bits(bf16));
    endcase
  endfunction

  localparam int unsigned FP_SPECIALS = 22;

  // An addend for a word that holds the value current: a special value, a
  // value of close exponent for carries and cancellation, the negated word,
  // or any pattern.
  function bit [31:0] fp_operand(bit bf16, bit [31:0] current);
    int unsigned exponent = fp_exponent(bf16, current);
    bit [31:0] sign_bit = bf16 ? 32'h8000 : 32'h8000_0000;
    int unsigned pick = $urandom_range(99);
    if (pick < 20) return fp_special(bf16, $urandom_range(FP_SPECIALS - 1));
    if (pick < 30) return current ^ sign_bit;
    if (pick < 75) begin
      int near = int'(exponent) + $urandom_range(6) - 3;
      if (exponent == 255) near = $urandom_range(254);
      if (near < 0) near = 0;
      if (near > 254) near = 254;
      return fp_pack(bf16, $urandom_range(1), near, fp_fraction_bits(bf16));
    end
    return bf16 ? 32'($urandom_range(16'hFFFF)) : $urandom();
  endfunction

  // The operand sits in the low bits of data, and the bits above it are
  // noise that must be ignored.
  function amu_op fadd_op(addr_t addr, bit bf16, bit [31:0] value);
    bit [63:0] data = chance(50) ? rand64() : 64'd0;
    if (bf16) data[15:0] = value[15:0];
    else data[31:0] = value;
    return mk(OP_FADD, bf16 ? SIZE_2B : SIZE_4B, addr, data, rand64());
  endfunction

  function amu_op fadd_at(addr_t addr, bit bf16);
    return fadd_op(addr, bf16, fp_operand(bf16, 32'(guess(addr, bf16 ? SIZE_2B : SIZE_4B))));
  endfunction

  function amu_op random_fadd(line_addr_t line);
    bit bf16 = chance(40);
    addr_t addr = addr_of(line, bf16 ? 2 * $urandom_range(31) : 4 * $urandom_range(15));
    fadd_made++;
    return fadd_at(addr, bf16);
  endfunction

  // Sets an FP lane with a 4-byte SWAP, keeping the other half of a BF16 lane.
  function void set_fp_lane(addr_t addr, bit bf16, bit [31:0] value);
    addr_t word = {addr[ADDR_W-1:2], 2'b00};
    bit [31:0] data = 32'(guess(word, SIZE_4B));
    if (!bf16) data = value;
    else if (addr[1]) data[31:16] = value[15:0];
    else data[15:0] = value[15:0];
    send(mk(OP_SWAP, SIZE_4B, word, {rand64() >> 32, data}));
  endfunction

  // FADD ON MISSES, HITS AND CHAINS
  task automatic test_fadd_ops();
    start();

    // first op of a line on memory contents
    for (int i = 0; i < 16; i++) begin
      line_addr_t line = fresh_line();
      bit bf16 = i[0];
      addr_t addr = addr_of(line, bf16 ? 2 * $urandom_range(31) : 4 * $urandom_range(15));
      amu_op op = fadd_at(addr, bf16);
      send(op);
      if (i % 4 == 0) wait_response(op);
    end
    wait_quiet();

    // every pair of special values on every lane position, both orders
    for (int f = 0; f < 2; f++) begin
      bit bf16 = f[0];
      int unsigned pair = 0;
      line_addr_t line = fresh_line();
      for (int a = 0; a < FP_SPECIALS; a++) begin
        for (int b = 0; b < FP_SPECIALS; b++) begin
          int unsigned lanes = bf16 ? 32 : 16;
          addr_t addr = addr_of(line, (pair % lanes) * (bf16 ? 2 : 4));
          wait_queue_below(8);
          set_fp_lane(addr, bf16, fp_special(bf16, a));
          send(fadd_op(addr, bf16, fp_special(bf16, b)), chance(20) ? env.cycle + $urandom_range(6
               ) : 0);
          pair++;
          if (pair % 64 == 0) line = fresh_line();
        end
      end
    end
    wait_quiet();

    // accumulation on one lane of a held line, with reads of the whole word
    for (int f = 0; f < 2; f++) begin
      bit bf16 = f[0];
      line_addr_t line = fresh_line();
      addr_t addr = addr_of(line, bf16 ? 2 * $urandom_range(31) : 4 * $urandom_range(15));
      set_fp_lane(addr, bf16, fp_pack(bf16, 0, 127, 0));
      for (int i = 0; i < 200; i++) begin
        wait_queue_below(8);
        if (chance(70))
          send(fadd_op(
               addr,
               bf16,
               fp_pack(
                   bf16, $urandom_range(1), 120 + $urandom_range(14), fp_fraction_bits(bf16))
               ));
        else send(fadd_at(addr, bf16));
        if (chance(10)) send(mk(OP_OR, SIZE_8B, {addr[ADDR_W-1:3], 3'b000}, 64'd0));
        if (chance(20)) wait_quiet();
      end
    end
    wait_quiet();

    // chains: FP adds and integer ops to a line being fetched
    for (int round = 0; round < 12; round++) begin
      line_addr_t line = fresh_line();
      int unsigned t0 = env.cycle + 2;
      addr_t lane = addr_of(line, 4 * $urandom_range(15));
      for (int i = 0; i < 3 + round; i++) begin
        amu_op op;
        case ($urandom_range(
            3
        ))
          0: op = fadd_at(lane, 1'b0);
          1: op = fadd_at(lane + 2 * $urandom_range(1), 1'b1);
          2: op = random_fadd(line);
          default: op = random_op(line, 60);
        endcase
        send(op, t0 + i * (round % 3));
      end
      wait_quiet();
    end
    finish();
  endtask

  // FP AND INTEGER OPS AT EVERY DISTANCE
  // Op kinds: 0 FP32 add, 1 BF16 add, 2 4-byte integer op, 3 8-byte integer op.
  // Scopes: 0 overlapping bytes of one lane, 1 disjoint lanes of one word,
  // 2 different words of one line.
  function amu_op kind_op(int unsigned kind, line_addr_t line, int unsigned word,
                          int unsigned half);
    addr_t base = addr_of(line, 8 * word);
    amu_size_e size;
    addr_t addr;
    logic [3:0] opcode;
    bit [63:0] compare;
    case (kind)
      0: return fadd_at(base + 4 * (half / 2), 1'b0);
      1: return fadd_at(base + 2 * half, 1'b1);
      2: begin
        size = SIZE_4B;
        addr = base + 4 * (half / 2);
      end
      default: begin
        size = SIZE_8B;
        addr = base;
      end
    endcase
    opcode  = $urandom_range(9);
    compare = chance(60) ? guess(addr, size) : rand64();
    return mk(opcode, size, addr, rand64() >> (8 * $urandom_range(7)), compare);
  endfunction

  function bit [7:0] kind_bytes(int unsigned kind, int unsigned half);
    case (kind)
      0, 2: return 8'h0F << (4 * (half / 2));
      1: return 8'h03 << (2 * half);
      default: return 8'hFF;
    endcase
  endfunction

  // Places two ops of the given kinds in the scope and returns their positions.
  function void place(int unsigned scope, inout int unsigned kind_a, inout int unsigned kind_b,
                      output int unsigned word_a, output int unsigned half_a,
                      output int unsigned word_b, output int unsigned half_b);
    word_a = $urandom_range(7);
    half_a = $urandom_range(3);
    word_b = word_a;
    half_b = half_a;
    case (scope)
      0: ;
      1: begin
        // an 8-byte op covers the whole word, so it becomes a 4-byte one
        if (kind_a == 3) kind_a = 2;
        if (kind_b == 3) kind_b = 2;
        do
        half_b = $urandom_range(3);
        while ((kind_bytes(
            kind_a, half_a
        ) & kind_bytes(
            kind_b, half_b
        )) != 0);
      end
      default: do word_b = $urandom_range(7); while (word_b == word_a);
    endcase
  endfunction

  task automatic test_fp_int_mix();
    int unsigned cases = 0;
    start();
    for (int chain = 0; chain < 2; chain++) begin
      for (int scope = 0; scope < 3; scope++) begin
        for (int first = 0; first < 4; first++) begin
          for (int second = 0; second < 4; second++) begin
            line_addr_t line = fresh_line();
            if (first >= 2 && second >= 2) continue;
            // held line: warm it, then every distance on it
            if (!chain) begin
              amu_op warm = mk(OP_OR, SIZE_8B, addr_of(line, 8 * $urandom_range(7)), 64'd0);
              send(warm);
              wait_response(warm);
            end
            for (int distance = 1; distance <= 4; distance++) begin
              int unsigned kind_a = first;
              int unsigned kind_b = second;
              int unsigned word_a, half_a, word_b, half_b;
              int unsigned t0 = env.cycle + 2;
              amu_op op_a;
              amu_op op_b;
              if (chain) line = fresh_line();
              place(scope, kind_a, kind_b, word_a, half_a, word_b, half_b);
              op_a = kind_op(kind_a, line, word_a, half_a);
              send(op_a, t0);
              op_b = kind_op(kind_b, line, word_b, half_b);
              send(op_b, t0 + distance);
              // a third op on the lane of the first, at the same distance again
              if (scope == 0 && chance(50))
                send(kind_op(first, line, word_a, half_a), t0 + 2 * distance);
              wait_quiet();
              if (op_b.arrival - op_a.arrival != distance)
                tb_fail($sformatf(
                        "ops meant %0d cycles apart arrived %0d apart",
                        distance,
                        op_b.arrival - op_a.arrival
                        ));
              cases++;
            end
          end
        end
      end
    end

    // longer runs on one word with random distances
    for (int round = 0; round < 40; round++) begin
      line_addr_t line = fresh_line();
      int unsigned word = $urandom_range(7);
      int unsigned t = env.cycle + 2;
      amu_op warm = mk(OP_OR, SIZE_8B, addr_of(line, 8 * word), 64'd0);
      send(warm);
      wait_response(warm);
      t = env.cycle + 2;
      for (int i = 0; i < 24; i++) begin
        send(kind_op(
             $urandom_range(3), line, chance(80) ? word : $urandom_range(7), $urandom_range(3)), t);
        t += $urandom_range(4, 1);
      end
      wait_quiet();
    end
    $display("INFO %0d op pairs placed at distances 1 to 4", cases);
    finish();
  endtask

  // A SNOOP WITH AN FP ADD IN FLIGHT
  // The snoop is valid in cycle t0 and the ops from t0 + offset. An op 2 or
  // more cycles ahead of the snoop must be in the snoop data.
  task automatic test_fp_snoop();
    int unsigned misplaced = 0;
    int unsigned in_flight = 0;
    start();
    need_snoop_credits();
    for (int offset = -5; offset <= 3; offset++) begin
      for (int variant = 0; variant < 8; variant++) begin
        line_addr_t line = fresh_line();
        addr_t lane = addr_of(line, 4 * $urandom_range(15));
        amu_op warm;
        amu_op ops[$];
        amu_srsp_kind_e kind;
        int unsigned t0;
        warm = mk(OP_OR, SIZE_8B, addr_of(line, 8 * variant), 64'd0);
        send(warm);
        wait_response(warm);
        wait_held(line);
        wait_cycles(8);
        t0 = env.cycle + 8;
        case (variant)
          0: ops.push_back(fadd_at(lane, 1'b0));
          1: ops.push_back(fadd_at(lane + 2, 1'b1));
          2: for (int i = 0; i < 3; i++) ops.push_back(fadd_at(lane, 1'b0));
          3: begin
            ops.push_back(fadd_at(lane, 1'b0));
            ops.push_back(mk(OP_ADD, SIZE_4B, lane ^ 4, 64'd1));
            ops.push_back(fadd_at(lane ^ 4, 1'b0));
            ops.push_back(fadd_at(lane, 1'b0));
          end
          4:
          for (int i = 0; i < 4; i++) ops.push_back(fadd_at({lane[ADDR_W-1:3], 3'(2 * i)}, 1'b1));
          5: for (int i = 0; i < 6; i++) ops.push_back(fadd_at(lane, i[0]));
          6: begin
            // FP adds and integer ops alternating on the bytes of one lane
            ops.push_back(fadd_at(lane, 1'b0));
            ops.push_back(mk(OP_ADD, SIZE_4B, lane, 64'h0100));
            ops.push_back(fadd_at(lane + 2, 1'b1));
            ops.push_back(mk(OP_XOR, SIZE_8B, {lane[ADDR_W-1:3], 3'b000}, rand64()));
            ops.push_back(fadd_at(lane, 1'b0));
          end
          default:
          for (int i = 0; i < 4; i++)
          ops.push_back(chance(60) ? random_fadd(line) : random_op(line, 60));
        endcase
        foreach (ops[i]) send(ops[i], t0 + offset + i);
        env.home.snoop_at(line, t0, SNP_HELD);
        wait_quiet();
        wait_answer(line, t0);
        foreach (ops[i]) begin
          if (ops[i].arrival != t0 + offset + i) misplaced++;
          if (ops[i].arrival < t0 && ops[i].rsp_cycle >= t0) in_flight++;
        end
        if (env.home.snp_sent_cycle[line] != t0) misplaced++;

        // the next owner sees every op, then the line goes back
        for (int w = 0; w < WORDS_PER_LINE; w++)
        send(mk(OP_OR, SIZE_8B, addr_of(line, 8 * w), 64'd0));
        wait_quiet();
        wait_held(line);
        snoop_and_wait(line, env.cycle + 1, SNP_HELD, kind);
      end
    end
    snoop_summary();
    $display("INFO %0d FP adds and integer ops had no response when their snoop arrived",
             in_flight);
    if (misplaced != 0)
      tb_fail($sformatf("%0d ops or snoops could not be placed in their cycle", misplaced));
    if (in_flight == 0) tb_fail("no snoop arrived with an op in flight");
    if (env.model.progress_rule && env.model.progress_checks == 0)
      tb_fail("no snoop answer had to carry a waiting op");
    finish();
  endtask

  // RANDOM STREAM RICH IN FP ADDS
  // Few lines and hot lanes, so FP adds meet each other and integer ops at
  // short distances, with snoops, Retries and response backpressure.
  task automatic test_fp_random();
    amu_traffic t = new();
    start();
    fadd_percent = knob("FADD_PERCENT", 60);
    cfg.snoop_permille = knob("SNOOP_PERMILLE", 10);
    cfg.snoop_free_percent = 5;
    cfg.snoop_wb_percent = 5;
    cfg.snoop_idle_percent = 30;
    cfg.snoop_on_ack_permille = 20;
    env.home.unused_base = fresh_block(4096);
    env.home.unused_valid = 1'b1;
    cfg.grant_latency_min = 5;
    cfg.grant_latency_max = 80;
    cfg.wback_latency_min = 5;
    cfg.wback_latency_max = 80;
    cfg.retry_percent = 3;
    cfg.home_entry_hold_min = 1;
    cfg.home_entry_hold_max = 4;
    env.sink.set_backpressure(80, 3, 20, 200);
    t.ops = 10000;
    t.base = fresh_block(64);
    t.pool = 4 + $urandom_range(cfg.lines);
    t.hot = 1 + $urandom_range(3);
    t.hot_percent = 50 + $urandom_range(40);
    t.sources = 256;
    t.gap_percent = $urandom_range(20);
    t.gap_max = 6;
    t.error_percent = 1;
    cfg.sources = 256;
    traffic(t);
    wait_quiet(400000);
    env.sink.set_backpressure(100, 0, 0, 0);
    cfg.retry_percent = 0;
    cfg.snoop_permille = 0;
    cfg.snoop_on_ack_permille = 0;
    snoop_summary();
    $display("INFO %0d of %0d ops were FP adds", fadd_made, t.ops);
    if (fadd_made < t.ops * fadd_percent / 200)
      tb_fail($sformatf("only %0d FP adds in %0d ops", fadd_made, t.ops));
    finish();
  endtask

  // FP ADDS ON ONE LINE
  // Ops divided by cycles from the first to the last of their responses, on
  // a line held before the stream starts.
  task automatic fp_stream(string name, amu_op ops[$], real target, inout int unsigned missed);
    int unsigned t_first;
    int unsigned first_rsp = '1;
    int unsigned last_rsp = 0;
    real rate;
    t_first = env.cycle + 1;
    foreach (ops[i]) send(ops[i], t_first);
    wait_quiet();
    foreach (ops[i]) begin
      if (ops[i].rsp_cycle < first_rsp) first_rsp = ops[i].rsp_cycle;
      if (ops[i].rsp_cycle > last_rsp) last_rsp = ops[i].rsp_cycle;
    end
    rate = real'(ops.size()) / real'(last_rsp - first_rsp + 1);
    $display("INFO %s: %0d ops answered from cycle %0d to %0d", name, ops.size(), first_rsp,
             last_rsp);
    if (target > 0.0) tb_measure(name, $sformatf("%0.3f", rate));
    else $display("INFO %s %0.3f, no target", name, rate);
    if (target > 0.0 && rate < target) begin
      $display("INFO %s %0.3f ops per cycle misses its target %0.3f", name, rate, target);
      missed++;
    end
  endtask

  task automatic held_line(output line_addr_t line);
    amu_op warm;
    line = fresh_line();
    warm = mk(OP_OR, SIZE_8B, addr_of(line, 0), 64'd0);
    send(warm);
    wait_response(warm);
    wait_cycles(20);
  endtask

  task automatic test_same_line_fp_lanes();
    int unsigned n = 1200;
    int unsigned missed = 0;
    real one_lane = 1.0 / 3.0;
    start();
    env.sink.resize(64);

    // one lane, FP32 and BF16
    for (int f = 0; f < 2; f++) begin
      line_addr_t line;
      amu_op ops[$];
      addr_t lane;
      held_line(line);
      lane = addr_of(line, f ? 2 * $urandom_range(31) : 4 * $urandom_range(15));
      for (int i = 0; i < n / 2; i++) ops.push_back(fadd_at(lane, f[0]));
      fp_stream(
          f ? "same_line_bf16_one_lane_ops_per_cycle" : "same_line_fp32_one_lane_ops_per_cycle",
          ops, one_lane, missed);
    end

    // lanes of one word: BF16 over the four halves, then FP32 and BF16 lanes,
    // then integer ops on lanes the FP adds leave alone
    begin
      line_addr_t line;
      amu_op ops[$];
      addr_t word;
      held_line(line);
      word = addr_of(line, 8 * $urandom_range(7));
      for (int i = 0; i < n; i++) ops.push_back(fadd_at(word + 2 * (i % 4), 1'b1));
      fp_stream("same_line_bf16_lanes_of_one_word_ops_per_cycle", ops, 0.99, missed);
    end
    begin
      line_addr_t line;
      amu_op ops[$];
      addr_t word;
      held_line(line);
      word = addr_of(line, 8 * $urandom_range(7));
      for (int i = 0; i < n; i++) begin
        case (i % 3)
          0: ops.push_back(fadd_at(word, 1'b0));
          1: ops.push_back(fadd_at(word + 4, 1'b1));
          default: ops.push_back(fadd_at(word + 6, 1'b1));
        endcase
      end
      fp_stream("same_line_fp_lanes_of_one_word_ops_per_cycle", ops, 0.99, missed);
    end
    begin
      line_addr_t line;
      amu_op ops[$];
      addr_t word;
      bit [7:0] recent[2];  // bytes of the FP adds among the last two ops
      bit [7:0] recent_any[2];  // bytes of any op among the last two
      held_line(line);
      word = addr_of(line, 8 * $urandom_range(7));
      recent = '{8'h00, 8'h00};
      recent_any = '{8'h00, 8'h00};
      while (ops.size() < n) begin
        int unsigned kind = $urandom_range(2);
        int unsigned half = $urandom_range(3);
        bit [7:0] bytes = kind_bytes(kind, half);
        bit fp = kind < 2;
        if ((bytes & (recent[0] | recent[1])) != 0) continue;
        if (fp && (bytes & (recent_any[0] | recent_any[1])) != 0) continue;
        ops.push_back(kind_op(kind, line, word[5:3], half));
        recent[1] = recent[0];
        recent[0] = fp ? bytes : 8'h00;
        recent_any[1] = recent_any[0];
        recent_any[0] = bytes;
      end
      fp_stream("same_line_int_and_fp_lanes_ops_per_cycle", ops, 0.99, missed);
    end

    // FP adds rotating over the words of one line
    begin
      line_addr_t line;
      amu_op ops[$];
      held_line(line);
      for (int i = 0; i < n; i++) begin
        bit bf16 = chance(50);
        addr_t addr = addr_of(
            line, 8 * (i % 8) + (bf16 ? 2 * $urandom_range(3) : 4 * $urandom_range(1))
        );
        ops.push_back(fadd_at(addr, bf16));
      end
      fp_stream("same_line_fp_words_ops_per_cycle", ops, 0.99, missed);
    end

    // FP32 adds alternating over the two lanes of one word revisit each lane
    // every second op, closer than the one-lane rate allows, so this figure has no target.
    begin
      line_addr_t line;
      amu_op ops[$];
      addr_t word;
      held_line(line);
      word = addr_of(line, 8 * $urandom_range(7));
      for (int i = 0; i < n; i++) ops.push_back(fadd_at(word + 4 * (i % 2), 1'b0));
      fp_stream("same_line_fp32_two_lanes_ops_per_cycle", ops, 0.0, missed);
    end
    finish();
    if (missed != 0) tb_fail($sformatf("%0d FP add figures missed their target", missed));
  endtask
