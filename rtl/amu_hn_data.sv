// Line buffers of the trackers, with the byte merge of WriteUnique data and the GNT and MWR reads.
module amu_hn_data
  import amu_hn_pkg::*;
#(
    // The top-level sizes shadow the package defaults on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned REQ_TRACKERS = amu_hn_pkg::REQ_TRACKERS,
    parameter int unsigned WB_TRACKERS  = amu_hn_pkg::WB_TRACKERS,
    parameter int unsigned BI_TRACKERS  = amu_hn_pkg::BI_TRACKERS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  hn_wb_wr_t    wb_wr_i,
    input  hn_buf_wr_t   mem_wr_i,
    output logic         mem_wr_ready_o,
    input  hn_buf_wr_t   snp_wr_i,
    output logic         snp_wr_ready_o,
    input  hn_buf_rd_t   rd_i,
    output logic         gnt_valid_o,
    output hn_gnt_flit_t gnt_flit_o,
    output logic         mwr_valid_o,
    output hn_mwr_flit_t mwr_flit_o
);

  `include "amu_assert.svh"

  localparam int unsigned TRACKERS = REQ_TRACKERS + WB_TRACKERS + BI_TRACKERS;
  localparam int unsigned LANE_W = 8;

  if (TRACKERS > MAX_TRACKERS) begin : g_size_check
    $error("amu_hn_data has more trackers than line buffers");
  end

  // WRITE ARBITRATION
  // WB data is never held. Memory and snoop data take turns when both wait.
  logic snp_first_q;
  logic mem_win;
  logic snp_win;

  assign mem_wr_ready_o = !wb_wr_i.valid && (!snp_wr_i.valid || !snp_first_q);
  assign snp_wr_ready_o = !wb_wr_i.valid && (!mem_wr_i.valid || snp_first_q);
  assign mem_win = mem_wr_i.valid && mem_wr_ready_o;
  assign snp_win = snp_wr_i.valid && snp_wr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_first_q <= 1'b0;
    end else if (mem_win) begin
      snp_first_q <= 1'b1;
    end else if (snp_win) begin
      snp_first_q <= 1'b0;
    end
  end

  // WRITEUNIQUE MASKS
  // The byte enables of a tracker's WB data stay with it as its WriteUnique
  // mask until its next WB data.
  byte_mask_t unique_mask_q                                                   [WB_TRACKERS];
  byte_mask_t merge_mask;  // mask of the tracker of the memory or snoop write
  byte_mask_t rd_mask;  // mask of the tracker being read
  trk_t       buf_trk;
  logic       buf_merge;
  line_data_t buf_data;

  assign buf_trk   = snp_win ? snp_wr_i.trk : mem_wr_i.trk;
  assign buf_merge = snp_win ? snp_wr_i.merge : mem_wr_i.merge;
  assign buf_data  = snp_win ? snp_wr_i.data : mem_wr_i.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < WB_TRACKERS; i++) begin
        unique_mask_q[i] <= '0;
      end
    end else if (wb_wr_i.valid) begin
      for (int i = 0; i < WB_TRACKERS; i++) begin
        if (wb_wr_i.trk == trk_t'(REQ_TRACKERS + i)) begin
          unique_mask_q[i] <= wb_wr_i.byte_en;
        end
      end
    end
  end

  always_comb begin
    merge_mask = '0;
    rd_mask    = '0;
    for (int i = 0; i < WB_TRACKERS; i++) begin
      if (buf_trk == trk_t'(REQ_TRACKERS + i)) begin
        merge_mask = unique_mask_q[i];
      end
      if (rd_i.trk == trk_t'(REQ_TRACKERS + i)) begin
        rd_mask = unique_mask_q[i];
      end
    end
  end

  // LINE BUFFER RAM
  logic       wr_en;
  trk_t       wr_trk;
  byte_mask_t wr_lane_en;
  line_data_t wr_data;
  line_data_t rd_data;

  always_comb begin
    wr_en      = wb_wr_i.valid || mem_win || snp_win;
    wr_trk     = buf_trk;
    wr_lane_en = buf_merge ? ~merge_mask : '1;
    wr_data    = buf_data;
    if (wb_wr_i.valid) begin
      wr_trk     = wb_wr_i.trk;
      wr_lane_en = wb_wr_i.byte_en;
      wr_data    = wb_wr_i.data;
    end
  end

  amu_ram_1r1w #(
      .DEPTH (MAX_TRACKERS),
      .WIDTH (LINE_W),
      .LANE_W(LANE_W)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (rd_i.valid),
      .rd_addr_i   (rd_i.trk),
      .rd_data_o   (rd_data),
      .wr_en_i     (wr_en),
      .wr_addr_i   (wr_trk),
      .wr_lane_en_i(wr_lane_en),
      .wr_data_i   (wr_data)
  );

  // READ HEADERS
  // Header fields are registered beside the RAM read, so both flits leave
  // from flops and the RAM's output in the cycle after the read.
  typedef struct packed {
    logic          gnt;
    node_t         gnt_node;
    id_t           gnt_id;
    hn_gnt_state_e gnt_state;
    logic          gnt_error;
    logic          mwr;
    slot_t         mwr_slot;
    line_addr_t    mwr_line;
    logic          mwr_masked;
    byte_mask_t    mask;
  } rd_head_t;

  logic     rd_valid_q;
  rd_head_t rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_q       <= '0;
    end else begin
      rd_valid_q <= rd_i.valid;
      if (rd_i.valid) begin
        rd_q <= '{
            gnt: rd_i.gnt,
            gnt_node: rd_i.gnt_node,
            gnt_id: rd_i.gnt_id,
            gnt_state: rd_i.gnt_state,
            gnt_error: rd_i.gnt_error,
            mwr: rd_i.mwr,
            mwr_slot: rd_i.mwr_slot,
            mwr_line: rd_i.mwr_line,
            mwr_masked: rd_i.mwr_masked,
            mask: rd_mask
        };
      end
    end
  end

  always_comb begin
    gnt_valid_o          = rd_valid_q && rd_q.gnt;
    gnt_flit_o.node      = rd_q.gnt_node;
    gnt_flit_o.id        = rd_q.gnt_id;
    gnt_flit_o.state     = rd_q.gnt_state;
    gnt_flit_o.error     = rd_q.gnt_error;
    gnt_flit_o.data      = rd_data;

    mwr_valid_o          = rd_valid_q && rd_q.mwr;
    mwr_flit_o.tag       = rd_q.mwr_slot;
    mwr_flit_o.line_addr = rd_q.mwr_line;
    mwr_flit_o.mask      = rd_q.mwr_masked ? rd_q.mask : '1;
    mwr_flit_o.data      = rd_data;
  end

  // ASSERTIONS
  function automatic logic is_wb_trk(trk_t trk);
    return (int'(trk) >= REQ_TRACKERS) && (int'(trk) < REQ_TRACKERS + WB_TRACKERS);
  endfunction

  `AMU_ASSERT_KNOWN(WbValidKnown, wb_wr_i.valid)
  `AMU_ASSERT_KNOWN(MemValidKnown, mem_wr_i.valid)
  `AMU_ASSERT_KNOWN(SnpValidKnown, snp_wr_i.valid)
  `AMU_ASSERT_KNOWN(ReadValidKnown, rd_i.valid)
  `AMU_ASSERT(WbFieldsKnown, wb_wr_i.valid |-> !$isunknown({wb_wr_i.trk, wb_wr_i.byte_en}))
  `AMU_ASSERT(MemFieldsKnown, mem_wr_i.valid |-> !$isunknown({mem_wr_i.trk, mem_wr_i.merge}))
  `AMU_ASSERT(SnpFieldsKnown, snp_wr_i.valid |-> !$isunknown({snp_wr_i.trk, snp_wr_i.merge}))
  `AMU_ASSERT(ReadFieldsKnown, rd_i.valid |-> !$isunknown(rd_i))

  `AMU_ASSERT(WbTrackerIsWb, wb_wr_i.valid |-> is_wb_trk(wb_wr_i.trk))
  `AMU_ASSERT(MemTrackerInRange, mem_wr_i.valid |-> int'(mem_wr_i.trk) < TRACKERS)
  `AMU_ASSERT(SnpTrackerInRange, snp_wr_i.valid |-> int'(snp_wr_i.trk) < TRACKERS)
  `AMU_ASSERT(ReadTrackerInRange, rd_i.valid |-> int'(rd_i.trk) < TRACKERS)
  `AMU_ASSERT(MergeOnlyWb, (mem_win || snp_win) && buf_merge |-> is_wb_trk(buf_trk))
  `AMU_ASSERT(MaskedOnlyWb, rd_i.valid && rd_i.mwr && rd_i.mwr_masked |-> is_wb_trk(rd_i.trk))
  `AMU_ASSERT(ReadFeedsFlit, rd_i.valid |-> rd_i.gnt || rd_i.mwr)

  `AMU_ASSERT(OneWritePerCycle, $onehot0({wb_wr_i.valid, mem_win, snp_win}))
  `AMU_ASSERT(MemHeldUntilReady, mem_wr_i.valid && !mem_wr_ready_o |=> mem_wr_i.valid && $stable
                                 (mem_wr_i.trk))
  `AMU_ASSERT(SnpHeldUntilReady, snp_wr_i.valid && !snp_wr_ready_o |=> snp_wr_i.valid && $stable
                                 (snp_wr_i.trk))

  `AMU_COVER(MemAndSnpMeet, mem_wr_i.valid && snp_wr_i.valid && !wb_wr_i.valid)
  `AMU_COVER(AllThreeMeet, mem_wr_i.valid && snp_wr_i.valid && wb_wr_i.valid)
  `AMU_COVER(MergeWrite, (mem_win || snp_win) && buf_merge)
  `AMU_COVER(GntAndMwrFromOneRead, gnt_valid_o && mwr_valid_o)
  `AMU_COVER(MaskedWrite, mwr_valid_o && rd_q.mwr_masked)

endmodule
