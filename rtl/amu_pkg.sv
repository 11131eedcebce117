// Types, parameters and flit formats shared by every unit of the atomic unit.
package amu_pkg;

  // FIELD WIDTHS
  localparam int unsigned SRC_W = 8;
  localparam int unsigned TXN_W = 8;
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = 8 * LINE_BYTES;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned WORDS_PER_LINE = 8;
  localparam int unsigned WORD_IDX_W = 3;
  localparam int unsigned LANE_W = 16;
  localparam int unsigned LANES_PER_WORD = DATA_W / LANE_W;
  localparam int unsigned LANES_PER_LINE = WORDS_PER_LINE * LANES_PER_WORD;

  // DEFAULT SIZES
  // Index types below are sized for these defaults. A build may use fewer
  // lines, entries, slots or fill buffers through the top-level parameters,
  // never more.
  localparam int unsigned LINES = 256;
  localparam int unsigned ENTRIES = 128;
  localparam int unsigned FETCH_SLOTS = 32;
  localparam int unsigned WB_IDS = 40;
  localparam int unsigned FILL_BUFS = 8;
  localparam int unsigned BARRIERS = 64;
  localparam int unsigned MONITOR_KEYS = 32;
  localparam int unsigned PARK_QUOTA = 96;
  localparam int unsigned EVICT_LOW_WATER = 40;
  localparam int unsigned IDLE_CYCLES = 32;
  localparam int unsigned RETRY_BACKOFF_RESET = 16;
  localparam int unsigned HIT_YIELDS = 7;  // cycles in a row a claim on E1 gives way to hits

  // CREDITS
  // Credits we hand out on our inbound channels after link-up rises. The GNT
  // channel gets one credit per fill buffer of the build.
  localparam int unsigned REQ_CREDITS = 8;
  localparam int unsigned HRSP_CREDITS = 4;
  localparam int unsigned SNP_CREDITS = 4;
  // Counters for credits held on our outbound channels saturate at 127.
  localparam int unsigned CREDIT_W = 7;

  // INDEX WIDTHS
  localparam int unsigned SLOT_W = $clog2(LINES);
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned FETCH_ID_W = $clog2(FETCH_SLOTS);
  localparam int unsigned WB_ID_W = $clog2(WB_IDS);
  localparam int unsigned HOME_ID_W = 6;
  localparam int unsigned FILL_IDX_W = $clog2(FILL_BUFS);
  localparam int unsigned BARRIER_ID_W = $clog2(BARRIERS);
  localparam int unsigned GEN_W = 16;
  localparam int unsigned KEY_W = $clog2(MONITOR_KEYS);
  localparam int unsigned BACKOFF_W = 12;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [SRC_W-1:0] src_t;
  typedef logic [TXN_W-1:0] txn_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [LANES_PER_WORD-1:0] lane_mask_t;
  typedef logic [LANES_PER_LINE-1:0] line_lane_mask_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [FETCH_ID_W-1:0] fetch_id_t;
  typedef logic [WB_ID_W-1:0] wb_id_t;
  typedef logic [HOME_ID_W-1:0] home_id_t;
  typedef logic [FILL_IDX_W-1:0] fill_idx_t;
  typedef logic [BARRIER_ID_W-1:0] barrier_id_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [BACKOFF_W-1:0] backoff_t;

  // OPCODES
  // 4'hE is unassigned and answered with ST_ERR_OPCODE.
  typedef enum logic [3:0] {
    OP_SWAP           = 4'h0,
    OP_CAS            = 4'h1,
    OP_ADD            = 4'h2,
    OP_AND            = 4'h3,
    OP_OR             = 4'h4,
    OP_XOR            = 4'h5,
    OP_SMIN           = 4'h6,
    OP_SMAX           = 4'h7,
    OP_UMIN           = 4'h8,
    OP_UMAX           = 4'h9,
    OP_FADD           = 4'hA,
    OP_BARRIER_ARRIVE = 4'hB,
    OP_WAIT_ADDR      = 4'hC,
    OP_WAIT_BARRIER   = 4'hD,
    OP_CREDIT_RETURN  = 4'hF
  } amu_opcode_e;

  // Operand size as log2 of its bytes
  typedef enum logic [1:0] {
    SIZE_1B = 2'd0,
    SIZE_2B = 2'd1,
    SIZE_4B = 2'd2,
    SIZE_8B = 2'd3
  } amu_size_e;

  // RESPONSE STATUS
  // Bit 3 set marks an error, which leaves every line and barrier unchanged.
  typedef enum logic [3:0] {
    ST_OK              = 4'h0,
    ST_CMP_FAIL        = 4'h1,
    ST_WOKEN           = 4'h2,
    ST_NOT_PARKED      = 4'h3,
    ST_ERR_OPCODE      = 4'h8,
    ST_ERR_SIZE        = 4'h9,
    ST_ERR_ALIGN       = 4'hA,
    ST_ERR_UNSUPPORTED = 4'hB,
    ST_ERR_BARRIER     = 4'hC,
    ST_ERR_FETCH       = 4'hD
  } amu_status_e;

  // FABRIC FLITS
  typedef struct packed {
    src_t        src;
    txn_t        txn;
    amu_opcode_e opcode;
    amu_size_e   size;
    addr_t       addr;
    data_t       data;
    data_t       compare;
  } amu_req_flit_t;

  typedef struct packed {
    src_t        src;
    txn_t        txn;
    amu_status_e status;
    data_t       data;
  } amu_rsp_flit_t;

  // HOME FLITS
  // REQ carries ReadUnique only.
  typedef struct packed {
    fetch_id_t  id;
    line_addr_t line_addr;
  } amu_home_req_flit_t;

  typedef enum logic {
    WB_WRITEBACK = 1'b0,
    WB_EVICT     = 1'b1
  } amu_wb_kind_e;

  typedef struct packed {
    amu_wb_kind_e kind;
    wb_id_t       id;
    line_addr_t   line_addr;
    line_data_t   data;
  } amu_home_wb_flit_t;

  typedef enum logic [1:0] {
    SRSP_GRANT_ACK     = 2'd0,
    SRSP_SNP_RESP      = 2'd1,
    SRSP_SNP_RESP_DATA = 2'd2
  } amu_srsp_kind_e;

  typedef struct packed {
    amu_srsp_kind_e kind;
    fetch_id_t      id;
    line_addr_t     line_addr;
    line_data_t     data;
  } amu_home_srsp_flit_t;

  typedef struct packed {
    fetch_id_t  id;
    logic       error;
    line_data_t data;
  } amu_home_gnt_flit_t;

  typedef enum logic {
    HRSP_RETRY  = 1'b0,
    HRSP_WB_ACK = 1'b1
  } amu_home_rsp_kind_e;

  // The id is a fetch id for Retry and a writeback id for WbAck.
  typedef struct packed {
    amu_home_rsp_kind_e kind;
    home_id_t           id;
  } amu_home_rsp_flit_t;

  typedef struct packed {line_addr_t line_addr;} amu_home_snp_flit_t;

  // LINE STATES
  typedef enum logic [2:0] {
    LINE_INVALID      = 3'd0,
    LINE_FETCHING     = 3'd1,
    LINE_FILLING      = 3'd2,
    LINE_UNIQUE_CLEAN = 3'd3,
    LINE_UNIQUE_DIRTY = 3'd4,
    LINE_EVICTING     = 3'd5
  } amu_line_state_e;

  // DECODED REQUEST, ingress to I1
  typedef struct packed {
    amu_req_flit_t flit;
    amu_status_e   status;     // ST_OK or the decode error
    logic          line_op;    // integer atomics, FP add, address wait
    logic          sync_op;    // barrier arrive and barrier wait
    line_addr_t    line_addr;
    word_idx_t     word;
    lane_mask_t    lanes;
  } amu_dec_req_t;

  // ISSUE, I2 or table issue into E1
  // Source, transaction id and operands travel in the issue on the fast
  // path and arrive from the payload RAM in E2 for table-issued ops.
  typedef struct packed {
    src_t  src;
    txn_t  txn;
    data_t operand;
    data_t compare;
  } amu_payload_t;

  typedef struct packed {
    logic         valid;
    entry_t       entry;
    slot_t        slot;
    word_idx_t    word;
    lane_mask_t   lanes;
    amu_opcode_e  opcode;
    amu_size_e    size;
    amu_status_e  status;      // anything but ST_OK is answered as is, without line access
    logic         from_table;
    amu_payload_t payload;     // fast path only
    logic         fill;        // head op of a fill, line data from the fill buffer
    fill_idx_t    fill_idx;
  } amu_issue_t;

  // COMPLETION, E3 to the response sender
  typedef struct packed {
    logic          valid;
    entry_t        entry;
    amu_opcode_e   opcode;
    amu_rsp_flit_t rsp;
  } amu_cpl_t;

  // LINE EVENT, E5 to the line directory
  typedef struct packed {
    logic  valid;
    slot_t slot;
    logic  fill;      // fill written, line now held with its data in the store
    logic  modified;  // lanes of the line were written with new data
  } amu_line_evt_t;

  // COHERENT REQUESTER EVENTS
  typedef struct packed {
    logic       valid;
    slot_t      slot;
    line_addr_t line_addr;
  } amu_fetch_req_t;

  typedef struct packed {
    logic       valid;
    slot_t      slot;
    line_addr_t line_addr;
    logic       error;
    fill_idx_t  fill_idx;
  } amu_grant_evt_t;

  typedef struct packed {
    logic       valid;
    slot_t      slot;
    line_addr_t line_addr;
    logic       dirty;
  } amu_evict_req_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
  } amu_wb_ack_evt_t;

  // A line slot named by an event, such as a line given up to a snoop
  typedef struct packed {
    logic  valid;
    slot_t slot;
  } amu_slot_evt_t;

  // A line whose Grant had an error, so requests still queued for it fail
  typedef struct packed {
    logic       valid;
    line_addr_t line_addr;
  } amu_fail_line_t;

  typedef struct packed {
    logic      valid;
    fill_idx_t idx;
  } amu_fill_release_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
  } amu_victim_req_t;

  typedef struct packed {
    logic       valid;
    line_data_t data;
  } amu_victim_data_t;

  // SNOOPS
  // Snoops in the unit, captured or tracked, number at most SNP_CREDITS.
  typedef logic [$clog2(SNP_CREDITS + 1)-1:0] snp_count_t;

  // Captured snoop, looked up in the CAM ahead of the request in I1
  typedef struct packed {
    logic       valid;
    line_addr_t line_addr;
  } amu_snp_lookup_t;

  // Snoop answer: SnpResp sent now, or SnpRespData whose credit is taken now
  // and whose line read follows
  typedef struct packed {
    logic       valid;
    logic       data;
    line_addr_t line_addr;
  } amu_snp_answer_t;

  typedef struct packed {
    logic       valid;
    slot_t      slot;
    line_addr_t line_addr;
  } amu_snp_read_t;

  // Lines whose SnpResp is still to go, one per tracker
  typedef amu_snp_lookup_t [SNP_CREDITS-1:0] amu_snp_pending_t;

  // SYNCHRONIZATION ENGINE
  // Barrier ops reach the pipeline with the barrier number in the operand,
  // and this bit set for an address of 64 or more.
  localparam int unsigned BARRIER_BAD_BIT = BARRIER_ID_W;

  // Sync op in E2: barrier arrive and wait, and the compare of an address wait
  typedef struct packed {
    logic        valid;
    entry_t      entry;
    amu_opcode_e opcode;       // OP_BARRIER_ARRIVE, OP_WAIT_BARRIER or OP_WAIT_ADDR
    barrier_id_t barrier;
    logic        barrier_bad;  // barrier number of 64 or more
    gen_t        gen;          // generation of a barrier wait
    slot_t       slot;         // word of an address wait
    word_idx_t   word;
    logic        equal;        // an address wait found its expected value
  } amu_sync_op_t;

  // Answer of the engine in the same cycle
  typedef struct packed {
    amu_status_e status;  // ST_OK, ST_NOT_PARKED or ST_ERR_BARRIER
    data_t       data;
    logic        park;    // the op parks and is answered when woken
  } amu_sync_rsp_t;

  // Monitor event in E3, in program order: a wait parks, or a line word is written
  typedef struct packed {
    logic        valid;
    logic        park;
    entry_t      entry;
    logic        barrier_key;
    barrier_id_t barrier;
    slot_t       slot;
    word_idx_t   word;
  } amu_mon_evt_t;

  // Barrier setup from the registers, one APB write access
  typedef enum logic {
    BAR_SETUP_CONFIG = 1'b0,
    BAR_SETUP_GEN    = 1'b1
  } amu_bar_setup_e;

  typedef struct packed {
    logic                  valid;
    amu_bar_setup_e        kind;
    barrier_id_t           barrier;
    logic [APB_DATA_W-1:0] data;
  } amu_bar_setup_t;

  // A barrier whose waiters are woken
  typedef struct packed {
    logic        valid;
    barrier_id_t barrier;
  } amu_bar_wake_t;

  // Waiter list link written at a park: the parked entry points at the
  // key's previous head
  typedef struct packed {
    logic   valid;
    entry_t entry;
    entry_t next;
  } amu_link_evt_t;

  // A woken waiter whose response is queued now
  typedef struct packed {
    logic   valid;
    entry_t entry;
  } amu_wake_evt_t;

  // ERROR EVENT, to the error status registers
  typedef struct packed {
    logic        valid;
    amu_status_e status;
    src_t        src;
    txn_t        txn;
    amu_opcode_e opcode;
  } amu_err_evt_t;

  // SLOT ENCODER
  // One-hot line vector to slot index, as an OR tree per index bit. Builds
  // with fewer lines pass their vector zero-extended.
  function automatic slot_t onehot_to_slot(input logic [LINES-1:0] onehot);
    slot_t             idx;
    logic  [LINES-1:0] sel;
    for (int b = 0; b < SLOT_W; b++) begin
      for (int s = 0; s < LINES; s++) begin
        sel[s] = onehot[s] && ((s >> b) & 1) == 1;
      end
      idx[b] = |sel;
    end
    return idx;
  endfunction

  // REGISTER MAP
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_FEATURE = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_RETRY_BACKOFF = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_IRQ_EN = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CAPTURE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_BAR_SELECT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_BAR_CONFIG = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_BAR_GEN = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_BAR_STATUS = 12'h04C;

  localparam logic [APB_DATA_W-1:0] AMU_ID_VALUE = 32'h414D_5501;

  // Sticky bits of REG_ERR_STATUS
  localparam int unsigned ERR_BIT_OPCODE = 0;
  localparam int unsigned ERR_BIT_SIZE = 1;
  localparam int unsigned ERR_BIT_ALIGN = 2;
  localparam int unsigned ERR_BIT_UNSUPPORTED = 3;
  localparam int unsigned ERR_BIT_BARRIER = 4;
  localparam int unsigned ERR_BIT_FETCH = 5;
  localparam int unsigned ERR_BIT_PROTOCOL = 6;
  localparam int unsigned ERR_BITS = 7;

  // POWER
  // Units behind a clock gate of their own, each with one enable bit. A new
  // unit takes one line before UNITS.
  typedef enum int unsigned {
    UNIT_INGRESS,
    UNIT_LINE_DIR,
    UNIT_REQ_TABLE,
    UNIT_EXEC,
    UNIT_LINE_STORE,
    UNIT_COH_REQ,
    UNIT_REGS,
    UNIT_SYNC,
    UNITS
  } amu_unit_e;

  typedef logic [int'(UNITS)-1:0] amu_unit_vec_t;

  // Entries of the ingress FIFO, and GNT credits committed to fill buffers
  typedef logic [$clog2(REQ_CREDITS + 1)-1:0] req_count_t;
  typedef logic [$clog2(FILL_BUFS + 1)-1:0] gnt_count_t;

endpackage
