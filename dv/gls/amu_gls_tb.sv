// Gate-level smoke test of the top level with a home model and a reference model of its own.
`timescale 1ns / 1ps

module amu_gls_tb #(
    parameter int unsigned LINES = 256,
    parameter int unsigned ENTRIES = 128,
    parameter int unsigned FETCH_SLOTS = 32,
    parameter int unsigned WB_IDS = 40,
    parameter int unsigned EVICT_LOW_WATER = 40,
    parameter int unsigned FILL_BUFS = 8,
    parameter int unsigned BARRIERS = 64,
    parameter int unsigned MONITOR_KEYS = 32
);

  // FLIT LAYOUT
  localparam int REQ_W = 198;
  localparam int RSP_W = 84;
  localparam int HREQ_W = 47;
  localparam int HWB_W = 561;
  localparam int HSRSP_W = 561;
  localparam int HGNT_W = 518;
  localparam int HRSP_W = 7;
  localparam int HSNP_W = 42;
  localparam int LINE_W = 512;

  localparam logic [3:0] OP_SWAP = 4'h0;
  localparam logic [3:0] OP_CAS = 4'h1;
  localparam logic [3:0] OP_ADD = 4'h2;
  localparam logic [3:0] OP_AND = 4'h3;
  localparam logic [3:0] OP_OR = 4'h4;
  localparam logic [3:0] OP_XOR = 4'h5;
  localparam logic [3:0] OP_SMIN = 4'h6;
  localparam logic [3:0] OP_SMAX = 4'h7;
  localparam logic [3:0] OP_UMIN = 4'h8;
  localparam logic [3:0] OP_UMAX = 4'h9;
  localparam logic [3:0] OP_FADD = 4'hA;
  localparam logic [3:0] OP_BARRIER_ARRIVE = 4'hB;
  localparam logic [3:0] OP_UNASSIGNED = 4'hE;

  localparam logic [3:0] ST_OK = 4'h0;
  localparam logic [3:0] ST_CMP_FAIL = 4'h1;
  localparam logic [3:0] ST_ERR_OPCODE = 4'h8;
  localparam logic [3:0] ST_ERR_BARRIER = 4'hC;

  localparam logic [1:0] SIZE_4B = 2'd2;
  localparam logic [1:0] SIZE_8B = 2'd3;

  localparam logic [1:0] SRSP_GRANT_ACK = 2'd0;
  localparam logic [1:0] SRSP_SNP_RESP = 2'd1;
  localparam logic [1:0] SRSP_SNP_RESP_DATA = 2'd2;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_FEATURE = 12'h004;
  localparam logic [11:0] REG_ERR_STATUS = 12'h020;
  localparam logic [11:0] REG_ERR_IRQ_EN = 12'h024;
  localparam logic [11:0] REG_BAR_SELECT = 12'h040;
  localparam logic [11:0] REG_BAR_CONFIG = 12'h044;

  // TEST SETTINGS
  localparam int MODEL_LINES = 4;
  localparam logic [41:0] LINE_BASE = 42'h2A5_0000_1000;
  localparam int GRANT_LATENCY = 20;
  localparam int WB_ACK_LATENCY = 20;
  localparam int FAB_RSP_ENTRIES = 8;
  localparam int HOME_REQ_ENTRIES = 4;
  localparam int HOME_WB_ENTRIES = 4;
  localparam int HOME_SRSP_ENTRIES = 4;
  localparam int HIT_LATENCY_MAX = 6;
  localparam int SNOOP_BOUND = 25;
  localparam int TEST_BARRIER = 1;
  localparam int TIMEOUT_CYCLES = 20000;

  // CLOCK
  // Inputs change 0.1 ns after a rising edge and outputs are sampled 0.2 ns
  // before the next one, so the zero-delay netlist never races the bench.
  logic clk = 1'b0;
  always #1 clk = ~clk;

  // DUT PORTS
  logic rst_ni;
  logic fab_req_valid_i;
  logic [REQ_W-1:0] fab_req_flit_i;
  logic fab_req_credit_o;
  logic fab_rsp_valid_o;
  logic [RSP_W-1:0] fab_rsp_flit_o;
  logic fab_rsp_credit_i;
  logic fab_link_up_o;
  logic home_req_valid_o;
  logic [HREQ_W-1:0] home_req_flit_o;
  logic home_req_credit_i;
  logic home_wb_valid_o;
  logic [HWB_W-1:0] home_wb_flit_o;
  logic home_wb_credit_i;
  logic home_srsp_valid_o;
  logic [HSRSP_W-1:0] home_srsp_flit_o;
  logic home_srsp_credit_i;
  logic home_gnt_valid_i;
  logic [HGNT_W-1:0] home_gnt_flit_i;
  logic home_gnt_credit_o;
  logic home_rsp_valid_i;
  logic [HRSP_W-1:0] home_rsp_flit_i;
  logic home_rsp_credit_o;
  logic home_snp_valid_i;
  logic [HSNP_W-1:0] home_snp_flit_i;
  logic home_snp_credit_o;
  logic home_link_up_o;
  logic [11:0] apb_paddr_i;
  logic apb_psel_i;
  logic apb_penable_i;
  logic apb_pwrite_i;
  logic [31:0] apb_pwdata_i;
  logic [3:0] apb_pstrb_i;
  logic [2:0] apb_pprot_i;
  logic [31:0] apb_prdata_o;
  logic apb_pready_o;
  logic apb_pslverr_o;
  logic irq_o;

  // The netlist has its sizes built in, the RTL takes the bench parameters.
`ifdef AMU_GLS_NETLIST
  amu_top u_dut (
`else
  amu_top #(
      .FP_EN          (1'b1),
      .SYNC_EN        (1'b1),
      .LINES          (LINES),
      .ENTRIES        (ENTRIES),
      .FETCH_SLOTS    (FETCH_SLOTS),
      .WB_IDS         (WB_IDS),
      .EVICT_LOW_WATER(EVICT_LOW_WATER),
      .FILL_BUFS      (FILL_BUFS),
      .BARRIERS       (BARRIERS),
      .MONITOR_KEYS   (MONITOR_KEYS)
  ) u_dut (
`endif
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .fab_req_valid_i  (fab_req_valid_i),
      .fab_req_flit_i   (fab_req_flit_i),
      .fab_req_credit_o (fab_req_credit_o),
      .fab_rsp_valid_o  (fab_rsp_valid_o),
      .fab_rsp_flit_o   (fab_rsp_flit_o),
      .fab_rsp_credit_i (fab_rsp_credit_i),
      .fab_link_up_o    (fab_link_up_o),
      .home_req_valid_o (home_req_valid_o),
      .home_req_flit_o  (home_req_flit_o),
      .home_req_credit_i(home_req_credit_i),
      .home_wb_valid_o  (home_wb_valid_o),
      .home_wb_flit_o   (home_wb_flit_o),
      .home_wb_credit_i (home_wb_credit_i),
      .home_srsp_valid_o(home_srsp_valid_o),
      .home_srsp_flit_o (home_srsp_flit_o),
      .home_srsp_credit_i(home_srsp_credit_i),
      .home_gnt_valid_i (home_gnt_valid_i),
      .home_gnt_flit_i  (home_gnt_flit_i),
      .home_gnt_credit_o(home_gnt_credit_o),
      .home_rsp_valid_i (home_rsp_valid_i),
      .home_rsp_flit_i  (home_rsp_flit_i),
      .home_rsp_credit_o(home_rsp_credit_o),
      .home_snp_valid_i (home_snp_valid_i),
      .home_snp_flit_i  (home_snp_flit_i),
      .home_snp_credit_o(home_snp_credit_o),
      .home_link_up_o   (home_link_up_o),
      .apb_paddr_i      (apb_paddr_i),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pready_o     (apb_pready_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .irq_o            (irq_o)
  );

  // BENCH STATE
  int errors = 0;
  int samples = 0;
  int samples_since_reset = 0;
  logic link_seen = 1'b0;

  // Credits we hold towards the unit, and credits we owe it
  int fab_req_credits = 0;
  int home_gnt_credits = 0;
  int home_rsp_credits = 0;
  int home_snp_credits = 0;
  int fab_rsp_owed = 0;
  int home_req_owed = 0;
  int home_wb_owed = 0;
  int home_srsp_owed = 0;

  // Expected responses by transaction id
  logic exp_pending[256];
  logic [3:0] exp_status[256];
  logic [63:0] exp_data[256];
  int sent_sample[256];
  int latency[256];
  int next_txn = 0;

  // Reference model: line images in arrival order, and barrier records
  logic [LINE_W-1:0] model_line[MODEL_LINES];
  logic bar_enabled;
  int bar_participants;
  int bar_count;
  logic [15:0] bar_gen;

  // Home model
  logic [LINE_W-1:0] home_mem[MODEL_LINES];
  logic owned[MODEL_LINES];
  logic ack_seen[MODEL_LINES];
  int fetches[MODEL_LINES];
  logic fetch_busy[32];
  int fetch_line[32];
  int grant_due[32];
  logic wb_busy[64];
  int wb_due[64];
  logic snoop_open[MODEL_LINES];
  int snoop_sent_sample[MODEL_LINES];
  int snoop_answer_samples;
  logic snoop_request;
  int snoop_request_line;

  // MODEL FUNCTIONS
  function automatic logic [63:0] initial_word(int line, int word);
    logic [63:0] index;
    index = 64'(line) * 64'd8 + 64'(word) + 64'd1;
    return 64'h0123_4567_89AB_CDEF ^ (index * 64'h9E37_79B9_7F4A_7C15);
  endfunction

  function automatic int line_index(logic [41:0] line_addr);
    if (line_addr >= LINE_BASE && line_addr < LINE_BASE + 42'(MODEL_LINES)) begin
      return int'(line_addr - LINE_BASE);
    end
    return -1;
  endfunction

  // FP32 sum with round to nearest even, written from IEEE 754 and not from the design
  function automatic logic [31:0] fp32_add(logic [31:0] a, logic [31:0] b);
    logic sign_a, sign_b, sign_sum;
    logic [7:0] exp_a, exp_b;
    logic [26:0] mant_a, mant_b, swap_mant;
    logic [27:0] sum;
    logic [24:0] rounded;
    logic sticky;
    int scale_a, scale_b, scale, shift, swap_scale;
    sign_a = a[31];
    sign_b = b[31];
    exp_a = a[30:23];
    exp_b = b[30:23];
    if ((exp_a == 8'hFF && a[22:0] != 0) || (exp_b == 8'hFF && b[22:0] != 0)) begin
      return 32'h7FC0_0000;
    end
    if (exp_a == 8'hFF && exp_b == 8'hFF) begin
      return (sign_a == sign_b) ? a : 32'h7FC0_0000;
    end
    if (exp_a == 8'hFF) return a;
    if (exp_b == 8'hFF) return b;

    // Significands with three guard bits, subnormals at scale 1
    mant_a = {exp_a != 0, a[22:0], 3'b000};
    mant_b = {exp_b != 0, b[22:0], 3'b000};
    scale_a = (exp_a == 0) ? 1 : int'(exp_a);
    scale_b = (exp_b == 0) ? 1 : int'(exp_b);
    if (scale_b > scale_a || (scale_b == scale_a && mant_b > mant_a)) begin
      swap_mant = mant_a;
      mant_a = mant_b;
      mant_b = swap_mant;
      swap_scale = scale_a;
      scale_a = scale_b;
      scale_b = swap_scale;
      sign_sum = sign_b;
      sign_b = sign_a;
      sign_a = sign_sum;
    end

    // Align the smaller operand, keeping a sticky bit
    shift = scale_a - scale_b;
    if (shift >= 27) begin
      sticky = mant_b != 0;
      mant_b = {26'b0, sticky};
    end else if (shift > 0) begin
      sticky = (mant_b & ((27'd1 << shift) - 27'd1)) != 0;
      mant_b = (mant_b >> shift) | {26'b0, sticky};
    end

    sum = (sign_a == sign_b) ? {1'b0, mant_a} + {1'b0, mant_b} : {1'b0, mant_a} - {1'b0, mant_b};
    sign_sum = sign_a;
    if (sum == 0) begin
      return (sign_a == sign_b) ? {sign_a, 31'b0} : 32'b0;
    end

    // Normalize
    scale = scale_a;
    if (sum[27]) begin
      sum = (sum >> 1) | {27'b0, sum[0]};
      scale = scale + 1;
    end else begin
      while (!sum[26] && scale > 1) begin
        sum = sum << 1;
        scale = scale - 1;
      end
    end

    // Round to nearest, ties to even
    rounded = {1'b0, sum[26:3]};
    if (sum[2] && (sum[1] || sum[0] || sum[3])) begin
      rounded = rounded + 25'd1;
    end
    if (rounded[24]) begin
      rounded = rounded >> 1;
      scale = scale + 1;
    end
    if (scale >= 255) return {sign_sum, 8'hFF, 23'b0};
    if (!rounded[23]) return {sign_sum, 8'h00, rounded[22:0]};
    return {sign_sum, 8'(scale), rounded[22:0]};
  endfunction

  // One line op applied in arrival order: old value, status and the new word
  task automatic model_line_op(input logic [3:0] opcode, input logic [1:0] size,
                               input logic [47:0] addr, input logic [63:0] data,
                               input logic [63:0] compare, output logic [3:0] status,
                               output logic [63:0] old_value);
    int line;
    int word;
    int bit_lo;
    int width;
    logic [63:0] mask;
    logic [63:0] word_value;
    logic [63:0] old_op, operand, cmp, result;
    logic write;
    line = line_index(addr[47:6]);
    if (line < 0) begin
      $display("ERROR: bench sent an op outside the model lines, addr %h", addr);
      errors++;
      status = 4'hF;
      old_value = '0;
      return;
    end
    word = int'(addr[5:3]);
    width = (size == SIZE_8B) ? 64 : 32;
    bit_lo = (size == SIZE_8B) ? 0 : int'(addr[2]) * 32;
    mask = (width == 64) ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF;
    word_value = model_line[line][word*64+:64];
    old_op = (word_value >> bit_lo) & mask;
    operand = data & mask;
    cmp = compare & mask;
    write = 1'b1;
    status = ST_OK;
    case (opcode)
      OP_SWAP: result = operand;
      OP_CAS: begin
        result = operand;
        if (old_op != cmp) begin
          write  = 1'b0;
          status = ST_CMP_FAIL;
        end
      end
      OP_ADD: result = (old_op + operand) & mask;
      OP_AND: result = old_op & operand;
      OP_OR: result = old_op | operand;
      OP_XOR: result = old_op ^ operand;
      OP_SMIN, OP_SMAX: begin
        logic less;
        if (width == 64) less = $signed(old_op) < $signed(operand);
        else less = $signed(old_op[31:0]) < $signed(operand[31:0]);
        result = ((opcode == OP_SMIN) == less) ? old_op : operand;
      end
      OP_UMIN: result = (old_op < operand) ? old_op : operand;
      OP_UMAX: result = (old_op > operand) ? old_op : operand;
      OP_FADD: result = {32'b0, fp32_add(old_op[31:0], operand[31:0])};
      default: begin
        $display("ERROR: bench has no model of opcode %h", opcode);
        errors++;
        result = old_op;
      end
    endcase
    if (write) begin
      word_value = (word_value & ~(mask << bit_lo)) | (result << bit_lo);
      model_line[line][word*64+:64] = word_value;
    end
    old_value = old_op;
  endtask

  // SAMPLING
  function automatic logic any_unknown(logic [15:0] bits);
    return ^bits === 1'bx;
  endfunction

  logic [15:0] control_outputs;
  assign control_outputs = {
    3'b0,
    fab_req_credit_o,
    fab_rsp_valid_o,
    fab_link_up_o,
    home_req_valid_o,
    home_wb_valid_o,
    home_srsp_valid_o,
    home_gnt_credit_o,
    home_rsp_credit_o,
    home_snp_credit_o,
    home_link_up_o,
    apb_pready_o,
    apb_pslverr_o,
    irq_o
  };

  task automatic check_response;
    logic [7:0] txn;
    logic [3:0] status;
    logic [63:0] data;
    txn = fab_rsp_flit_o[75:68];
    status = fab_rsp_flit_o[67:64];
    data = fab_rsp_flit_o[63:0];
    if (^fab_rsp_flit_o === 1'bx) begin
      $display("ERROR: sample %0d: response flit has unknown bits: %h", samples, fab_rsp_flit_o);
      errors++;
    end else if (!exp_pending[txn]) begin
      $display("ERROR: sample %0d: response for txn %0d that has none outstanding", samples, txn);
      errors++;
    end else begin
      exp_pending[txn] = 1'b0;
      latency[txn] = samples - sent_sample[txn];
      if (fab_rsp_flit_o[83:76] != 8'(txn) + 8'h40) begin
        $display("ERROR: txn %0d: source %h, expected %h", txn, fab_rsp_flit_o[83:76], 8'(txn) + 8'h40);
        errors++;
      end
      if (status != exp_status[txn] || data != exp_data[txn]) begin
        $display("ERROR: txn %0d: status %h data %h, expected status %h data %h", txn, status,
                 data, exp_status[txn], exp_data[txn]);
        errors++;
      end
    end
    fab_rsp_owed++;
  endtask

  task automatic check_home_req;
    int id;
    int line;
    id = int'(home_req_flit_o[46:42]);
    line = line_index(home_req_flit_o[41:0]);
    if (^home_req_flit_o === 1'bx || line < 0) begin
      $display("ERROR: sample %0d: ReadUnique for an unknown line: %h", samples, home_req_flit_o);
      errors++;
    end else if (fetch_busy[id] || owned[line]) begin
      $display("ERROR: sample %0d: ReadUnique id %0d line %0d while the id or line is busy", samples,
               id, line);
      errors++;
    end else begin
      fetch_busy[id] = 1'b1;
      fetch_line[id] = line;
      grant_due[id] = samples + GRANT_LATENCY;
      fetches[line]++;
    end
    home_req_owed++;
  endtask

  task automatic check_home_wb;
    int id;
    int line;
    id = int'(home_wb_flit_o[559:554]);
    line = line_index(home_wb_flit_o[553:512]);
    if (^home_wb_flit_o[560:512] === 1'bx || line < 0) begin
      $display("ERROR: sample %0d: WB flit for an unknown line: %h", samples, home_wb_flit_o[560:512]);
      errors++;
    end else if (wb_busy[id] || !owned[line] || !ack_seen[line]) begin
      $display("ERROR: sample %0d: WB id %0d line %0d not owned or id busy", samples, id, line);
      errors++;
    end else begin
      // A WriteBack carries the line as the model has it
      if (!home_wb_flit_o[560]) begin
        if (home_wb_flit_o[511:0] !== model_line[line]) begin
          $display("ERROR: sample %0d: WriteBack data of line %0d differs from the model", samples,
                   line);
          errors++;
        end
        home_mem[line] = home_wb_flit_o[511:0];
      end
      owned[line] = 1'b0;
      ack_seen[line] = 1'b0;
      wb_busy[id] = 1'b1;
      wb_due[id] = samples + WB_ACK_LATENCY;
    end
    home_wb_owed++;
  endtask

  task automatic check_home_srsp;
    logic [1:0] kind;
    int id;
    int line;
    kind = home_srsp_flit_o[560:559];
    id = int'(home_srsp_flit_o[558:554]);
    line = line_index(home_srsp_flit_o[553:512]);
    if (^home_srsp_flit_o[560:512] === 1'bx || line < 0) begin
      $display("ERROR: sample %0d: SRSP flit for an unknown line: %h", samples,
               home_srsp_flit_o[560:512]);
      errors++;
    end else if (kind == SRSP_GRANT_ACK) begin
      if (!owned[line] || ack_seen[line]) begin
        $display("ERROR: sample %0d: GrantAck for line %0d without its Grant", samples, line);
        errors++;
      end
      ack_seen[line] = 1'b1;
    end else if (kind == SRSP_SNP_RESP || kind == SRSP_SNP_RESP_DATA) begin
      if (!snoop_open[line]) begin
        $display("ERROR: sample %0d: snoop answer for line %0d with no snoop open", samples, line);
        errors++;
      end
      snoop_open[line] = 1'b0;
      snoop_answer_samples = samples - snoop_sent_sample[line];
      if (kind == SRSP_SNP_RESP_DATA) begin
        if (home_srsp_flit_o[511:0] !== model_line[line]) begin
          $display("ERROR: sample %0d: SnpRespData of line %0d differs from the model", samples,
                   line);
          errors++;
        end
        home_mem[line] = home_srsp_flit_o[511:0];
      end
      owned[line] = 1'b0;
      ack_seen[line] = 1'b0;
    end else begin
      $display("ERROR: sample %0d: SRSP kind %0d is never sent", samples, kind);
      errors++;
    end
    home_srsp_owed++;
  endtask

  always @(negedge clk) begin
    #0.8;
    samples++;

    // Every control output is low in reset and known once it is released
    if (!rst_ni) begin
      samples_since_reset = 0;
      if (samples > 2 && control_outputs !== 16'b0) begin
        $display("ERROR: sample %0d: control outputs in reset %b, expected all low", samples,
                 control_outputs);
        errors++;
      end
    end else begin
      samples_since_reset++;
      if (any_unknown(control_outputs)) begin
        $display("ERROR: sample %0d: unknown control output after reset: %b", samples,
                 control_outputs);
        errors++;
      end
    end

    // Link-up rises on the third rising edge after the reset input
    if (rst_ni && !link_seen) begin
      if (fab_link_up_o === 1'b1 && home_link_up_o === 1'b1) begin
        link_seen = 1'b1;
        if (samples_since_reset != 4) begin
          $display("ERROR: link-up first seen %0d samples after reset, expected 4",
                   samples_since_reset);
          errors++;
        end
        fab_rsp_owed += FAB_RSP_ENTRIES;
        home_req_owed += HOME_REQ_ENTRIES;
        home_wb_owed += HOME_WB_ENTRIES;
        home_srsp_owed += HOME_SRSP_ENTRIES;
      end
    end

    if (rst_ni) begin
      if (fab_req_credit_o === 1'b1) fab_req_credits++;
      if (home_gnt_credit_o === 1'b1) home_gnt_credits++;
      if (home_rsp_credit_o === 1'b1) home_rsp_credits++;
      if (home_snp_credit_o === 1'b1) home_snp_credits++;
      if (fab_rsp_valid_o === 1'b1) check_response();
      if (home_req_valid_o === 1'b1) check_home_req();
      if (home_wb_valid_o === 1'b1) check_home_wb();
      if (home_srsp_valid_o === 1'b1) check_home_srsp();
    end
  end

  // HOME AND FABRIC DRIVERS
  // Grants and WbAcks go out when due and a credit is held, and every
  // receive entry is freed, and its credit returned, at once.
  always @(posedge clk) begin
    #0.1;
    home_gnt_valid_i   = 1'b0;
    home_rsp_valid_i   = 1'b0;
    home_snp_valid_i   = 1'b0;
    fab_rsp_credit_i   = 1'b0;
    home_req_credit_i  = 1'b0;
    home_wb_credit_i   = 1'b0;
    home_srsp_credit_i = 1'b0;
    if (rst_ni && link_seen) begin
      if (fab_rsp_owed > 0) begin
        fab_rsp_credit_i = 1'b1;
        fab_rsp_owed--;
      end
      if (home_req_owed > 0) begin
        home_req_credit_i = 1'b1;
        home_req_owed--;
      end
      if (home_wb_owed > 0) begin
        home_wb_credit_i = 1'b1;
        home_wb_owed--;
      end
      if (home_srsp_owed > 0) begin
        home_srsp_credit_i = 1'b1;
        home_srsp_owed--;
      end

      // Grant
      if (home_gnt_credits > 0) begin
        for (int id = 0; id < 32; id++) begin
          if (!home_gnt_valid_i && fetch_busy[id] && samples >= grant_due[id]) begin
            home_gnt_valid_i = 1'b1;
            home_gnt_flit_i = {5'(id), 1'b0, home_mem[fetch_line[id]]};
            home_gnt_credits--;
            fetch_busy[id] = 1'b0;
            owned[fetch_line[id]] = 1'b1;
          end
        end
      end

      // WbAck
      if (home_rsp_credits > 0) begin
        for (int id = 0; id < 64; id++) begin
          if (!home_rsp_valid_i && wb_busy[id] && samples >= wb_due[id]) begin
            home_rsp_valid_i = 1'b1;
            home_rsp_flit_i  = {1'b1, 6'(id)};
            home_rsp_credits--;
            wb_busy[id] = 1'b0;
          end
        end
      end

      // Snoop, only once the GrantAck of the line is in
      if (snoop_request && home_snp_credits > 0 && ack_seen[snoop_request_line]) begin
        home_snp_valid_i = 1'b1;
        home_snp_flit_i = LINE_BASE + 42'(snoop_request_line);
        home_snp_credits--;
        snoop_request = 1'b0;
        snoop_open[snoop_request_line] = 1'b1;
        snoop_sent_sample[snoop_request_line] = samples + 1;
      end
    end
  end

  // STIMULUS TASKS
  task automatic next_cycle;
    @(posedge clk);
    #0.1;
  endtask

  task automatic send_req(input logic [3:0] opcode, input logic [1:0] size,
                          input logic [47:0] addr, input logic [63:0] data,
                          input logic [63:0] compare, output int txn);
    int wait_cycles;
    logic [3:0] status;
    logic [63:0] old_value;
    txn = next_txn;
    next_txn++;
    wait_cycles = 0;
    while (fab_req_credits == 0) begin
      next_cycle();
      wait_cycles++;
      if (wait_cycles > 1000) begin
        $display("ERROR: no request credit for 1000 cycles");
        errors++;
        finish_test();
      end
    end

    // Expected outcome from the model, in arrival order
    exp_pending[txn] = 1'b1;
    exp_data[txn] = '0;
    if (opcode == OP_BARRIER_ARRIVE) begin
      if (int'(addr) >= BARRIERS || !bar_enabled || int'(addr) != TEST_BARRIER) begin
        exp_status[txn] = ST_ERR_BARRIER;
      end else begin
        exp_status[txn] = ST_OK;
        bar_count++;
        exp_data[txn][15:0] = bar_gen;
        if (bar_count == bar_participants) begin
          exp_data[txn][32] = 1'b1;
          bar_count = 0;
          bar_gen = bar_gen + 16'd1;
        end
      end
    end else if (opcode == OP_UNASSIGNED) begin
      exp_status[txn] = ST_ERR_OPCODE;
    end else begin
      model_line_op(opcode, size, addr, data, compare, status, old_value);
      exp_status[txn] = status;
      exp_data[txn] = old_value;
    end

    fab_req_valid_i = 1'b1;
    fab_req_flit_i = {8'(txn) + 8'h40, 8'(txn), opcode, size, addr, data, compare};
    fab_req_credits--;
    sent_sample[txn] = samples + 1;
    next_cycle();
    fab_req_valid_i = 1'b0;
    fab_req_flit_i  = '0;
  endtask

  task automatic wait_responses(input int limit);
    int cycles;
    logic busy;
    cycles = 0;
    do begin
      busy = 1'b0;
      for (int t = 0; t < 256; t++) busy |= exp_pending[t];
      if (busy) begin
        next_cycle();
        cycles++;
      end
    end while (busy && cycles < limit);
    if (busy) begin
      for (int t = 0; t < 256; t++) begin
        if (exp_pending[t]) $display("ERROR: txn %0d not answered within %0d cycles", t, limit);
      end
      errors++;
      finish_test();
    end
  endtask

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    int cycles;
    apb_psel_i = 1'b1;
    apb_penable_i = 1'b0;
    apb_pwrite_i = write;
    apb_paddr_i = addr;
    apb_pwdata_i = write ? wdata : 32'h0;
    next_cycle();
    apb_penable_i = 1'b1;
    cycles = 0;
    forever begin
      @(negedge clk);
      #0.8;
      if (apb_pready_o === 1'b1) break;
      cycles++;
      if (cycles > 100) begin
        $display("ERROR: APB access to %h not ready in 100 cycles", addr);
        errors++;
        finish_test();
      end
    end
    rdata = apb_prdata_o;
    if (apb_pslverr_o !== 1'b0) begin
      $display("ERROR: APB access to %h answered PSLVERR", addr);
      errors++;
    end
    next_cycle();
    apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;
    apb_pwrite_i = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    apb_access(1'b1, addr, wdata, unused);
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    apb_access(1'b0, addr, 32'h0, rdata);
    if (rdata !== expected) begin
      $display("ERROR: APB read of %h gave %h, expected %h", addr, rdata, expected);
      errors++;
    end
  endtask

  function automatic logic [47:0] word_addr(int line, int word, int offset);
    return {LINE_BASE + 42'(line), 6'(word * 8 + offset)};
  endfunction

  // One hit on its own, answered within the hit latency
  task automatic hit(input logic [3:0] opcode, input logic [1:0] size, input logic [47:0] addr,
                     input logic [63:0] data, input logic [63:0] compare);
    int txn;
    send_req(opcode, size, addr, data, compare, txn);
    wait_responses(100);
    if (latency[txn] > HIT_LATENCY_MAX) begin
      $display("ERROR: hit txn %0d answered after %0d cycles", txn, latency[txn]);
      errors++;
    end
  endtask

  task automatic finish_test;
    if (errors == 0) $display("amu_gls_tb: PASS, %0d requests, %0d cycles", next_txn, samples);
    else $display("amu_gls_tb: FAIL, %0d errors", errors);
    $finish;
  endtask

  // TEST
  initial begin
    int txn;
    int first_miss;
    logic [31:0] rdata;

    for (int t = 0; t < 256; t++) exp_pending[t] = 1'b0;
    for (int l = 0; l < MODEL_LINES; l++) begin
      for (int w = 0; w < 8; w++) begin
        model_line[l][w*64+:64] = initial_word(l, w);
      end
      home_mem[l] = model_line[l];
      owned[l] = 1'b0;
      ack_seen[l] = 1'b0;
      fetches[l] = 0;
      snoop_open[l] = 1'b0;
    end
    for (int id = 0; id < 32; id++) fetch_busy[id] = 1'b0;
    for (int id = 0; id < 64; id++) wb_busy[id] = 1'b0;
    snoop_request = 1'b0;
    snoop_request_line = 0;
    snoop_answer_samples = -1;
    bar_enabled = 1'b0;
    bar_participants = 1;
    bar_count = 0;
    bar_gen = 16'h0;

    // Reset from unknown state, inputs idle. The reset input falls before the
    // first clock edge, so that RTL flops see the edge of their asynchronous
    // reset whatever their random start.
    rst_ni = 1'b1;
    fab_req_valid_i = 1'b0;
    fab_req_flit_i = '0;
    fab_rsp_credit_i = 1'b0;
    home_req_credit_i = 1'b0;
    home_wb_credit_i = 1'b0;
    home_srsp_credit_i = 1'b0;
    home_gnt_valid_i = 1'b0;
    home_gnt_flit_i = '0;
    home_rsp_valid_i = 1'b0;
    home_rsp_flit_i = '0;
    home_snp_valid_i = 1'b0;
    home_snp_flit_i = '0;
    apb_paddr_i = '0;
    apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;
    apb_pwrite_i = 1'b0;
    apb_pwdata_i = '0;
    apb_pstrb_i = 4'hF;
    apb_pprot_i = 3'b0;
    #0.5 rst_ni = 1'b0;
    repeat (8) next_cycle();
    rst_ni = 1'b1;
    repeat (20) next_cycle();
    if (!link_seen) begin
      $display("ERROR: link-up never rose");
      errors++;
      finish_test();
    end

    // Registers and barrier setup
    apb_expect(REG_ID, 32'h414D_5501);
    apb_expect(REG_FEATURE, 32'h0000_0003);
    apb_write(REG_ERR_IRQ_EN, 32'h0000_007F);
    apb_write(REG_BAR_SELECT, 32'(TEST_BARRIER));
    apb_write(REG_BAR_CONFIG, 32'h0000_0101);
    apb_expect(REG_BAR_CONFIG, 32'h0000_0101);
    bar_enabled = 1'b1;
    bar_participants = 2;
    repeat (10) next_cycle();

    // Miss with a fill, then hits on the held line
    send_req(OP_ADD, SIZE_8B, word_addr(0, 0, 0), 64'd5, 64'd0, first_miss);
    wait_responses(200);
    if (fetches[0] != 1) begin
      $display("ERROR: the first op on line 0 made %0d fetches, expected 1", fetches[0]);
      errors++;
    end
    if (latency[first_miss] <= GRANT_LATENCY) begin
      $display("ERROR: the miss was answered after %0d cycles, before its Grant",
               latency[first_miss]);
      errors++;
    end
    hit(OP_SWAP, SIZE_8B, word_addr(0, 2, 0), 64'hFEDC_BA98_7654_3210, 64'd0);
    hit(OP_CAS, SIZE_8B, word_addr(0, 2, 0), 64'h1111_2222_3333_4444, 64'hFEDC_BA98_7654_3210);
    hit(OP_CAS, SIZE_4B, word_addr(0, 3, 4), 64'h5555_6666, 64'h0BAD_F00D);
    hit(OP_XOR, SIZE_4B, word_addr(0, 3, 0), 64'hFFFF_0000, 64'd0);
    hit(OP_SMIN, SIZE_8B, word_addr(0, 4, 0), 64'h8000_0000_0000_0007, 64'd0);
    hit(OP_SMAX, SIZE_4B, word_addr(0, 5, 4), 64'h7FFF_FFF0, 64'd0);
    hit(OP_UMIN, SIZE_4B, word_addr(0, 5, 0), 64'h0000_1234, 64'd0);
    hit(OP_UMAX, SIZE_8B, word_addr(0, 6, 0), 64'hFFFF_FFFF_0000_0000, 64'd0);
    hit(OP_AND, SIZE_8B, word_addr(0, 7, 0), 64'h0F0F_0F0F_0F0F_0F0F, 64'd0);
    hit(OP_OR, SIZE_4B, word_addr(0, 7, 4), 64'h8000_0001, 64'd0);
    hit(OP_ADD, SIZE_4B, word_addr(0, 0, 4), 64'hFFFF_FFFF, 64'd0);

    // FP add on a value the bench places first
    hit(OP_SWAP, SIZE_4B, word_addr(0, 1, 0), 64'h3FC0_0000, 64'd0);
    hit(OP_FADD, SIZE_4B, word_addr(0, 1, 0), 64'h4010_0000, 64'd0);
    hit(OP_FADD, SIZE_4B, word_addr(0, 1, 0), 64'h3380_0001, 64'd0);
    hit(OP_FADD, SIZE_4B, word_addr(0, 1, 4), 64'hC2F6_E979, 64'd0);

    // Back-to-back ops to one word, through the forwarding paths
    for (int i = 0; i < 6; i++) begin
      send_req(OP_ADD, SIZE_8B, word_addr(0, 0, 0), 64'(i * 3 + 1), 64'd0, txn);
    end
    send_req(OP_XOR, SIZE_8B, word_addr(0, 0, 0), 64'h00FF_00FF_00FF_00FF, 64'd0, txn);
    send_req(OP_FADD, SIZE_4B, word_addr(0, 1, 0), 64'h3F80_0000, 64'd0, txn);
    send_req(OP_ADD, SIZE_4B, word_addr(0, 1, 4), 64'd9, 64'd0, txn);
    wait_responses(200);

    // A miss to a second line with a hit to the first behind it
    send_req(OP_ADD, SIZE_8B, word_addr(1, 3, 0), 64'd100, 64'd0, txn);
    send_req(OP_ADD, SIZE_8B, word_addr(0, 2, 0), 64'd1, 64'd0, txn);
    wait_responses(200);
    if (fetches[1] != 1) begin
      $display("ERROR: line 1 made %0d fetches, expected 1", fetches[1]);
      errors++;
    end

    // Snoop of the dirty line: the answer carries the model's line
    repeat (5) next_cycle();
    snoop_request_line = 0;
    snoop_request = 1'b1;
    for (int c = 0; c < 200 && (snoop_request || snoop_open[0]); c++) next_cycle();
    if (snoop_request || snoop_open[0]) begin
      $display("ERROR: snoop of line 0 not answered");
      errors++;
      finish_test();
    end
    if (snoop_answer_samples > SNOOP_BOUND) begin
      $display("ERROR: snoop answered after %0d cycles, bound %0d", snoop_answer_samples,
               SNOOP_BOUND);
      errors++;
    end

    // The line comes back from the home with the snooped data
    send_req(OP_ADD, SIZE_8B, word_addr(0, 0, 0), 64'd7, 64'd0, txn);
    send_req(OP_XOR, SIZE_4B, word_addr(0, 3, 0), 64'h1234_5678, 64'd0, txn);
    wait_responses(200);
    if (fetches[0] != 2) begin
      $display("ERROR: line 0 made %0d fetches after the snoop, expected 2", fetches[0]);
      errors++;
    end

    // Barrier arrivals, one completing the generation
    send_req(OP_BARRIER_ARRIVE, SIZE_8B, 48'(TEST_BARRIER), 64'd0, 64'd0, txn);
    wait_responses(100);
    send_req(OP_BARRIER_ARRIVE, SIZE_8B, 48'(TEST_BARRIER), 64'd0, 64'd0, txn);
    wait_responses(100);
    send_req(OP_BARRIER_ARRIVE, SIZE_8B, 48'(TEST_BARRIER), 64'd0, 64'd0, txn);
    wait_responses(100);

    // Error response raises the interrupt, and clearing the bit drops it
    send_req(OP_UNASSIGNED, SIZE_8B, word_addr(2, 0, 0), 64'd0, 64'd0, txn);
    wait_responses(100);
    repeat (4) next_cycle();
    if (irq_o !== 1'b1) begin
      $display("ERROR: irq_o not raised by an error response");
      errors++;
    end
    apb_expect(REG_ERR_STATUS, 32'h0000_0001);
    apb_write(REG_ERR_STATUS, 32'h0000_0001);
    repeat (2) next_cycle();
    if (irq_o !== 1'b0) begin
      $display("ERROR: irq_o still high after ERR_STATUS was cleared");
      errors++;
    end
    apb_expect(REG_ERR_STATUS, 32'h0000_0000);

    repeat (50) next_cycle();
    finish_test();
  end

  // WATCHDOG
  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("ERROR: test did not finish in %0d cycles", TIMEOUT_CYCLES);
    errors++;
    finish_test();
  end

endmodule
