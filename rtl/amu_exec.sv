// Execute pipeline: line store read, lane forwarding, integer ALU, FP add and line store write.
module amu_exec
  import amu_pkg::*;
#(
    parameter bit FP_EN = 1'b0,
    parameter bit SYNC_EN = 1'b0,
    // The package default is named on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned LINES = amu_pkg::LINES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  amu_issue_t                             issue_i,
    input  amu_payload_t                           payload_i,
    output amu_cpl_t                               cpl_o,
    output amu_line_evt_t                          line_evt_o,
    // LINE STORE
    output logic                                   ls_rd_en_o,
    output slot_t                                  ls_rd_slot_o,
    output logic              [WORDS_PER_LINE-1:0] ls_rd_bank_en_o,
    input  line_data_t                             ls_rd_data_i,
    output logic                                   ls_wr_en_o,
    output logic              [WORDS_PER_LINE-1:0] ls_wr_bank_en_o,
    output slot_t                                  ls_wr_slot_o,
    output line_lane_mask_t                        ls_wr_lane_en_o,
    output line_data_t                             ls_wr_data_o,
    // FILL BUFFER
    output fill_idx_t                              fill_rd_idx_o,
    output word_idx_t                              fill_rd_word_o,
    input  data_t                                  fill_rd_data_i,
    output fill_idx_t                              fill_line_idx_o,
    input  line_data_t                             fill_line_i,
    output amu_fill_release_t                      fill_release_o,
    // VICTIM READ
    input  amu_victim_req_t                        victim_req_i,
    output logic                                   victim_gnt_o,
    output amu_victim_data_t                       victim_data_o,
    // SYNCHRONIZATION ENGINE
    output amu_sync_op_t                           sync_op_o,
    input  amu_sync_rsp_t                          sync_rsp_i,
    output amu_mon_evt_t                           mon_evt_o
);

  `include "amu_assert.svh"

  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned FLOAT_W = 32;
  localparam int unsigned BFLOAT_W = 16;

  // STAGE TYPES
  typedef struct packed {
    entry_t       entry;
    slot_t        slot;
    word_idx_t    word;
    lane_mask_t   lanes;
    amu_opcode_e  opcode;
    amu_size_e    size;
    amu_status_e  status;
    logic         from_table;
    amu_payload_t payload;
    logic         fill;
    fill_idx_t    fill_idx;
  } e1_t;

  // Source of one lane of the old word, one-hot
  typedef struct packed {
    logic e3;
    logic e4;
    logic e5;
    logic retire;
    logic store;   // RAM, or the fill buffer for a fill op
  } fwd_sel_t;

  typedef struct packed {
    logic swap;
    logic cas;
    logic add;
    logic bit_and;
    logic bit_or;
    logic bit_xor;
    logic minmax;
    logic max;
    logic signed_cmp;
    logic wide;  // 64-bit operand
    logic upper;  // 32-bit operand in lanes 3:2
    logic keep;  // address wait, the result is the old word
  } alu_op_t;

  typedef struct packed {
    entry_t                        entry;
    slot_t                         slot;
    word_idx_t                     word;
    lane_mask_t                    lanes;
    amu_opcode_e                   opcode;
    amu_status_e                   status;
    logic                          ok;
    logic                          from_table;
    amu_payload_t                  payload;
    logic                          fill;
    fill_idx_t                     fill_idx;
    alu_op_t                       alu;
    logic                          fadd;
    fwd_sel_t [LANES_PER_WORD-1:0] fwd;
    logic [WORDS_PER_LINE-1:0]     bank;        // one-hot bank of the RAM read
  } e2_t;

  typedef struct packed {
    entry_t        entry;
    amu_opcode_e   opcode;
    amu_rsp_flit_t rsp;
  } cpl_stage_t;

  // Result of an op on its way to the write, also a forwarding source
  typedef struct packed {
    slot_t      slot;
    word_idx_t  word;
    lane_mask_t lanes;
    logic       fill;
    fill_idx_t  fill_idx;
    logic       modified;
    data_t      result;
  } wr_stage_t;

  // PIPELINE REGISTERS
  logic       e1_valid_q;
  e1_t        e1_q;
  logic       e2_valid_q;
  e2_t        e2_d;
  e2_t        e2_q;
  logic       e3_valid_q;
  logic       e3_ok_q;
  cpl_stage_t e3_cpl_d;
  cpl_stage_t e3_cpl_q;
  wr_stage_t  e3_wr_d;
  wr_stage_t  e3_wr_q;
  logic       e4_valid_q;
  wr_stage_t  e4_q;
  wr_stage_t  e5_d;
  logic       e5_valid_q;
  wr_stage_t  e5_q;
  data_t      retire_data_q;
  logic       victim_valid_q;

  // SYNC HOOK SIGNALS
  logic       e1_barrier;
  logic       sync_answer;  // the op in E2 is answered by the sync engine

  // E1 ISSUE REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= issue_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i.valid) begin
      e1_q.entry      <= issue_i.entry;
      e1_q.slot       <= issue_i.slot;
      e1_q.word       <= issue_i.word;
      e1_q.lanes      <= issue_i.lanes;
      e1_q.opcode     <= issue_i.opcode;
      e1_q.size       <= issue_i.size;
      e1_q.status     <= issue_i.status;
      e1_q.from_table <= issue_i.from_table;
      e1_q.payload    <= issue_i.payload;
      e1_q.fill       <= issue_i.fill;
      e1_q.fill_idx   <= issue_i.fill_idx;
    end
  end

  // E1 LINE STORE READ
  logic                      e1_ok;
  logic                      e1_needs_read;
  logic [WORDS_PER_LINE-1:0] e1_bank;

  // Barrier ops touch no line, so they neither read, forward nor write.
  assign e1_ok = (e1_q.status == ST_OK) && !e1_barrier;
  assign e1_needs_read = e1_valid_q && e1_ok && !e1_q.fill;

  // Victim reads take the cycles in which the op in E1 needs no read
  assign victim_gnt_o = victim_req_i.valid && !e1_needs_read;

  assign ls_rd_en_o = e1_needs_read || victim_gnt_o;
  assign ls_rd_slot_o = e1_needs_read ? e1_q.slot : victim_req_i.slot;
  assign e1_bank = WORDS_PER_LINE'(1) << e1_q.word;
  assign ls_rd_bank_en_o = e1_needs_read ? e1_bank : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q <= 1'b0;
    end else begin
      victim_valid_q <= victim_gnt_o;
    end
  end

  assign victim_data_o.valid = victim_valid_q;
  assign victim_data_o.data  = ls_rd_data_i;

  // E1 FORWARDING SELECT
  // Hits are compared here on registered stage contents and the one-hot lane
  // selects are registered, so the E2 mux adds no compare to the ALU loop.
  // The ops now in E2, E3, E4 and E5 will sit in E3, E4, E5 and the retire
  // register when this op reaches E2.
  lane_mask_t hit_e2;
  lane_mask_t hit_e3;
  lane_mask_t hit_e4;
  lane_mask_t hit_e5;

  assign hit_e2 = (e2_valid_q && e2_q.ok && (e2_q.slot == e1_q.slot) && (e2_q.word == e1_q.word))
      ? e2_q.lanes : '0;
  assign hit_e3 = (e3_ok_q && (e3_wr_q.slot == e1_q.slot) && (e3_wr_q.word == e1_q.word))
      ? e3_wr_q.lanes : '0;
  assign hit_e4 = (e4_valid_q && (e4_q.slot == e1_q.slot) && (e4_q.word == e1_q.word))
      ? e4_q.lanes : '0;
  assign hit_e5 = (e5_valid_q && (e5_q.slot == e1_q.slot) && (e5_q.word == e1_q.word))
      ? e5_q.lanes : '0;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
      logic take;
      take = e1_needs_read && e1_q.lanes[lane];
      e2_d.fwd[lane].e3 = take && hit_e2[lane];
      e2_d.fwd[lane].e4 = take && !hit_e2[lane] && hit_e3[lane];
      e2_d.fwd[lane].e5 = take && !hit_e2[lane] && !hit_e3[lane] && hit_e4[lane];
      e2_d.fwd[lane].retire = take && !hit_e2[lane] && !hit_e3[lane] && !hit_e4[lane]
          && hit_e5[lane];
      e2_d.fwd[lane].store = !(take && (hit_e2[lane] || hit_e3[lane] || hit_e4[lane]
          || hit_e5[lane]));
    end
  end

  // E1 ALU DECODE
  always_comb begin
    e2_d.alu.swap       = (e1_q.opcode == OP_SWAP);
    e2_d.alu.cas        = (e1_q.opcode == OP_CAS);
    e2_d.alu.add        = (e1_q.opcode == OP_ADD);
    e2_d.alu.bit_and    = (e1_q.opcode == OP_AND);
    e2_d.alu.bit_or     = (e1_q.opcode == OP_OR);
    e2_d.alu.bit_xor    = (e1_q.opcode == OP_XOR);
    e2_d.alu.minmax     = (e1_q.opcode inside {OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX});
    e2_d.alu.max        = (e1_q.opcode inside {OP_SMAX, OP_UMAX});
    e2_d.alu.signed_cmp = (e1_q.opcode inside {OP_SMIN, OP_SMAX});
    e2_d.alu.wide       = (e1_q.size == SIZE_8B);
    e2_d.alu.upper      = e1_q.lanes[2];
    e2_d.alu.keep       = (e1_q.opcode == OP_WAIT_ADDR);
    e2_d.fadd           = FP_EN && (e1_q.opcode == OP_FADD);
  end

  always_comb begin
    e2_d.entry      = e1_q.entry;
    e2_d.slot       = e1_q.slot;
    e2_d.word       = e1_q.word;
    e2_d.lanes      = e1_q.lanes;
    e2_d.opcode     = e1_q.opcode;
    e2_d.status     = e1_q.status;
    e2_d.ok         = e1_ok;
    e2_d.from_table = e1_q.from_table;
    e2_d.payload    = e1_q.payload;
    e2_d.fill       = e1_q.fill;
    e2_d.fill_idx   = e1_q.fill_idx;
    e2_d.bank       = e1_needs_read ? e1_bank : '0;
  end

  // E2 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1_valid_q) begin
      e2_q <= e2_d;
    end
  end

  // E2 OLD WORD
  data_t store_word;
  data_t old_word;

  // Bank pick as an AND-OR on registered selects, to keep the RAM path short
  always_comb begin
    store_word = {DATA_W{e2_q.fill}} & fill_rd_data_i;
    for (int bank = 0; bank < WORDS_PER_LINE; bank++) begin
      store_word |= {DATA_W{e2_q.bank[bank]}} & ls_rd_data_i[bank*DATA_W+:DATA_W];
    end
  end

  assign fill_rd_idx_o  = e2_q.fill_idx;
  assign fill_rd_word_o = e2_q.word;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
      old_word[lane*LANE_W+:LANE_W] =
          ({LANE_W{e2_q.fwd[lane].e3}} & e3_wr_q.result[lane*LANE_W+:LANE_W])
          | ({LANE_W{e2_q.fwd[lane].e4}} & e4_q.result[lane*LANE_W+:LANE_W])
          | ({LANE_W{e2_q.fwd[lane].e5}} & e5_q.result[lane*LANE_W+:LANE_W])
          | ({LANE_W{e2_q.fwd[lane].retire}} & retire_data_q[lane*LANE_W+:LANE_W])
          | ({LANE_W{e2_q.fwd[lane].store}} & store_word[lane*LANE_W+:LANE_W]);
    end
  end

  // E2 OPERANDS
  // A 32-bit operand is copied into both halves, so the ALU works on the
  // half the lane mask names without shifting.
  amu_payload_t payload;
  data_t        operand;
  data_t        compare_value;

  assign payload = e2_q.from_table ? payload_i : e2_q.payload;
  assign operand = e2_q.alu.wide ? payload.operand : {2{payload.operand[HALF_W-1:0]}};
  assign compare_value = e2_q.alu.wide ? payload.compare : {2{payload.compare[HALF_W-1:0]}};

  // E2 INTEGER ALU
  // The spare bit between the halves is not part of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [DATA_W:0] sum_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  data_t            sum;
  logic             low_ult;
  logic             high_ult;
  logic             low_lt;
  logic             high_lt;
  logic             high_same;
  logic             wide_lt;
  logic             low_match;
  logic             high_match;
  logic             cas_match;
  logic             low_take_operand;
  logic             high_take_operand;
  logic             cas_fail;
  data_t            take_operand_mask;
  data_t            keep_old_mask;
  data_t            alu_result;

  // The add runs as one 65-bit sum with a spare bit between the halves. The
  // spare bit is 1 for a 64-bit op to pass the carry and 0 for a 32-bit op
  // to stop it, which keeps one carry chain on the forwarding loop.
  assign sum_gap = {old_word[DATA_W-1:HALF_W], e2_q.alu.wide, old_word[HALF_W-1:0]}
      + {operand[DATA_W-1:HALF_W], 1'b0, operand[HALF_W-1:0]};
  assign sum = {sum_gap[DATA_W:HALF_W+1], sum_gap[HALF_W-1:0]};

  // Compare old with operand per half, signed by the sign bits
  assign low_ult = old_word[HALF_W-1:0] < operand[HALF_W-1:0];
  assign high_ult = old_word[DATA_W-1:HALF_W] < operand[DATA_W-1:HALF_W];
  assign low_lt = (e2_q.alu.signed_cmp && (old_word[HALF_W-1] != operand[HALF_W-1]))
      ? old_word[HALF_W-1] : low_ult;
  assign high_lt = (e2_q.alu.signed_cmp && (old_word[DATA_W-1] != operand[DATA_W-1]))
      ? old_word[DATA_W-1] : high_ult;
  assign high_same = old_word[DATA_W-1:HALF_W] == operand[DATA_W-1:HALF_W];
  assign wide_lt = high_lt || (high_same && low_ult);

  // Min takes the operand unless old is below it, max only if old is below it
  assign low_take_operand = e2_q.alu.max == (e2_q.alu.wide ? wide_lt : low_lt);
  assign high_take_operand = e2_q.alu.max == (e2_q.alu.wide ? wide_lt : high_lt);

  assign low_match = old_word[HALF_W-1:0] == compare_value[HALF_W-1:0];
  assign high_match = old_word[DATA_W-1:HALF_W] == compare_value[DATA_W-1:HALF_W];
  assign cas_match = e2_q.alu.wide ? (low_match && high_match)
      : (e2_q.alu.upper ? high_match : low_match);
  assign cas_fail = e2_q.alu.cas && !cas_match;

  assign take_operand_mask = {
    {HALF_W{e2_q.alu.swap || (e2_q.alu.cas && cas_match)
        || (e2_q.alu.minmax && high_take_operand)}},
    {HALF_W{e2_q.alu.swap || (e2_q.alu.cas && cas_match) || (e2_q.alu.minmax && low_take_operand)}}
  };
  assign keep_old_mask = {
    {HALF_W{cas_fail || e2_q.alu.keep || (e2_q.alu.minmax && !high_take_operand)}},
    {HALF_W{cas_fail || e2_q.alu.keep || (e2_q.alu.minmax && !low_take_operand)}}
  };

  assign alu_result = (take_operand_mask & operand)
      | (keep_old_mask & old_word)
      | ({DATA_W{e2_q.alu.add}} & sum)
      | ({DATA_W{e2_q.alu.bit_and}} & (old_word & operand))
      | ({DATA_W{e2_q.alu.bit_or}} & (old_word | operand))
      | ({DATA_W{e2_q.alu.bit_xor}} & (old_word ^ operand));

  // E2 OLD VALUE
  // The old value of the op's own lanes, moved down to bit 0
  function automatic data_t old_value(data_t word, lane_mask_t lanes);
    data_t masked;
    data_t value;
    for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
      masked[lane*LANE_W+:LANE_W] = lanes[lane] ? word[lane*LANE_W+:LANE_W] : '0;
    end
    value = masked;
    for (int lane = LANES_PER_WORD - 1; lane >= 0; lane--) begin
      if (lanes[lane]) begin
        value = masked >> (lane * LANE_W);
      end
    end
    return value;
  endfunction

  data_t old_lanes;

  assign old_lanes = old_value(old_word, e2_q.lanes);

  // E2 COMPLETION
  always_comb begin
    e3_cpl_d.entry   = e2_q.entry;
    e3_cpl_d.opcode  = e2_q.opcode;
    e3_cpl_d.rsp.src = payload.src;
    e3_cpl_d.rsp.txn = payload.txn;
    if (!e2_q.ok) begin
      e3_cpl_d.rsp.status = e2_q.status;
      e3_cpl_d.rsp.data   = '0;
    end else begin
      e3_cpl_d.rsp.status = cas_fail ? ST_CMP_FAIL : ST_OK;
      e3_cpl_d.rsp.data   = old_lanes;
    end
    // Sync answer
    if (sync_answer) begin
      e3_cpl_d.rsp.status = sync_rsp_i.park ? ST_WOKEN : sync_rsp_i.status;
      if (sync_rsp_i.park || (e2_q.opcode != OP_WAIT_ADDR)) begin
        e3_cpl_d.rsp.data = sync_rsp_i.park ? '0 : sync_rsp_i.data;
      end
    end
  end

  // A failed compare-and-swap carries its old value as the result, so later
  // ops may still forward from it.
  always_comb begin
    e3_wr_d.slot     = e2_q.slot;
    e3_wr_d.word     = e2_q.word;
    e3_wr_d.lanes    = e2_q.lanes;
    e3_wr_d.fill     = e2_q.fill;
    e3_wr_d.fill_idx = e2_q.fill_idx;
    e3_wr_d.modified = !cas_fail && !e2_q.alu.keep;
    e3_wr_d.result   = alu_result;
  end

  // E3 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_valid_q <= 1'b0;
      e3_ok_q    <= 1'b0;
    end else begin
      e3_valid_q <= e2_valid_q;
      e3_ok_q    <= e2_valid_q && e2_q.ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e2_valid_q) begin
      e3_cpl_q <= e3_cpl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e2_valid_q && e2_q.ok) begin
      e3_wr_q <= e3_wr_d;
    end
  end

  assign cpl_o.valid  = e3_valid_q;
  assign cpl_o.entry  = e3_cpl_q.entry;
  assign cpl_o.opcode = e3_cpl_q.opcode;
  assign cpl_o.rsp    = e3_cpl_q.rsp;

  // SYNCHRONIZATION HOOKS
  // Barrier ops and address waits meet the sync engine in E2. A wait that
  // parks completes WOKEN with data 0, the response it gets when woken.
  // Parks and writes reach the monitor from E3 in program order.
  if (SYNC_EN) begin : g_sync
    logic         e2_sync;
    logic         e2_park;
    logic         e2_write;
    amu_mon_evt_t mon_evt_d;
    amu_mon_evt_t mon_evt_q;

    assign e1_barrier = e1_q.opcode inside {OP_BARRIER_ARRIVE, OP_WAIT_BARRIER};
    assign e2_sync = e2_valid_q && (e2_q.status == ST_OK)
        && (e2_q.opcode inside {OP_BARRIER_ARRIVE, OP_WAIT_BARRIER, OP_WAIT_ADDR});

    always_comb begin
      sync_op_o             = '0;
      sync_op_o.valid       = e2_sync;
      sync_op_o.entry       = e2_q.entry;
      sync_op_o.opcode      = e2_q.opcode;
      sync_op_o.barrier     = payload.operand[BARRIER_ID_W-1:0];
      sync_op_o.barrier_bad = payload.operand[BARRIER_BAD_BIT];
      sync_op_o.gen         = payload.compare[GEN_W-1:0];
      sync_op_o.slot        = e2_q.slot;
      sync_op_o.word        = e2_q.word;
      sync_op_o.equal       = cas_match;
    end

    assign sync_answer = e2_sync;
    assign e2_park = e2_sync && sync_rsp_i.park;
    assign e2_write = e2_q.ok && e3_wr_d.modified;

    always_comb begin
      mon_evt_d             = '0;
      mon_evt_d.valid       = e2_valid_q && (e2_park || e2_write);
      mon_evt_d.park        = e2_park;
      mon_evt_d.entry       = e2_q.entry;
      mon_evt_d.barrier_key = e2_q.opcode == OP_WAIT_BARRIER;
      mon_evt_d.barrier     = sync_op_o.barrier;
      mon_evt_d.slot        = e2_q.slot;
      mon_evt_d.word        = e2_q.word;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mon_evt_q <= '0;
      end else begin
        mon_evt_q <= mon_evt_d;
      end
    end

    assign mon_evt_o = mon_evt_q;

    `AMU_ASSERT(WriteNotified, e3_ok_q && e3_wr_q.modified |-> mon_evt_o.valid && !mon_evt_o.park)
  end else begin : g_no_sync
    assign e1_barrier  = 1'b0;
    assign sync_answer = 1'b0;
    assign sync_op_o   = '0;
    assign mon_evt_o   = '0;
  end

  // E4 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e4_valid_q <= 1'b0;
    end else begin
      e4_valid_q <= e3_ok_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e3_ok_q) begin
      e4_q <= e3_wr_q;
    end
  end

  // FP ADD, E2 TO E4
  // The sum replaces the result of an FP add on its way into E5. Its E3 and
  // E4 results are never forwarded, because issue holds every op that reads
  // its lanes until the sum is in E5.
  data_t e4_result;

  if (FP_EN) begin : g_fp
    logic               fp_valid;
    logic               fp_sum_valid;
    logic [FLOAT_W-1:0] fp_sum;
    logic               e2_bf16_q;
    logic               e3_bf16_q;
    logic               e4_bf16_q;

    assign fp_valid = e2_valid_q && e2_q.ok && e2_q.fadd;

    // Format beside the pipeline
    always_ff @(posedge clk_i) begin
      if (e1_valid_q) begin
        e2_bf16_q <= (e1_q.size == SIZE_2B);
      end
    end

    always_ff @(posedge clk_i) begin
      if (fp_valid) begin
        e3_bf16_q <= e2_bf16_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (e3_ok_q) begin
        e4_bf16_q <= e3_bf16_q;
      end
    end

    amu_fp_add u_fp_add (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (fp_valid),
        .bf16_i   (e2_bf16_q),
        .old_i    (old_lanes[FLOAT_W-1:0]),
        .operand_i(payload.operand[FLOAT_W-1:0]),
        .valid_o  (fp_sum_valid),
        .sum_o    (fp_sum)
    );

    // Sum copied into every lane, as for a 32-bit integer result
    always_comb begin
      if (!fp_sum_valid) begin
        e4_result = e4_q.result;
      end else if (e4_bf16_q) begin
        e4_result = {(DATA_W / BFLOAT_W) {fp_sum[BFLOAT_W-1:0]}};
      end else begin
        e4_result = {(DATA_W / FLOAT_W) {fp_sum}};
      end
    end

    `AMU_ASSERT(FpSumInE4, fp_sum_valid |-> e4_valid_q)
    `AMU_ASSERT(FpSumBf16Upper, fp_sum_valid && e4_bf16_q |-> fp_sum[FLOAT_W-1:BFLOAT_W] == '0)
    `AMU_COVER(FpAddBf16, fp_sum_valid && e4_bf16_q)
    `AMU_COVER(FpAddFloat32, fp_sum_valid && !e4_bf16_q)
  end else begin : g_no_fp
    assign e4_result = e4_q.result;
  end

  always_comb begin
    e5_d        = e4_q;
    e5_d.result = e4_result;
  end

  // E5 REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e5_valid_q <= 1'b0;
    end else begin
      e5_valid_q <= e4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e4_valid_q) begin
      e5_q <= e5_d;
    end
  end

  // E5 LINE STORE WRITE
  // A fill writes the whole line from the fill buffer with the op's new
  // lanes merged, even when the op itself writes nothing.
  line_lane_mask_t own_line_lanes;
  line_lane_mask_t op_line_lanes;

  assign own_line_lanes = line_lane_mask_t'(e5_q.lanes) << (e5_q.word * LANES_PER_WORD);
  assign op_line_lanes  = e5_q.modified ? own_line_lanes : '0;

  always_comb begin
    for (int lane = 0; lane < LANES_PER_LINE; lane++) begin
      ls_wr_data_o[lane*LANE_W+:LANE_W] = op_line_lanes[lane]
          ? e5_q.result[(lane%LANES_PER_WORD)*LANE_W+:LANE_W]
          : fill_line_i[lane*LANE_W+:LANE_W];
    end
  end

  assign ls_wr_en_o = e5_valid_q && (e5_q.fill || e5_q.modified);
  assign ls_wr_slot_o = e5_q.slot;
  assign ls_wr_lane_en_o = e5_q.fill ? '1 : op_line_lanes;

  // The bank enables are decoded apart from the lane enables, whose nets
  // reach every mask pin of the store and settle late.
  assign ls_wr_bank_en_o = e5_q.fill ? '1 : (WORDS_PER_LINE'(1) << e5_q.word);

  assign fill_line_idx_o = e5_q.fill_idx;
  assign fill_release_o.valid = e5_valid_q && e5_q.fill;
  assign fill_release_o.idx = e5_q.fill_idx;

  assign line_evt_o.valid = e5_valid_q;
  assign line_evt_o.slot = e5_q.slot;
  assign line_evt_o.fill = e5_q.fill;
  assign line_evt_o.modified = e5_q.modified;

  // RETIRE REGISTER
  // Holds the write of the last cycle for the op now in E2, whose read did
  // not see it. Its lane selects were set while the write was in E5.
  always_ff @(posedge clk_i) begin
    if (e5_valid_q) begin
      retire_data_q <= e5_q.result;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic issue_ok;
  logic issue_int_op;
  logic issue_lanes_legal;
  logic issue_fadd;
  logic issue_fadd_lanes_legal;
  logic e3_fadd;
  logic fadd_lanes_read;
  logic fwd_one_hot;
  logic victim_slot_busy;
  logic e1_fill_conflict;
  logic issue_sync_op;
  logic issue_barrier_op;

  assign issue_ok = issue_i.valid && (issue_i.status == ST_OK);
  assign issue_int_op = issue_i.opcode inside {OP_SWAP, OP_CAS, OP_ADD, OP_AND, OP_OR, OP_XOR,
      OP_SMIN, OP_SMAX, OP_UMIN, OP_UMAX};

  assign issue_sync_op = issue_i.opcode inside {OP_BARRIER_ARRIVE, OP_WAIT_BARRIER, OP_WAIT_ADDR};
  assign issue_barrier_op = issue_i.opcode inside {OP_BARRIER_ARRIVE, OP_WAIT_BARRIER};

  assign issue_lanes_legal = (issue_i.size == SIZE_8B) ? (issue_i.lanes == 4'b1111)
      : ((issue_i.size == SIZE_4B) && (issue_i.lanes inside {4'b0011, 4'b1100}));

  // BF16 takes one lane, FP32 one half
  assign issue_fadd = issue_i.opcode == OP_FADD;
  assign issue_fadd_lanes_legal = (issue_i.size == SIZE_2B)
      ? (issue_i.lanes inside {4'b0001, 4'b0010, 4'b0100, 4'b1000})
      : ((issue_i.size == SIZE_4B) && (issue_i.lanes inside {4'b0011, 4'b1100}));

  // An op now in E1 reads a lane whose FP add has no sum yet
  assign e3_fadd = e3_ok_q && (e3_cpl_q.opcode == OP_FADD);
  assign fadd_lanes_read = e1_valid_q && e1_ok
      && (|(((e2_q.fadd ? hit_e2 : '0) | (e3_fadd ? hit_e3 : '0)) & e1_q.lanes));

  always_comb begin
    fwd_one_hot = 1'b1;
    for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
      fwd_one_hot &= $onehot(e2_q.fwd[lane]);
    end
  end

  assign victim_slot_busy = (e1_valid_q && e1_ok && (e1_q.slot == victim_req_i.slot))
      || (e2_valid_q && e2_q.ok && (e2_q.slot == victim_req_i.slot))
      || (e3_ok_q && (e3_wr_q.slot == victim_req_i.slot))
      || (e4_valid_q && (e4_q.slot == victim_req_i.slot))
      || (e5_valid_q && (e5_q.slot == victim_req_i.slot));

  // A fill op shares its line with no op in flight, in either order
  assign e1_fill_conflict = e1_valid_q && e1_ok && (
      (e2_valid_q && e2_q.ok && (e2_q.slot == e1_q.slot) && (e1_q.fill || e2_q.fill))
      || (e3_ok_q && (e3_wr_q.slot == e1_q.slot) && (e1_q.fill || e3_wr_q.fill))
      || (e4_valid_q && (e4_q.slot == e1_q.slot) && (e1_q.fill || e4_q.fill))
      || (e5_valid_q && (e5_q.slot == e1_q.slot) && (e1_q.fill || e5_q.fill)));
`endif

  `AMU_ASSERT_KNOWN(IssueValidKnown, issue_i.valid)
  `AMU_ASSERT(IssuePlaceKnown, issue_i.valid |-> !$isunknown({issue_i.slot, issue_i.word,
                                                              issue_i.lanes}))
  `AMU_ASSERT(IssueOpKnown, issue_i.valid |-> !$isunknown({issue_i.entry, issue_i.opcode,
                                                           issue_i.size}))
  `AMU_ASSERT(IssueModeKnown, issue_i.valid |-> !$isunknown({issue_i.status, issue_i.from_table,
                                                             issue_i.fill}))
  `AMU_ASSERT(IssueFillIdxKnown, issue_i.valid && issue_i.fill |-> !$isunknown(issue_i.fill_idx))
  `AMU_ASSERT(IssueOpcodeBuilt,
              issue_ok |-> issue_int_op || (FP_EN && issue_fadd) || (SYNC_EN && issue_sync_op))
  `AMU_ASSERT(IssueIntLanes, issue_ok && issue_int_op |-> issue_lanes_legal)
  `AMU_ASSERT(IssueFaddLanes, issue_ok && issue_fadd |-> issue_fadd_lanes_legal)
  `AMU_ASSERT(FaddSumNotRead, !fadd_lanes_read)
  `AMU_ASSERT(IssueErrorNoFill, issue_i.valid && (issue_i.status != ST_OK) |-> !issue_i.fill)
  `AMU_ASSERT(IssueSlotInRange, issue_ok |-> ({1'b0, issue_i.slot} < (SLOT_W + 1)'(LINES)))
  `AMU_ASSERT(FillNotForwarded, !e1_fill_conflict)
  `AMU_ASSERT(FwdOneHot, e2_valid_q |-> fwd_one_hot)
  `AMU_ASSERT_KNOWN(VictimReqKnown, victim_req_i.valid)
  `AMU_ASSERT(VictimGntFree, victim_gnt_o |-> victim_req_i.valid && !e1_needs_read)
  `AMU_ASSERT(VictimSlotIdle, victim_gnt_o |-> !victim_slot_busy)
  `AMU_ASSERT(VictimSlotInRange,
              victim_gnt_o |-> ({1'b0, victim_req_i.slot} < (SLOT_W + 1)'(LINES)))
  `AMU_ASSERT_KNOWN(CplValidKnown, cpl_o.valid)
  `AMU_ASSERT_KNOWN(WrEnKnown, ls_wr_en_o)
  `AMU_ASSERT(WrOwnLanes, ls_wr_en_o && !e5_q.fill |-> ls_wr_lane_en_o == own_line_lanes)
  `AMU_ASSERT(WrFillWhole, ls_wr_en_o && e5_q.fill |-> (&ls_wr_lane_en_o))
  `AMU_ASSERT(WrWithLineEvt, ls_wr_en_o |-> line_evt_o.valid)
  `AMU_ASSERT(FillReleaseWithEvt, fill_release_o.valid |-> line_evt_o.valid && line_evt_o.fill)
  `AMU_ASSERT(CmpFailOnlyCas,
              cpl_o.valid && (cpl_o.rsp.status == ST_CMP_FAIL) |-> cpl_o.opcode == OP_CAS)

  // Sync ops
  `AMU_ASSERT(
      BarrierOpNoLine,
      issue_ok && issue_barrier_op |-> issue_i.slot == '0 && issue_i.lanes == '0 && !issue_i.fill)
  `AMU_ASSERT(WaitAddrLanes, issue_ok && issue_i.opcode == OP_WAIT_ADDR |-> issue_lanes_legal)
  `AMU_ASSERT(BarrierNoRead, e1_valid_q && e1_barrier |-> !e1_needs_read)
  `AMU_ASSERT(WaitNeverWrites, e3_ok_q && e3_cpl_q.opcode == OP_WAIT_ADDR |-> !e3_wr_q.modified)
  `AMU_ASSERT(
      WokenOnlyParked,
      cpl_o.valid && cpl_o.rsp.status == ST_WOKEN |-> mon_evt_o.valid && mon_evt_o.park && mon_evt_o.entry == cpl_o.entry)
  `AMU_ASSERT(
      ParkOnlyWaits,
      mon_evt_o.valid && mon_evt_o.park |-> cpl_o.valid && cpl_o.opcode inside {OP_WAIT_ADDR, OP_WAIT_BARRIER})
  `AMU_ASSERT(WriteEvtIsWrite, mon_evt_o.valid && !mon_evt_o.park |-> e3_ok_q && e3_wr_q.modified)

  // COVERAGE
  `AMU_COVER(FwdFromE3, e2_valid_q && e2_q.fwd[0].e3)
  `AMU_COVER(FwdFromE4, e2_valid_q && e2_q.fwd[0].e4)
  `AMU_COVER(FwdFromE5, e2_valid_q && e2_q.fwd[0].e5)
  `AMU_COVER(FwdFromRetire, e2_valid_q && e2_q.fwd[0].retire)
  `AMU_COVER(FwdMixedSources, e2_valid_q && e2_q.fwd[0].e3 && e2_q.fwd[3].retire)
  `AMU_COVER(FillCasFail, e5_valid_q && e5_q.fill && !e5_q.modified)
  `AMU_COVER(VictimRead, victim_gnt_o)
  `AMU_COVER(FaddBesideFadd, e1_valid_q && e1_ok && e2_q.fadd && (hit_e2 != '0))

endmodule
