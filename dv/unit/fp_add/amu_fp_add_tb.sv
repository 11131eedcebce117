// Unit testbench of the FP adder against the FADD vector files.
module amu_fp_add_tb;
  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned LATENCY = 2;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  typedef struct {
    bit          bf16;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] expected;
    int unsigned line;
  } vector_t;

  typedef struct {
    bit      valid;
    vector_t vector;
  } stage_t;

  `include "amu_tb_fp.svh"

  // CLOCK AND DUT
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        valid_in = 1'b0;
  logic        bf16_in = 1'b0;
  logic [31:0] old_in = '0;
  logic [31:0] operand_in = '0;
  logic        valid_out;
  logic [31:0] sum_out;

  always #5 clk = ~clk;

  amu_fp_add u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .valid_i  (valid_in),
      .bf16_i   (bf16_in),
      .old_i    (old_in),
      .operand_i(operand_in),
      .valid_o  (valid_out),
      .sum_o    (sum_out)
  );

  // RUN STATE
  vector_t     vectors [        $];
  vector_t     to_send [        $];
  stage_t      pipe    [LATENCY+1];
  int unsigned checked;
  int unsigned sent;
  int unsigned cycle;
  int unsigned resets;
  int unsigned dropped;
  int unsigned bubbles;

  function automatic void fail(string reason);
    $display("TEST FAILED fp_add_unit: %s", reason);
    $fatal(1);
  endfunction

  function automatic string hex(logic [31:0] x, int unsigned digits);
    string text = $sformatf("%08h", x);
    return text.substr(8 - digits, 7);
  endfunction

  function automatic string show(vector_t v);
    int unsigned digits = v.bf16 ? 4 : 8;
    return $sformatf(
        "%s %s + %s (vector file line %0d)",
        v.bf16 ? "BF16" : "FP32",
        hex(
            v.a, digits
        ),
        hex(
            v.b, digits
        ),
        v.line
    );
  endfunction

  // VECTOR FILES
  task automatic load(string path, bit bf16);
    int fd;
    int unsigned line = 0;
    int unsigned count = 0;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open vector file %s", path));
    while ($fgets(
        text, fd
    ) > 0) begin
      vector_t v;
      int fields;
      line++;
      if (text.len() == 0 || text[0] == "#" || text == "\n") continue;
      v.bf16 = bf16;
      v.a = '0;
      v.b = '0;
      v.expected = '0;
      v.line = line;
      fields = $sscanf(text, "%h %h %h", v.a, v.b, v.expected);
      if (fields != 3) fail($sformatf("%s line %0d is not 'a b sum': %s", path, line, text));
      if (bf16 && (v.a[31:16] != 0 || v.b[31:16] != 0 || v.expected[31:16] != 0))
        fail($sformatf("%s line %0d holds more than 16 bits", path, line));
      vectors.push_back(v);
      count++;
    end
    $fclose(fd);
    if (count == 0) fail($sformatf("no vectors in %s", path));
    $display("INFO %0d vectors from %s", count, path);
  endtask

  // REFERENCE FUNCTION
  task automatic check_reference();
    int unsigned wrong = 0;
    foreach (vectors[i]) begin
      logic [31:0] r = amu_ref_fadd(vectors[i].bf16, vectors[i].a, vectors[i].b);
      if (r !== vectors[i].expected) begin
        if (wrong < 10)
          $display(
              "INFO amu_ref_fadd %s gives %h, vector %h", show(vectors[i]), r, vectors[i].expected
          );
        wrong++;
      end
    end
    if (wrong != 0) fail($sformatf("amu_ref_fadd differs on %0d vectors", wrong));
    $display("INFO amu_ref_fadd agrees with all %0d vectors", vectors.size());
  endtask

  // STIMULUS
  // Idle inputs carry noise, so a result can only come from a valid beat.
  task automatic drive(bit bubble_now);
    if (!bubble_now && to_send.size() > 0) begin
      vector_t v = to_send.pop_front();
      valid_in   = 1'b1;
      bf16_in    = v.bf16;
      old_in     = v.a;
      operand_in = v.b;
      pipe[0]    = '{1'b1, v};
      sent++;
    end else begin
      valid_in   = 1'b0;
      bf16_in    = 1'($urandom_range(1));
      old_in     = $urandom();
      operand_in = $urandom();
      pipe[0]    = '{1'b0, vectors[0]};
      bubbles++;
    end
  endtask

  // CHECK
  function automatic void check_output();
    stage_t s = pipe[LATENCY];
    if ($isunknown(valid_out)) fail($sformatf("valid_o unknown in cycle %0d", cycle));
    if (valid_out !== s.valid)
      fail($sformatf("valid_o %0b in cycle %0d, expected %0b", valid_out, cycle, s.valid));
    if (!s.valid) return;
    if (sum_out !== s.vector.expected)
      fail($sformatf(
           "%s: sum_o %h in cycle %0d, expected %h",
           show(
               s.vector
           ),
           sum_out,
           cycle,
           s.vector.expected
           ));
    checked++;
  endfunction

  // The pipe model shifts at every rising edge, and the output is compared
  // at the falling edge of the cycle it is due.
  task automatic step();
    @(posedge clk);
    for (int i = LATENCY; i > 0; i--) pipe[i] = pipe[i-1];
    #1;
  endtask

  // RESET IN MID-STREAM
  // Beats in flight at the reset are lost and are sent again afterwards.
  task automatic mid_reset();
    int unsigned hold = $urandom_range(4, 1);
    for (int i = 1; i <= LATENCY; i++) begin
      if (pipe[i].valid) begin
        to_send.push_front(pipe[i].vector);
        dropped++;
      end
      pipe[i].valid = 1'b0;
    end
    pipe[0].valid = 1'b0;
    valid_in = 1'b0;
    #2;
    rst_n = 1'b0;
    #1;
    if (valid_out !== 1'b0) fail("valid_o high while rst_ni is low");
    repeat (hold) begin
      step();
      valid_in = 1'($urandom_range(1));
      old_in   = $urandom();
      @(negedge clk);
      cycle++;
      if (valid_out !== 1'b0) fail("valid_o high while rst_ni is low");
    end
    step();
    rst_n    = 1'b1;
    valid_in = 1'b0;
    for (int i = 0; i <= LATENCY; i++) pipe[i].valid = 1'b0;
    @(negedge clk);
    cycle++;
    if (valid_out !== 1'b0) fail("valid_o high in the cycle rst_ni rose");
    resets++;
  endtask

  // MAIN
  initial begin
    string dir;
    string fp32_path;
    string bf16_path;
    int unsigned seed;
    int unsigned total;
    int unsigned reset_at[$];
    int unsigned bubble_percent;
    int unsigned phase_left;
    bubble_percent = 0;
    phase_left = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
`ifdef AMU_FP_VECTORS
    dir = `AMU_FP_VECTORS;
`else
    dir = "dv/tests/cases";
