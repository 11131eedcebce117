// Types, parameters and flit formats shared by every unit of the home node.
package amu_hn_pkg;

  // WIDTHS
  localparam int unsigned NODE_W = 8;
  localparam int unsigned NODES = 1 << NODE_W;
  localparam int unsigned ID_W = 8;
  localparam int unsigned LINE_ADDR_W = 42;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = 8 * LINE_BYTES;
  localparam int unsigned TRK_W = 7;
  localparam int unsigned SLOT_W = 6;

  // DEFAULT SIZES
  // Top-level parameters may reduce every size below its default.
  localparam int unsigned SF_SETS = 2048;
  localparam int unsigned SF_WAYS = 8;
  localparam int unsigned SF_BANKS = 8;
  localparam int unsigned REQ_TRACKERS = 64;
  localparam int unsigned WB_TRACKERS = 16;
  localparam int unsigned BI_TRACKERS = 8;
  localparam int unsigned WRITE_SLOTS = 64;
  localparam int unsigned RESERVE_SLOTS = 16;
  localparam int unsigned MAX_TRACKERS = 1 << TRK_W;
  localparam int unsigned MAX_SETS = 4096;

  // FRONT FIFOS AND CREDITS
  // Inbound credits after link-up, one per front FIFO entry.
  localparam int unsigned REQ_CREDITS = 8;
  localparam int unsigned WB_CREDITS = 4;
  localparam int unsigned SRSP_CREDITS = 4;
  localparam int unsigned MRSP_CREDITS = 4;
  localparam int unsigned MAX_PEER_CREDITS = 127;
  localparam int unsigned CREDIT_W = 7;

  // SNOOP FILTER HOLDERS
  localparam int unsigned PRECISE_PTRS = 4;
  localparam int unsigned GROUP_NODES = 8;
  localparam int unsigned GROUPS = NODES / GROUP_NODES;
  localparam int unsigned HOLDERS_W = PRECISE_PTRS * (1 + NODE_W);

  localparam int unsigned RESERVE_TIMEOUT_W = 16;
  localparam int unsigned RESERVE_TIMEOUT_RESET = 1024;
  localparam int unsigned COUNTER_W = 32;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [ID_W-1:0] id_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] byte_mask_t;
  typedef logic [TRK_W-1:0] trk_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [NODES-1:0] node_vec_t;
  typedef logic [GROUPS-1:0] group_vec_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  // MESH OPCODES AND KINDS
  typedef enum logic [1:0] {
    REQ_READ_SHARED = 2'd0,
    REQ_READ_UNIQUE = 2'd1,
    REQ_READ_ONCE   = 2'd2
  } hn_req_opcode_e;

  typedef enum logic [1:0] {
    WB_WRITE_BACK   = 2'd0,
    WB_EVICT        = 2'd1,
    WB_WRITE_UNIQUE = 2'd2
  } hn_wb_kind_e;

  typedef enum logic [1:0] {
    SRSP_GRANT_ACK     = 2'd0,
    SRSP_SNP_RESP      = 2'd1,
    SRSP_SNP_RESP_DATA = 2'd2
  } hn_srsp_kind_e;

  // State the snooped node keeps after its answer
  typedef enum logic {
    SNP_LEFT_INVALID = 1'b0,
    SNP_LEFT_SHARED  = 1'b1
  } hn_snp_state_e;

  typedef enum logic {
    SNP_UNIQUE = 1'b0,
    SNP_SHARED = 1'b1
  } hn_snp_kind_e;

  typedef enum logic [1:0] {
    GNT_INVALID = 2'd0,
    GNT_SHARED  = 2'd1,
    GNT_UNIQUE  = 2'd2
  } hn_gnt_state_e;

  typedef enum logic [1:0] {
    RSP_RETRY  = 2'd0,
    RSP_WB_ACK = 2'd1,
    RSP_COMP   = 2'd2
  } hn_rsp_kind_e;

  typedef enum logic {
    MRSP_READ_DATA = 1'b0,
    MRSP_WRITE_ACK = 1'b1
  } hn_mrsp_kind_e;

  // MESH FLITS
  // The node field names the requester inbound and the target outbound.
  // Opcode and kind fields are plain bits on the inbound channels, because an
  // unknown encoding is legal there and answered with an error.
  typedef struct packed {
    node_t      node;
    logic [1:0] opcode;  // hn_req_opcode_e
    id_t        id;
    line_addr_t line_addr;
  } hn_req_flit_t;

  typedef struct packed {
    node_t      node;
    logic [1:0] kind;  // hn_wb_kind_e
    id_t        id;
    line_addr_t line_addr;
    byte_mask_t mask;  // WriteUnique only
    line_data_t data;
  } hn_wb_flit_t;

  typedef struct packed {
    node_t         node;
    logic [1:0]    kind;  // hn_srsp_kind_e
    hn_snp_state_e state;
    id_t           id;
    line_addr_t    line_addr;
    line_data_t    data;
  } hn_srsp_flit_t;

  typedef struct packed {
    node_t        node;
    hn_snp_kind_e kind;
    line_addr_t   line_addr;
  } hn_snp_flit_t;

  typedef struct packed {
    node_t         node;
    id_t           id;
    hn_gnt_state_e state;
    logic          error;
    line_data_t    data;
  } hn_gnt_flit_t;

  typedef struct packed {
    node_t        node;
    hn_rsp_kind_e kind;
    id_t          id;
  } hn_rsp_flit_t;

  // MEMORY FLITS
  typedef struct packed {
    trk_t       tag;
    line_addr_t line_addr;
  } hn_mrd_flit_t;

  typedef struct packed {
    slot_t      tag;
    line_addr_t line_addr;
    byte_mask_t mask;
    line_data_t data;
  } hn_mwr_flit_t;

  typedef struct packed {
    hn_mrsp_kind_e kind;
    trk_t          tag;   // tracker for read data, write slot (zero-extended) for a write ack
    logic          error;
    line_data_t    data;
  } hn_mrsp_flit_t;

  // TRANSACTION OPCODES
  // One code per accepted transaction: REQ opcodes, WB kinds offset by 4,
  // and the home node's own operations. Also the opcode of the error capture.
  typedef enum logic [3:0] {
    OP_READ_SHARED  = 4'h0,
    OP_READ_UNIQUE  = 4'h1,
    OP_READ_ONCE    = 4'h2,
    OP_REQ_UNKNOWN  = 4'h3,
    OP_WRITE_BACK   = 4'h4,
    OP_EVICT        = 4'h5,
    OP_WRITE_UNIQUE = 4'h6,
    OP_WB_UNKNOWN   = 4'h7,
    OP_BACK_INVAL   = 4'h8,
    OP_RESTORE      = 4'h9,  // removes the requester after a failed memory read
    OP_SRSP         = 4'hA   // a snoop answer or GrantAck, in the error capture only
  } hn_op_e;

  // SNOOP FILTER ENTRY
  typedef enum logic [1:0] {
    SF_INVALID = 2'd0,
    SF_SHARED  = 2'd1,
    SF_UNIQUE  = 2'd2
  } hn_sf_state_e;

  typedef struct packed {
    logic  valid;
    node_t node;
  } hn_ptr_t;

  // Precise: up to four node pointers. Coarse: one bit per group of eight
  // node ids in the low GROUPS bits, the rest zero.
  typedef struct packed {
    logic                         coarse;
    logic [HOLDERS_W-1:0]         bits;
  } hn_holders_t;

  // The tag is the whole line address, so reduced builds keep one entry type.
  typedef struct packed {
    hn_sf_state_e state;
    logic         used;  // not-recently-used replacement bit
    line_addr_t   tag;
    hn_holders_t  holders;
  } hn_sf_entry_t;

  localparam int unsigned SF_ENTRY_W = $bits(hn_sf_entry_t);

  // H2 ALLOCATION, ingress to the tracker
  // A request with an error still takes a tracker, which answers it and ends
  // without a lookup.
  typedef struct packed {
    logic       valid;
    trk_t       trk;
    hn_op_e     op;
    node_t      node;
    id_t        id;
    line_addr_t line_addr;
    logic       decode_error;  // unknown opcode or kind
    logic       node_error;    // caching request from a node outside NODE_MASK
  } hn_alloc_t;

  // TRACKER RECORD, as the flows read it
  typedef struct packed {
    hn_op_e     op;
    node_t      node;
    id_t        id;
    line_addr_t line_addr;
  } hn_rec_t;

  // CAM QUERY, from a unit to the tracker's line-address CAM
  typedef struct packed {
    logic hit;
    trk_t trk;   // the line's active tracker (answers) or its chain tail (H1)
  } hn_cam_result_t;

  // LOOKUP, tracker to the snoop filter S1
  typedef struct packed {
    logic       valid;
    trk_t       trk;
    hn_op_e     op;
    node_t      node;
    line_addr_t line_addr;
  } hn_lookup_t;

  // LOOKUP RESULT, snoop filter S4 to the tracker
  // The filter has already queued its update. The tracker carries out the
  // rest of the flow from these fields.
  typedef struct packed {
    logic          valid;
    trk_t          trk;
    logic          wait_way;         // no way it may take or no BI tracker: queue and look up again
    logic          hit;              // line found in the filter
    hn_sf_state_e  found_state;
    hn_holders_t   targets;          // nodes to snoop, the requester left out
    logic          exclude_valid;
    node_t         exclude;          // requester, never snooped
    logic          snoop;            // at least one target
    hn_snp_kind_e  snoop_kind;
    logic          mem_read;         // read memory at once
    logic          owner_data;       // data may come from the owner, else read memory after its answer
    hn_gnt_state_e grant_state;
    logic          write_mem;        // WriteBack of the owner: write its data
    logic          stale;            // WriteBack from a node that is not the owner
    logic          victim;           // way taken from a line, which moves to a BI tracker
    trk_t          bi_trk;
    line_addr_t    victim_line;
    hn_sf_state_e  victim_state;
    hn_holders_t   victim_holders;
  } hn_sf_result_t;

  // SNOOP FAN-OUT, tracker to the snoop unit
  typedef struct packed {
    logic         valid;
    trk_t         trk;
    hn_op_e       op;
    hn_snp_kind_e kind;
    line_addr_t   line_addr;
    hn_holders_t  targets;
    logic         exclude_valid;
    node_t        exclude;
    hn_sf_state_e found_state;  // data from a node found Shared is ignored
  } hn_fanout_t;

  // Every answer of one tracker's fan-out is in
  typedef struct packed {
    logic valid;
    trk_t trk;
    logic got_data;  // a SnpRespData was written to the line buffer
  } hn_snp_done_t;

  typedef struct packed {
    logic valid;
    trk_t trk;
  } hn_trk_evt_t;

  // A GrantAck and the CAM's answer for its line
  typedef struct packed {
    logic       valid;
    logic       hit;
    trk_t       trk;
    node_t      node;
    id_t        id;
    line_addr_t line_addr;
  } hn_gack_t;

  // LINE BUFFER ACCESS
  // WB data from ingress at H2. Its byte mask is kept as the tracker's
  // WriteUnique mask.
  typedef struct packed {
    logic       valid;
    trk_t       trk;
    byte_mask_t byte_en;
    line_data_t data;
  } hn_wb_wr_t;

  // Memory or snoop data. A merge writes only the bytes outside the
  // tracker's WriteUnique mask.
  typedef struct packed {
    logic       valid;
    trk_t       trk;
    logic       merge;
    line_data_t data;
  } hn_buf_wr_t;

  // One read of a tracker's line feeds GNT, MWR or both in the next cycle.
  typedef struct packed {
    logic          valid;
    trk_t          trk;
    logic          gnt;
    node_t         gnt_node;
    id_t           gnt_id;
    hn_gnt_state_e gnt_state;
    logic          gnt_error;
    logic          mwr;
    slot_t         mwr_slot;
    line_addr_t    mwr_line;
    logic          mwr_masked;  // WriteUnique without holder data: its own mask
  } hn_buf_rd_t;

  // MEMORY
  typedef struct packed {
    logic       valid;
    trk_t       trk;
    line_addr_t line_addr;
  } hn_mrd_req_t;

  // A write slot taken in the cycle of the line buffer read that feeds MWR
  typedef struct packed {
    logic       valid;
    slot_t      slot;
    line_addr_t line_addr;
    node_t      node;
    id_t        id;
    hn_op_e     op;
  } hn_slot_take_t;

  typedef struct packed {
    logic valid;
    trk_t trk;
    logic error;
  } hn_mem_done_t;

  // ERRORS
  // Sticky bits of REG_ERR_STATUS
  localparam int unsigned ERR_BIT_PROTOCOL = 0;
  localparam int unsigned ERR_BIT_DECODE = 1;
  localparam int unsigned ERR_BIT_NODE = 2;
  localparam int unsigned ERR_BIT_MEM_READ = 3;
  localparam int unsigned ERR_BIT_MEM_WRITE = 4;
  localparam int unsigned ERR_BITS = 5;

  typedef logic [ERR_BITS-1:0] err_bits_t;

  typedef struct packed {
    err_bits_t  bits;  // status bits to set, none for no event
    node_t      node;
    id_t        id;
    hn_op_e     op;
    line_addr_t line_addr;
  } hn_err_evt_t;

  // Error sources, lowest first into the capture when two meet in a cycle
  typedef enum int unsigned {
    ERR_SRC_PORTS,
    ERR_SRC_INGRESS,
    ERR_SRC_TRACKER,
    ERR_SRC_SNOOP,
    ERR_SRC_MEM,
    ERR_SRCS
  } hn_err_src_e;

  // COUNTER EVENTS
  typedef struct packed {
    logic lookup;
    logic sf_miss;
    logic back_inval;
    logic retry;
    logic reserve_timeout;
    logic stale_wb;
  } hn_cnt_evt_t;

  // REGISTER MAP
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [APB_ADDR_W-1:0] HN_REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] HN_REG_PARAM0 = 12'h004;
  localparam logic [APB_ADDR_W-1:0] HN_REG_PARAM1 = 12'h008;
  localparam logic [APB_ADDR_W-1:0] HN_REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] HN_REG_RESERVE_TIMEOUT = 12'h010;
  localparam logic [APB_ADDR_W-1:0] HN_REG_ERR_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] HN_REG_ERR_IRQ_EN = 12'h024;
  localparam logic [APB_ADDR_W-1:0] HN_REG_ERR_CAPTURE0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] HN_REG_ERR_CAPTURE1 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] HN_REG_ERR_CAPTURE2 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] HN_REG_NODE_MASK0 = 12'h040;  // eight words to 0x05C
  localparam logic [APB_ADDR_W-1:0] HN_REG_CNT_LOOKUPS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] HN_REG_CNT_SF_MISSES = 12'h084;
  localparam logic [APB_ADDR_W-1:0] HN_REG_CNT_BACK_INVALS = 12'h088;
  localparam logic [APB_ADDR_W-1:0] HN_REG_CNT_RETRIES = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] HN_REG_CNT_RESERVE_TIMEOUTS = 12'h090;
  localparam logic [APB_ADDR_W-1:0] HN_REG_CNT_STALE_WBS = 12'h094;

  localparam int unsigned NODE_MASK_WORDS = NODES / APB_DATA_W;

  localparam logic [APB_DATA_W-1:0] HN_ID_VALUE = 32'h484E_0001;

endpackage
