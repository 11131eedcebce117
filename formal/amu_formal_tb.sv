// Formal harness of the atomic unit, with the rules of its peers as assumptions.
module amu_formal_tb
  import amu_pkg::*;
#(
    parameter int unsigned LINES = 8,
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned FETCH_SLOTS = 2,
    parameter int unsigned WB_IDS = 2,
    parameter int unsigned EVICT_LOW_WATER = 2,
    parameter int unsigned FILL_BUFS = 2,
    parameter int unsigned BARRIERS = 2,
    parameter int unsigned MONITOR_KEYS = 2,
    // FABRIC
    parameter int unsigned LINE_CHOICES = 2,  // lines addressed, 1 to 4
    parameter logic [15:0] OPCODES = 16'hFFFF,  // opcodes sent, one bit each
    parameter logic [3:0] SIZES = 4'hF,  // sizes sent, one bit each
    parameter bit ALIGNED = 1'b0,  // addresses aligned to the size
    parameter int unsigned ID_BITS = 4,  // free bits of src and txn together
    parameter bit ID_UNIQUE = 1'b1,  // ids of outstanding requests differ
    parameter int unsigned VALUE_BITS = 1,  // free low bits in each half of operands and lines
    parameter int unsigned RSP_ENTRIES = 2,
    parameter bit FABRIC_EAGER = 1'b0,  // responses taken and credited at once
    // HOME
    parameter int unsigned HOME_ENTRIES = 2,  // receive entries on REQ, WB and SRSP
    parameter bit HOME_EAGER = 1'b0,  // REQ, WB and SRSP credited at once
    parameter bit GRANT_ERRORS = 1'b1,
    parameter bit RETRIES = 1'b1,
    parameter bit SNOOPS = 1'b1,
    // APB
    parameter bit APB_DRAIN = 1'b0,  // a CTRL write may start the drain
    parameter bit APB_BACKOFF = 1'b0,  // RETRY_BACKOFF may be written with 0 to 3
    parameter bit APB_BARRIER = 1'b0,  // barrier 0 may be set up
    // START
    parameter int unsigned PREFIX = 0,  // cycles of the fixed start, 0 for none
    // PROPERTIES
    parameter bit CHECK_RESPONSES = 1'b0,
    parameter bit CHECK_ORDER = 1'b0,
    parameter bit CHECK_OWNERSHIP = 1'b0,
    parameter bit CHECK_SNOOP_BOUND = 1'b0,
    parameter int unsigned SNOOP_BOUND = 30  // one line, no hit beside a snoop
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    // FABRIC CHOICES
    input logic                       req_valid_i,
    input logic       [SRC_W-1:0]     req_src_i,
    input logic       [TXN_W-1:0]     req_txn_i,
    input logic       [        3:0]   req_opcode_i,
    input logic       [        1:0]   req_size_i,
    input logic       [        1:0]   req_line_i,
    input logic       [        2:0]   req_byte_i,
    input logic                       req_barrier_bad_i,
    input data_t                      req_data_i,
    input data_t                      req_compare_i,
    input logic                       rsp_credit_i,
    input logic                       rsp_pop_i,
    // HOME CHOICES
    input logic                       home_req_credit_i,
    input logic                       home_req_pop_i,
    input logic                       home_wb_credit_i,
    input logic                       home_wb_pop_i,
    input logic                       home_srsp_credit_i,
    input logic                       home_srsp_pop_i,
    input logic                       gnt_valid_i,
    input logic       [FETCH_ID_W-1:0] gnt_id_i,
    input logic                       gnt_error_i,
    input logic                       hrsp_valid_i,
    input logic                       hrsp_retry_i,
    input logic       [HOME_ID_W-1:0] hrsp_id_i,
    input logic                       snp_valid_i,
    input logic       [        1:0]   snp_line_i,
    // APB CHOICES
    input logic                       apb_start_i,
    input logic       [        1:0]   apb_kind_i,
    input logic       [        1:0]   apb_value_i,
    // SYMBOLIC CONSTANTS, taken in the first cycle
    input logic       [SRC_W-1:0]     tag_src_i,
    input logic       [TXN_W-1:0]     tag_txn_i,
    input data_t      [        3:0][1:0] mem_init_i
);

  localparam int unsigned FETCH_IW = $clog2(FETCH_SLOTS);
  localparam int unsigned WB_IW = $clog2(WB_IDS);
  localparam int unsigned ID_COUNT = 1 << ID_BITS;
  localparam int unsigned ID_IW = (ID_BITS == 0) ? 1 : ID_BITS;
  localparam int unsigned SRC_FREE = (ID_BITS > 1) ? 1 : 0;
  localparam int unsigned TXN_FREE = ID_BITS - SRC_FREE;
  localparam int unsigned LINE_IW = 2;

  typedef logic [LINE_IW-1:0] line_idx_t;
  typedef logic [ID_IW-1:0] id_idx_t;

  typedef enum logic [1:0] {
    HOME_FREE,
    HOME_FETCH,
    HOME_HELD,
    HOME_GIVEN
  } home_line_e;

  // VALUES
  function automatic data_t small_value(input data_t value);
    data_t mask;
    mask = '0;
    for (int b = 0; b < int'(VALUE_BITS); b++) begin
      mask[b]    = 1'b1;
      mask[32+b] = 1'b1;
    end
    return value & mask;
  endfunction

  function automatic data_t sized(input logic [1:0] size, input data_t value);
    return (size == 2'(SIZE_8B)) ? value : {32'd0, value[31:0]};
  endfunction

  // Reference ALU of the integer opcodes
  function automatic data_t alu_result(input logic [3:0] opcode, input logic [1:0] size,
                                       input data_t old, input data_t operand,
                                       input data_t compare);
    data_t a;
    data_t b;
    data_t result;
    logic  less_signed;
    logic  less_unsigned;
    a = sized(size, old);
    b = sized(size, operand);
    less_unsigned = a < b;
    less_signed = (size == 2'(SIZE_8B)) ?
        ($signed(a) < $signed(b)) : ($signed(a[31:0]) < $signed(b[31:0]));
    unique case (opcode)
      4'(OP_SWAP): result = b;
      4'(OP_CAS):  result = (a == sized(size, compare)) ? b : a;
      4'(OP_ADD):  result = a + b;
      4'(OP_AND):  result = a & b;
      4'(OP_OR):   result = a | b;
      4'(OP_XOR):  result = a ^ b;
      4'(OP_SMIN): result = less_signed ? a : b;
      4'(OP_SMAX): result = less_signed ? b : a;
      4'(OP_UMIN): result = less_unsigned ? a : b;
      4'(OP_UMAX): result = less_unsigned ? b : a;
      default:     result = a;
    endcase
    return sized(size, result);
  endfunction

  // Decode without error, from the opcode and size tables
  function automatic logic int_ok(input logic [3:0] opcode, input logic [1:0] size,
                                  input logic [2:0] byte_offset);
    logic aligned;
    aligned = (size == 2'(SIZE_8B)) ? (byte_offset == '0) : (byte_offset[1:0] == '0);
    return (opcode <= 4'(OP_UMAX)) && (size inside {2'(SIZE_4B), 2'(SIZE_8B)}) && aligned;
  endfunction

  function automatic logic writer_ok(input logic [3:0] opcode, input logic [1:0] size,
                                     input logic [2:0] byte_offset);
    logic fadd_ok;
    fadd_ok = (opcode == 4'(OP_FADD)) && (size inside {2'(SIZE_2B), 2'(SIZE_4B)}) &&
        ((size == 2'(SIZE_4B)) ? (byte_offset[1:0] == '0) : !byte_offset[0]);
    return int_ok(opcode, size, byte_offset) || fadd_ok;
  endfunction

  // 16-bit lanes of a word that an op of this size and offset covers
  function automatic lane_mask_t lanes_of(input logic [1:0] size, input logic [2:0] byte_offset);
    unique case (size)
      2'(SIZE_8B): return 4'b1111;
      2'(SIZE_4B): return byte_offset[2] ? 4'b1100 : 4'b0011;
      default:     return 4'b0001 << byte_offset[2:1];
    endcase
  endfunction

  // Ids with ID_BITS free bits, one in src and the rest in txn
  function automatic src_t small_src(input src_t src);
    return src & src_t'((1 << SRC_FREE) - 1);
  endfunction

  function automatic txn_t small_txn(input txn_t txn);
    return txn & txn_t'((1 << TXN_FREE) - 1);
  endfunction

  function automatic logic id_known(input src_t src, input txn_t txn);
    return (src == small_src(src)) && (txn == small_txn(txn));
  endfunction

  function automatic id_idx_t id_index(input src_t src, input txn_t txn);
    return id_idx_t'((32'(src) << TXN_FREE) | 32'(txn));
  endfunction

  // Lines differ in the lowest and the highest bits of the line address.
  function automatic line_addr_t line_addr_of(input line_idx_t index);
    return {index[1], 39'd0, index[0], 1'b1};
  endfunction

  logic started_q = 1'b0;

  // SYMBOLIC CONSTANTS
  src_t  tag_src_q;
  txn_t  tag_txn_q;
  data_t mem_init_q[4][2];
  src_t  tag_src;
  txn_t  tag_txn;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      tag_src_q <= tag_src_i;
      tag_txn_q <= tag_txn_i;
      for (int l = 0; l < 4; l++) begin
        for (int w = 0; w < 2; w++) begin
          mem_init_q[l][w] <= small_value(mem_init_i[l][w]);
        end
      end
    end
  end

  assign tag_src = small_src(started_q ? tag_src_q : tag_src_i);
  assign tag_txn = small_txn(started_q ? tag_txn_q : tag_txn_i);

  // UNIT UNDER TEST
  amu_req_flit_t                        req_flit;
  logic                                 fab_req_credit;
  logic                                 fab_rsp_valid;
  amu_rsp_flit_t                        fab_rsp_flit;
  logic                                 fab_link_up;
  logic                                 home_req_valid;
  amu_home_req_flit_t                   home_req_flit;
  logic                                 home_wb_valid;
  amu_home_wb_flit_t                    home_wb_flit;
  logic                                 home_srsp_valid;
  amu_home_srsp_flit_t                  home_srsp_flit;
  amu_home_gnt_flit_t                   gnt_flit;
  logic                                 home_gnt_credit;
  amu_home_rsp_flit_t                   hrsp_flit;
  logic                                 home_rsp_credit;
  amu_home_snp_flit_t                   snp_flit;
  logic                                 home_snp_credit;
  logic                                 home_link_up;
  logic                [APB_ADDR_W-1:0] apb_paddr;
  logic                                 apb_psel;
  logic                                 apb_penable;
  logic                [APB_DATA_W-1:0] apb_pwdata;
  logic                [APB_DATA_W-1:0] apb_prdata;
  logic                                 apb_pready;
  logic                                 apb_pslverr;
  logic                                 irq;

  amu_top #(
      .FP_EN          (1'b1),
      .SYNC_EN        (1'b1),
      .LINES          (LINES),
      .ENTRIES        (ENTRIES),
      .FETCH_SLOTS    (FETCH_SLOTS),
      .WB_IDS         (WB_IDS),
      .EVICT_LOW_WATER(EVICT_LOW_WATER),
      .BARRIERS       (BARRIERS),
      .MONITOR_KEYS   (MONITOR_KEYS),
      .FILL_BUFS      (FILL_BUFS)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fab_req_valid_i   (req_valid_i),
      .fab_req_flit_i    (req_flit),
      .fab_req_credit_o  (fab_req_credit),
      .fab_rsp_valid_o   (fab_rsp_valid),
      .fab_rsp_flit_o    (fab_rsp_flit),
      .fab_rsp_credit_i  (rsp_credit_i),
      .fab_link_up_o     (fab_link_up),
      .home_req_valid_o  (home_req_valid),
      .home_req_flit_o   (home_req_flit),
      .home_req_credit_i (home_req_credit_i),
      .home_wb_valid_o   (home_wb_valid),
      .home_wb_flit_o    (home_wb_flit),
      .home_wb_credit_i  (home_wb_credit_i),
      .home_srsp_valid_o (home_srsp_valid),
      .home_srsp_flit_o  (home_srsp_flit),
      .home_srsp_credit_i(home_srsp_credit_i),
      .home_gnt_valid_i  (gnt_valid_i),
      .home_gnt_flit_i   (gnt_flit),
      .home_gnt_credit_o (home_gnt_credit),
      .home_rsp_valid_i  (hrsp_valid_i),
      .home_rsp_flit_i   (hrsp_flit),
      .home_rsp_credit_o (home_rsp_credit),
      .home_snp_valid_i  (snp_valid_i),
      .home_snp_flit_i   (snp_flit),
      .home_snp_credit_o (home_snp_credit),
      .home_link_up_o    (home_link_up),
      .apb_paddr_i       (apb_paddr),
      .apb_psel_i        (apb_psel),
      .apb_penable_i     (apb_penable),
      .apb_pwrite_i      (1'b1),
      .apb_pwdata_i      (apb_pwdata),
      .apb_pstrb_i       (4'hF),
      .apb_pprot_i       (3'd0),
      .apb_prdata_o      (apb_prdata),
      .apb_pready_o      (apb_pready),
      .apb_pslverr_o     (apb_pslverr),
      .irq_o             (irq)
  );

  // RESET AND LINK
  logic       fab_seen_q = 1'b0;
  logic [7:0] cycle_q = '0;
  logic       in_prefix;
  logic       home_seen_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    if (cycle_q != '1) begin
      cycle_q <= cycle_q + 8'd1;
    end
    fab_seen_q  <= fab_link_up;
    home_seen_q <= home_link_up;
  end

  // FABRIC REQUESTS
  logic [3:0] fab_credits_q = '0;
  logic [4:0] open_q = '0;  // accepted requests without a response
  logic       req_counted;
  logic       req_barrier_op;
  logic       req_writer;
  logic       req_int;
  lane_mask_t req_lanes;

  assign req_barrier_op = req_opcode_i inside {4'(OP_BARRIER_ARRIVE), 4'(OP_WAIT_BARRIER)};

  always_comb begin
    req_flit         = '0;
    req_flit.src     = small_src(req_src_i);
    req_flit.txn     = small_txn(req_txn_i);
    req_flit.opcode  = amu_opcode_e'(req_opcode_i);
    req_flit.size    = amu_size_e'(req_size_i);
    req_flit.addr    = {line_addr_of(req_line_i), 3'd0, req_byte_i};
    req_flit.data    = small_value(req_data_i);
    req_flit.compare = (VALUE_BITS == 0) ? data_t'(req_compare_i[0]) : small_value(req_compare_i);
    if (req_barrier_op) begin
      req_flit.addr = req_barrier_bad_i ? addr_t'(BARRIERS) : '0;
      req_flit.compare = data_t'(req_compare_i[0]);
    end
  end

  assign req_counted = req_valid_i && (req_opcode_i != 4'(OP_CREDIT_RETURN));
  assign req_int = int_ok(req_opcode_i, req_size_i, req_byte_i);
  assign req_writer = writer_ok(req_opcode_i, req_size_i, req_byte_i);
  assign req_lanes = lanes_of(req_size_i, req_byte_i);

  always_ff @(posedge clk_i) begin
    fab_credits_q <= fab_credits_q + 4'(fab_req_credit) - 4'(req_valid_i);
    open_q        <= open_q + 5'(req_counted) - 5'(fab_rsp_valid);
  end

  // RESPONSE RECEIVER
  logic rsp_overrun;
  logic rsp_starved;

  amu_formal_peer #(
      .ENTRIES(RSP_ENTRIES)
  ) u_rsp_peer (
      .clk_i      (clk_i),
      .link_seen_i(fab_seen_q && fab_link_up),
      .eager_i    (FABRIC_EAGER || in_prefix),
      .valid_i    (fab_rsp_valid),
      .credit_i   (rsp_credit_i),
      .pop_i      (rsp_pop_i),
      .overrun_o  (rsp_overrun),
      .starved_o  (rsp_starved)
  );

  // HOME RECEIVERS
  logic home_req_overrun;
  logic home_wb_overrun;
  logic home_srsp_overrun;
  logic home_req_starved;
  logic home_wb_starved;
  logic srsp_starved;

  amu_formal_peer #(
      .ENTRIES(HOME_ENTRIES)
  ) u_req_peer (
      .clk_i      (clk_i),
      .link_seen_i(home_seen_q && home_link_up),
      .eager_i    (HOME_EAGER || in_prefix),
      .valid_i    (home_req_valid),
      .credit_i   (home_req_credit_i),
      .pop_i      (home_req_pop_i),
      .overrun_o  (home_req_overrun),
      .starved_o  (home_req_starved)
  );

  amu_formal_peer #(
      .ENTRIES(HOME_ENTRIES)
  ) u_wb_peer (
      .clk_i      (clk_i),
      .link_seen_i(home_seen_q && home_link_up),
      .eager_i    (HOME_EAGER || in_prefix),
      .valid_i    (home_wb_valid),
      .credit_i   (home_wb_credit_i),
      .pop_i      (home_wb_pop_i),
      .overrun_o  (home_wb_overrun),
      .starved_o  (home_wb_starved)
  );

  amu_formal_peer #(
      .ENTRIES(HOME_ENTRIES)
  ) u_srsp_peer (
      .clk_i      (clk_i),
      .link_seen_i(home_seen_q && home_link_up),
      .eager_i    (HOME_EAGER || in_prefix),
      .valid_i    (home_srsp_valid),
      .credit_i   (home_srsp_credit_i),
      .pop_i      (home_srsp_pop_i),
      .overrun_o  (home_srsp_overrun),
      .starved_o  (srsp_starved)
  );

  // HOME MODEL
  // The home's view of each line, its memory and the ids we have outstanding.
  home_line_e                home_state_q   [LINE_CHOICES] = '{default: HOME_FREE};
  logic       [LINE_CHOICES-1:0] ack_due_q = '0;  // Grant sent, GrantAck not yet back
  logic       [LINE_CHOICES-1:0] snooped_q = '0;  // a Snoop to us is unanswered
  logic       [LINE_CHOICES-1:0] stale_ok_q = '0;  // a give-back may still cross our answer
  logic       [LINE_CHOICES-1:0] stale_dirty_q = '0;  // that answer carried data
  logic       [LINE_CHOICES-1:0] retried_q = '0;  // a ReadUnique was retried, resend due
  logic       [5:0]          snoop_age_q    [LINE_CHOICES] = '{default: '0};
  data_t                     mem_q          [LINE_CHOICES][2];
  logic       [LINE_CHOICES-1:0] mem_written_q = '0;
  logic       [FETCH_SLOTS-1:0] fetch_pending_q = '0;  // ReadUnique sent, not answered
  logic       [FETCH_SLOTS-1:0] fetch_retried_q = '0;  // answered with Retry, resend due
  line_idx_t                 fetch_line_q   [FETCH_SLOTS];
  logic       [WB_IDS-1:0]   wb_pending_q = '0;
  line_idx_t                 wb_line_q      [WB_IDS];
  logic       [3:0]          gnt_credits_q = '0;
  logic       [2:0]          hrsp_credits_q = '0;
  logic       [2:0]          snp_credits_q = '0;
  logic       [7:0]          srsp_credits_q = '0;

  function automatic logic [2:0] line_index(input line_addr_t addr);
    logic [2:0] index;
    index = 3'd4;  // none of ours
    for (int i = 0; i < int'(LINE_CHOICES); i++) begin
      if (addr == line_addr_of(line_idx_t'(i))) begin
        index = 3'(i);
      end
    end
    return index;
  endfunction

  // Word 0 of a line is the one the fabric addresses and word 1 one that no
  // op touches. The other words are zero.
  function automatic data_t mem_word(input line_idx_t line, input int unsigned word);
    if (VALUE_BITS == 0 || word > 1) begin
      return '0;
    end
    return mem_written_q[line] ? mem_q[line][word] : mem_init_q[line][word];
  endfunction

  logic       [2:0] fetch_index;
  logic       [2:0] give_index;
  logic       [2:0] answer_index;
  line_idx_t        fetch_at;
  line_idx_t        give_at;
  line_idx_t        answer_at;
  line_idx_t        gnt_line;
  line_idx_t        ack_line;
  logic             fetch_id_ok;
  logic             give_id_ok;
  logic             ack_id_ok;
  logic             give_normal;  // a WriteBack or Evict of a line the home sees held
  logic             give_stale;  // one that crossed our snoop answer
  logic             answer;  // SnpResp or SnpRespData
  logic             answer_releases;  // an answer for a line the home sees held
  logic             wb_ack;
  logic             retry;
  line_data_t       gnt_data;

  assign fetch_index = line_index(home_req_flit.line_addr);
  assign give_index = line_index(home_wb_flit.line_addr);
  assign answer_index = line_index(home_srsp_flit.line_addr);
  assign fetch_at = fetch_index[LINE_IW-1:0];
  assign give_at = give_index[LINE_IW-1:0];
  assign answer_at = answer_index[LINE_IW-1:0];
  assign fetch_id_ok = 32'(home_req_flit.id) < FETCH_SLOTS;
  assign give_id_ok = 32'(home_wb_flit.id) < WB_IDS;
  assign ack_id_ok = 32'(home_srsp_flit.id) < FETCH_SLOTS;
  assign gnt_line = fetch_line_q[gnt_id_i[FETCH_IW-1:0]];
  assign ack_line = wb_line_q[hrsp_id_i[WB_IW-1:0]];
  assign give_normal = home_wb_valid && !give_index[2] && (home_state_q[give_at] == HOME_HELD);
  assign give_stale = home_wb_valid && !give_index[2] && (home_state_q[give_at] == HOME_FREE) &&
      stale_ok_q[give_at] && (stale_dirty_q[give_at] || home_wb_flit.kind == WB_EVICT);
  assign answer = home_srsp_valid && (home_srsp_flit.kind != SRSP_GRANT_ACK) && !answer_index[2];
  assign answer_releases = answer && (home_state_q[answer_at] == HOME_HELD);
  assign wb_ack = hrsp_valid_i && hrsp_retry_i == 1'b0;
  assign retry = hrsp_valid_i && hrsp_retry_i;

  always_comb begin
    gnt_data = '0;
    for (int w = 0; w < 2; w++) begin
      gnt_data[w*DATA_W+:DATA_W] = mem_word(gnt_line, w);
    end
    gnt_flit           = '0;
    gnt_flit.id        = gnt_id_i;
    gnt_flit.error     = gnt_error_i;
    gnt_flit.data      = gnt_data;
    hrsp_flit          = '0;
    hrsp_flit.kind     = hrsp_retry_i ? HRSP_RETRY : HRSP_WB_ACK;
    hrsp_flit.id       = hrsp_id_i;
    snp_flit           = '0;
    snp_flit.line_addr = line_addr_of(snp_line_i);
  end

  always_ff @(posedge clk_i) begin
    gnt_credits_q  <= gnt_credits_q + 4'(home_gnt_credit) - 4'(gnt_valid_i);
    hrsp_credits_q <= hrsp_credits_q + 3'(home_rsp_credit) - 3'(hrsp_valid_i);
    snp_credits_q  <= snp_credits_q + 3'(home_snp_credit) - 3'(snp_valid_i);
    srsp_credits_q <= srsp_credits_q + 8'(home_srsp_credit_i && home_seen_q && home_link_up)
        - 8'(home_srsp_valid);

    // home to us
    if (gnt_valid_i) begin
      fetch_pending_q[gnt_id_i[FETCH_IW-1:0]] <= 1'b0;
      home_state_q[gnt_line] <= gnt_error_i ? HOME_FREE : HOME_HELD;
      ack_due_q[gnt_line] <= 1'b1;
      retried_q[gnt_line] <= 1'b0;
    end
    if (retry) begin
      fetch_pending_q[hrsp_id_i[FETCH_IW-1:0]] <= 1'b0;
      fetch_retried_q[hrsp_id_i[FETCH_IW-1:0]] <= 1'b1;
    end
    if (wb_ack) begin
      wb_pending_q[hrsp_id_i[WB_IW-1:0]] <= 1'b0;
      if (home_state_q[ack_line] == HOME_GIVEN) begin
        home_state_q[ack_line] <= HOME_FREE;
      end
    end
    if (snp_valid_i) begin
      snooped_q[snp_line_i] <= 1'b1;
    end

    // us to home
    if (home_req_valid && fetch_id_ok && !fetch_index[2]) begin
      fetch_pending_q[home_req_flit.id[FETCH_IW-1:0]] <= 1'b1;
      fetch_retried_q[home_req_flit.id[FETCH_IW-1:0]] <= 1'b0;
      fetch_line_q[home_req_flit.id[FETCH_IW-1:0]] <= fetch_at;
      home_state_q[fetch_at] <= HOME_FETCH;
      stale_ok_q[fetch_at] <= 1'b0;
    end
    if (home_srsp_valid && home_srsp_flit.kind == SRSP_GRANT_ACK && ack_id_ok) begin
      ack_due_q[fetch_line_q[home_srsp_flit.id[FETCH_IW-1:0]]] <= 1'b0;
    end
    if (answer) begin
      snooped_q[answer_at] <= 1'b0;
      if (answer_releases) begin
        home_state_q[answer_at] <= HOME_FREE;
        stale_ok_q[answer_at]   <= 1'b1;
        stale_dirty_q[answer_at] <= home_srsp_flit.kind == SRSP_SNP_RESP_DATA;
      end
      if (home_srsp_flit.kind == SRSP_SNP_RESP_DATA && home_state_q[answer_at] != HOME_FREE) begin
        mem_q[answer_at][0] <= home_srsp_flit.data[0+:DATA_W];
        mem_q[answer_at][1] <= home_srsp_flit.data[DATA_W+:DATA_W];
        mem_written_q[answer_at] <= 1'b1;
      end
    end
    if (home_wb_valid && give_id_ok && !give_index[2]) begin
      wb_pending_q[home_wb_flit.id[WB_IW-1:0]] <= 1'b1;
      wb_line_q[home_wb_flit.id[WB_IW-1:0]] <= give_at;
      if (give_normal) begin
        home_state_q[give_at] <= HOME_GIVEN;
      end
      stale_ok_q[give_at] <= 1'b0;
      if (give_normal && home_wb_flit.kind == WB_WRITEBACK) begin
        mem_q[give_at][0] <= home_wb_flit.data[0+:DATA_W];
        mem_q[give_at][1] <= home_wb_flit.data[DATA_W+:DATA_W];
        mem_written_q[give_at] <= 1'b1;
      end
    end
  end

  // APB MASTER
  // One write at a time: setup, then access until PREADY.
  logic                  apb_busy_q = 1'b0;
  logic                  apb_access_q = 1'b0;
  logic [APB_ADDR_W-1:0] apb_addr_q;
  logic [APB_DATA_W-1:0] apb_data_q;
  logic [APB_ADDR_W-1:0] apb_addr_new;
  logic [APB_DATA_W-1:0] apb_data_new;
  logic                  apb_kind_ok;

  always_comb begin
    apb_kind_ok  = 1'b0;
    apb_addr_new = REG_CTRL;
    apb_data_new = '0;
    unique case (apb_kind_i)
      2'd0: begin
        apb_kind_ok  = APB_DRAIN;
        apb_addr_new = REG_CTRL;
        apb_data_new = 32'h3;
      end
      2'd1: begin
        apb_kind_ok  = APB_BACKOFF;
        apb_addr_new = REG_RETRY_BACKOFF;
        apb_data_new = 32'(apb_value_i);
      end
      2'd2: begin
        apb_kind_ok  = APB_BARRIER;
        apb_addr_new = REG_BAR_CONFIG;
        apb_data_new = {16'd0, 7'd0, apb_value_i[1], 7'd0, apb_value_i[0]};
      end
      default: begin
        apb_kind_ok  = APB_BARRIER;
        apb_addr_new = REG_BAR_GEN;
        apb_data_new = 32'(apb_value_i) | 32'hFFFC;
      end
    endcase
  end

  assign apb_psel    = apb_busy_q || apb_start_i;
  assign apb_penable = apb_access_q;
  assign apb_paddr   = apb_busy_q ? apb_addr_q : apb_addr_new;
  assign apb_pwdata  = apb_busy_q ? apb_data_q : apb_data_new;

  always_ff @(posedge clk_i) begin
    if (!apb_busy_q && apb_start_i) begin
      apb_busy_q <= 1'b1;
      apb_addr_q <= apb_addr_new;
      apb_data_q <= apb_data_new;
    end
    if (apb_busy_q && !apb_access_q) begin
      apb_access_q <= 1'b1;
    end
    if (apb_access_q && apb_pready) begin
      apb_busy_q   <= 1'b0;
      apb_access_q <= 1'b0;
    end
  end

  // ENVIRONMENT RULES
  // FIXED START
  // In the first PREFIX cycles the fabric sends one 8-byte ADD to line 0 as
  // soon as it holds a credit, the home grants it at once and nothing else
  // happens. Every input is free after that.
  logic first_sent_q = 1'b0;

  assign in_prefix = 32'(cycle_q) < PREFIX;

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      first_sent_q <= 1'b1;
    end
  end

  always_comb begin
    if (in_prefix) begin
      prefix_request : assume (req_valid_i == (fab_credits_q != '0 && !first_sent_q));
      prefix_request_add : assume (req_opcode_i == 4'(OP_ADD) && req_size_i == 2'(SIZE_8B) &&
                                   req_line_i == '0 && req_byte_i == '0 && req_data_i == '0 &&
                                   req_compare_i == '0 && req_src_i == '0 && req_txn_i == '0 &&
                                   !req_barrier_bad_i);
      prefix_grant : assume (gnt_valid_i == (gnt_credits_q != '0 && fetch_pending_q != '0));
      prefix_quiet : assume (!gnt_error_i && !hrsp_valid_i && !snp_valid_i && !apb_start_i);
    end
  end

  logic snoop_line_free;

  // No Snoop while a Grant awaits its GrantAck, while we fetch the line, or
  // while an earlier Snoop of the line is unanswered
  assign snoop_line_free = !ack_due_q[snp_line_i] && !snooped_q[snp_line_i] &&
      (home_state_q[snp_line_i] != HOME_FETCH);

  always_comb begin
    reset_first_cycle : assume (rst_ni == started_q);
    if (req_valid_i) begin
      req_needs_credit : assume (fab_credits_q != '0);
      req_opcode_allowed : assume (OPCODES[req_opcode_i]);
      req_size_allowed : assume (SIZES[req_size_i]);
      req_line_known : assume (32'(req_line_i) < LINE_CHOICES);
      if (ALIGNED) begin
        req_aligned : assume (req_byte_i == (req_byte_i & (3'b111 << req_size_i)));
      end
    end
    if (gnt_valid_i) begin
      gnt_needs_credit : assume (gnt_credits_q != '0);
      gnt_answers_fetch :
      assume (32'(gnt_id_i) < FETCH_SLOTS && fetch_pending_q[gnt_id_i[FETCH_IW-1:0]]);
      gnt_error_allowed : assume (!gnt_error_i || GRANT_ERRORS);
    end
    if (hrsp_valid_i) begin
      hrsp_needs_credit : assume (hrsp_credits_q != '0);
    end
    if (retry) begin
      retry_allowed : assume (RETRIES);
      retry_or_grant : assume (!gnt_valid_i || (gnt_id_i != hrsp_id_i[FETCH_ID_W-1:0]));
      retry_answers_fetch :
      assume (32'(hrsp_id_i) < FETCH_SLOTS && fetch_pending_q[hrsp_id_i[FETCH_IW-1:0]]);
    end
    if (wb_ack) begin
      ack_answers_give_back : assume (32'(hrsp_id_i) < WB_IDS && wb_pending_q[hrsp_id_i[WB_IW-1:0]]);
      ack_not_under_snoop : assume (!snooped_q[ack_line]);
    end
    if (snp_valid_i) begin
      snoop_allowed : assume (SNOOPS && snp_credits_q != '0);
      snoop_line_known : assume (32'(snp_line_i) < LINE_CHOICES);
      snoop_line_ready : assume (snoop_line_free);
    end
    if (apb_start_i) begin
      apb_write_allowed : assume (apb_kind_ok);
    end
  end

  // TAGGED REQUEST A
  // A is the request with the symbolic id. B is the next write to any byte
  // of A, and the pair is checked when B has A's address and size.
  logic       a_sent_q = 1'b0;
  logic       a_done_q = 1'b0;
  logic       a_int_q;
  logic [3:0] a_opcode_q;
  logic [1:0] a_size_q;
  line_idx_t  a_line_q;
  logic [2:0] a_byte_q;
  lane_mask_t a_lanes_q;
  data_t      a_data_q;
  data_t      a_compare_q;
  logic [3:0] a_status_q;
  data_t      a_old_q;
  logic       a_given_q = 1'b0;  // A's line was given back while A waited
  logic       a_hold_q = 1'b0;  // A was performed in the hold still current
  logic       a_last_q = 1'b0;  // no later op to A's bytes has arrived

  logic       b_sent_q = 1'b0;
  logic       b_done_q = 1'b0;
  logic       b_same_q;  // same address and size as A
  logic       b_int_q;
  logic [3:0] b_status_q;
  data_t      b_old_q;

  logic       req_is_a;
  logic       req_meets_a;
  logic       rsp_is_a;
  logic       rsp_is_b;
  logic       a_rsp_now;
  logic [3:0] a_status;
  data_t      a_old;
  logic       a_performed;
  logic       b_performed;
  data_t      a_expected;

  assign req_is_a = req_counted && (req_flit.src == tag_src) && (req_flit.txn == tag_txn);
  assign req_meets_a = req_counted && a_sent_q && !req_barrier_op &&
      req_writer && (req_line_i == a_line_q) && ((req_lanes & a_lanes_q) != '0);
  assign rsp_is_a = fab_rsp_valid && (fab_rsp_flit.src == tag_src) &&
      (fab_rsp_flit.txn == tag_txn);
  assign a_rsp_now = rsp_is_a && a_sent_q && !a_done_q;

  // The fabric sends A's id once, so any later response with it is a second one.
  assign a_status = a_done_q ? a_status_q : fab_rsp_flit.status;
  assign a_old = a_done_q ? a_old_q : fab_rsp_flit.data;
  assign a_performed = (a_done_q || a_rsp_now) && a_int_q &&
      (a_status inside {4'(ST_OK), 4'(ST_CMP_FAIL)});
  assign a_expected = (a_status == 4'(ST_OK)) ?
      alu_result(a_opcode_q, a_size_q, a_old, a_data_q, a_compare_q) : sized(a_size_q, a_old);

  always_comb begin
    if (ID_UNIQUE) begin
      a_id_once : assume (!req_is_a || !a_sent_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_is_a) begin
      a_sent_q    <= 1'b1;
      a_int_q     <= req_int;
      a_opcode_q  <= req_opcode_i;
      a_size_q    <= req_size_i;
      a_line_q    <= req_line_i;
      a_byte_q    <= req_byte_i;
      a_lanes_q   <= req_lanes;
      a_data_q    <= req_flit.data;
      a_compare_q <= req_flit.compare;
      a_last_q    <= 1'b1;
    end
    if (a_rsp_now) begin
      a_done_q   <= 1'b1;
      a_status_q <= fab_rsp_flit.status;
      a_old_q    <= fab_rsp_flit.data;
    end

    if (req_meets_a && !b_sent_q) begin
      b_sent_q <= 1'b1;
      b_int_q  <= req_int;
      b_same_q <= (req_byte_i == a_byte_q) && (req_size_i == a_size_q);
    end
    if (req_meets_a) begin
      a_last_q <= 1'b0;
    end
  end

  // B is told by its own id, which the fabric keeps until B is answered.
  src_t b_src_q;
  txn_t b_txn_q;

  always_ff @(posedge clk_i) begin
    if (req_meets_a && !b_sent_q) begin
      b_src_q <= req_flit.src;
      b_txn_q <= req_flit.txn;
    end
    if (rsp_is_b) begin
      b_done_q   <= 1'b1;
      b_status_q <= fab_rsp_flit.status;
      b_old_q    <= fab_rsp_flit.data;
    end
  end

  assign rsp_is_b = fab_rsp_valid && b_sent_q && !b_done_q && (fab_rsp_flit.src == b_src_q) &&
      (fab_rsp_flit.txn == b_txn_q);
  assign b_performed = b_int_q && (b_status_q inside {4'(ST_OK), 4'(ST_CMP_FAIL)});

  // OPEN IDS
  // Responses are told apart by their ids alone, so the fabric keeps the ids
  // of its outstanding requests distinct.
  logic [ID_COUNT-1:0] id_open_q = '0;
  logic                rsp_id_open;

  assign rsp_id_open = id_known(fab_rsp_flit.src, fab_rsp_flit.txn) &&
      id_open_q[id_index(fab_rsp_flit.src, fab_rsp_flit.txn)];

  always_ff @(posedge clk_i) begin
    if (fab_rsp_valid && rsp_id_open) begin
      id_open_q[id_index(fab_rsp_flit.src, fab_rsp_flit.txn)] <= 1'b0;
    end
    if (req_counted) begin
      id_open_q[id_index(req_flit.src, req_flit.txn)] <= 1'b1;
    end
  end

  always_comb begin
    if (ID_UNIQUE && req_counted) begin
      req_id_free : assume (!id_open_q[id_index(req_flit.src, req_flit.txn)]);
    end
  end

  // CHANNEL PROTOCOL
  always_comb begin
    if (started_q) begin
      req_credits_bounded : assert (32'(fab_credits_q) <= REQ_CREDITS);
      gnt_credits_bounded : assert (32'(gnt_credits_q) <= FILL_BUFS);
      hrsp_credits_bounded : assert (32'(hrsp_credits_q) <= HRSP_CREDITS);
      snp_credits_bounded : assert (32'(snp_credits_q) <= SNP_CREDITS);
      rsp_has_credit : assert (!rsp_overrun);
      home_req_has_credit : assert (!home_req_overrun);
      home_wb_has_credit : assert (!home_wb_overrun);
      home_srsp_has_credit : assert (!home_srsp_overrun);
    end
  end

  // PROPERTY 1: EVERY REQUEST GETS EXACTLY ONE RESPONSE
  if (CHECK_RESPONSES) begin : g_responses
    always_comb begin
      if (started_q) begin
        response_has_request : assert (!fab_rsp_valid || rsp_id_open);
        requests_held : assert (32'(fab_credits_q) + 32'(open_q) <= REQ_CREDITS + ENTRIES);
      end
    end

    // REACHABILITY
    always_comb begin
      if (started_q) begin
        reach_table_full : cover (32'(open_q) >= ENTRIES);
        reach_error_response : cover (fab_rsp_valid && fab_rsp_flit.status[3]);
        reach_retry_resend :
        cover (home_req_valid && fetch_retried_q[home_req_flit.id[FETCH_IW-1:0]]);
        reach_drain : cover (apb_access_q && apb_pready && apb_addr_q == REG_CTRL);
      end
    end
  end

  // PROPERTY 2: SAME-ADDRESS ORDER
  // B's old value is A's result, whatever the sources of A and B.
  if (CHECK_ORDER) begin : g_order
    always_comb begin
      if (started_q) begin
        if (a_done_q && a_int_q) begin
          int_op_status : assert (a_status_q inside {4'(ST_OK), 4'(ST_CMP_FAIL), 4'(ST_ERR_FETCH)});
        end
        if (a_done_q && a_performed) begin
          cas_status :
          assert ((a_status_q == 4'(ST_CMP_FAIL)) == ((a_opcode_q == 4'(OP_CAS)) &&
                                                     (sized(a_size_q, a_old_q) !=
                                                      sized(a_size_q, a_compare_q))));
          old_zero_extended : assert (a_old_q == sized(a_size_q, a_old_q));
        end
        if (a_done_q && b_done_q && b_same_q && a_performed && b_performed) begin
          order_same_address : assert (b_old_q == a_expected);
        end
      end
    end

    // REACHABILITY
    always_comb begin
      if (started_q) begin
        reach_pair : cover (a_done_q && b_done_q && b_same_q && a_performed && b_performed);
      end
    end
  end

  // PROPERTY 3: LINES ARE GIVEN BACK ONLY WHEN HELD, WITH THEIR WRITES
  if (CHECK_OWNERSHIP) begin : g_ownership
    logic       given;
    logic       given_dirty;
    line_data_t given_data;
    data_t      given_word;
    data_t      given_lanes;
    logic       a_this_hold;
    logic       a_fresh;

    always_comb begin
      given = 1'b0;
      given_dirty = 1'b0;
      given_data = home_wb_flit.data;
      if (give_normal && (give_at == a_line_q)) begin
        given = 1'b1;
        given_dirty = home_wb_flit.kind == WB_WRITEBACK;
      end else if (answer_releases && (answer_at == a_line_q)) begin
        given = 1'b1;
        given_dirty = home_srsp_flit.kind == SRSP_SNP_RESP_DATA;
        given_data = home_srsp_flit.data;
      end
      given_word = given_data[0+:DATA_W];
      given_lanes = (a_size_q == 2'(SIZE_8B)) ? given_word
          : {32'd0, given_word[a_byte_q[2]*32+:32]};
      // With no give-back between A's arrival and its response, A was
      // performed in the hold that is current when the response leaves.
      a_fresh = a_rsp_now && a_performed && !a_given_q && home_state_q[a_line_q] == HOME_HELD;
      a_this_hold = a_hold_q || a_fresh;
    end

    always_ff @(posedge clk_i) begin
      if (a_sent_q && !a_done_q && !a_rsp_now && given) begin
        a_given_q <= 1'b1;
      end
      if (a_fresh) begin
        a_hold_q <= 1'b1;
      end
      if (given) begin
        a_hold_q <= 1'b0;
      end
    end

    always_comb begin
      if (started_q) begin
        if (home_req_valid) begin
          fetch_known_line : assert (!fetch_index[2]);
          fetch_id_free : assert (fetch_id_ok && !fetch_pending_q[home_req_flit.id[FETCH_IW-1:0]]);
          fetch_line_free :
          assert (fetch_retried_q[home_req_flit.id[FETCH_IW-1:0]] ?
                  (fetch_line_q[home_req_flit.id[FETCH_IW-1:0]] == fetch_at) :
                  (home_state_q[fetch_at] == HOME_FREE));
        end
        if (home_srsp_valid && home_srsp_flit.kind == SRSP_GRANT_ACK) begin
          grant_ack_due : assert (ack_id_ok && ack_due_q[fetch_line_q[home_srsp_flit.id[FETCH_IW-1:0]]]);
        end
        if (home_wb_valid) begin
          give_known_line : assert (!give_index[2]);
          give_id_free : assert (give_id_ok && !wb_pending_q[home_wb_flit.id[WB_IW-1:0]]);
          give_line_held : assert (give_normal || give_stale);
        end
        if (home_srsp_valid) begin
          srsp_kind_known : assert (home_srsp_flit.kind != 2'd3);
        end
        if (answer) begin
          answer_has_snoop : assert (snooped_q[answer_at]);
          answer_data_held : assert (home_srsp_flit.kind != SRSP_SNP_RESP_DATA ||
                                     home_state_q[answer_at] != HOME_FREE);
        end
        if (give_normal && home_wb_flit.kind == WB_WRITEBACK) begin
          untouched_word_kept :
          assert (home_wb_flit.data[LINE_W-1:DATA_W] == (LINE_W - DATA_W)'(mem_word(give_at, 1)));
        end
        if (answer_releases && home_srsp_flit.kind == SRSP_SNP_RESP_DATA) begin
          untouched_word_answered :
          assert (home_srsp_flit.data[LINE_W-1:DATA_W] ==
                  (LINE_W - DATA_W)'(mem_word(answer_at, 1)));
        end
        if (given && a_this_hold && a_last_q && a_performed) begin
          write_makes_dirty : assert ((a_status != 4'(ST_OK)) || given_dirty);
          last_write_given_back : assert (!given_dirty || (given_lanes == a_expected));
        end
      end
    end

    // REACHABILITY
    always_comb begin
      if (started_q) begin
        reach_given_write :
        cover (given && a_this_hold && a_last_q && a_performed && a_status == ST_OK && given_dirty);
        reach_writeback : cover (give_normal && home_wb_flit.kind == WB_WRITEBACK);
        reach_answer_data : cover (answer_releases && home_srsp_flit.kind == SRSP_SNP_RESP_DATA);
      end
    end
  end

  // PROPERTY 4: SNOOP BOUND
  // A snoop's age counts the cycles since it was valid on SNP in which we
  // held an SRSP credit.
  if (CHECK_SNOOP_BOUND) begin : g_snoop_bound
    logic [5:0] age_now[LINE_CHOICES];
    logic       in_time;

    always_comb begin
      in_time = 1'b1;
      for (int i = 0; i < int'(LINE_CHOICES); i++) begin
        age_now[i] = snoop_age_q[i] + 6'(srsp_credits_q != '0);
        in_time &= !snooped_q[i] || (answer && answer_at == line_idx_t'(i)) ||
            (32'(age_now[i]) < SNOOP_BOUND);
      end
    end

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < int'(LINE_CHOICES); i++) begin
        if (snp_valid_i && snp_line_i == line_idx_t'(i)) begin
          snoop_age_q[i] <= '0;
        end else if (snooped_q[i] && age_now[i] != '1) begin
          snoop_age_q[i] <= age_now[i];
        end
      end
    end

    always_comb begin
      if (started_q) begin
        snoop_answered_in_time : assert (in_time);
      end
    end

    // REACHABILITY
    logic [LINE_CHOICES-1:0] ack_seen_q = '0;  // GrantAck of the line in the cycle before
    logic [LINE_CHOICES-1:0] snoop_seen_q = '0;  // the line has been snooped
    logic [5:0] deadline_age_q[LINE_CHOICES] = '{default: '0};
    logic [5:0] deadline_age_now[LINE_CHOICES];
    logic deadline_due;

    // The deadline age counts like a snoop's age but goes on after the answer,
    // so its cover shows the first cycle in which the bound can fall due.
    always_comb begin
      deadline_due = 1'b0;
      for (int i = 0; i < int'(LINE_CHOICES); i++) begin
        deadline_age_now[i] = deadline_age_q[i] + 6'(srsp_credits_q != '0);
        deadline_due |= snoop_seen_q[i] && (32'(deadline_age_now[i]) == SNOOP_BOUND);
      end
    end

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < int'(LINE_CHOICES); i++) begin
        ack_seen_q[i] <= home_srsp_valid && home_srsp_flit.kind == SRSP_GRANT_ACK &&
            fetch_line_q[home_srsp_flit.id[FETCH_IW-1:0]] == line_idx_t'(i);
        if (snp_valid_i && snp_line_i == line_idx_t'(i)) begin
          snoop_seen_q[i]   <= 1'b1;
          deadline_age_q[i] <= '0;
        end else if (snoop_seen_q[i] && deadline_age_now[i] != '1) begin
          deadline_age_q[i] <= deadline_age_now[i];
        end
      end
    end

    always_comb begin
      if (started_q) begin
        reach_snoop_busy : cover (snp_valid_i && open_q >= 5'd2);
        reach_snoop_after_grant : cover (snp_valid_i && ack_seen_q[snp_line_i]);
        reach_snoop_data : cover (answer && home_srsp_flit.kind == SRSP_SNP_RESP_DATA);
        reach_snoop_deadline : cover (deadline_due);
      end
    end
  end

endmodule