`endif
    if ($value$plusargs("VECTORS=%s", dir)) $display("INFO vectors from %s", dir);
    fp32_path = {dir, "/fp_add_fp32.txt"};
    bf16_path = {dir, "/fp_add_bf16.txt"};
    load(fp32_path, 1'b0);
    load(bf16_path, 1'b1);
    total = vectors.size();
    check_reference();

    // both formats interleaved in a random order
    to_send = vectors;
    to_send.shuffle();
    reset_at.push_back(total / 3);
    reset_at.push_back((2 * total) / 3);

    for (int i = 0; i <= LATENCY; i++) pipe[i].valid = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    while (to_send.size() > 0 || pipe[1].valid || pipe[2].valid || pipe[0].valid) begin
      step();
      if (reset_at.size() > 0 && sent >= reset_at[0] && (pipe[1].valid || pipe[2].valid)) begin
        void'(reset_at.pop_front());
        mid_reset();
        continue;
      end
      if (phase_left == 0) begin
        phase_left = $urandom_range(400, 20);
        case ($urandom_range(
            3
        ))
          0: bubble_percent = 0;
          1: bubble_percent = 10;
          2: bubble_percent = 50;
          default: bubble_percent = 90;
        endcase
      end
      phase_left--;
      drive($urandom_range(99) < bubble_percent);
      @(negedge clk);
      check_output();
      cycle++;
      if (checked == 0 && cycle > WATCHDOG_CYCLES) fail("no result checked");
    end

    // a quiet tail shows that no beat is repeated
    repeat (8) begin
      step();
      drive(1'b1);
      @(negedge clk);
      check_output();
      cycle++;
    end

    $display("INFO %0d results checked in %0d cycles, %0d bubbles, %0d resets dropped %0d beats",
             checked, cycle, bubbles, resets, dropped);
    if (resets != 2) fail($sformatf("%0d resets in mid-stream, expected 2", resets));
    if (dropped == 0) fail("no beat was in flight at a reset");
    if (checked != total) fail($sformatf("%0d results checked, %0d vectors", checked, total));
    $display("TEST PASSED fp_add_unit");
    $finish;
  end

endmodule
