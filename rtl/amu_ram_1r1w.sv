// Two-port RAM with a registered read and a write mask of equal lanes.
module amu_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned LANE_W = 16,
    parameter bit FLOP_ARRAY = 1'b0  // keep an array of 4,096 bits or less in flops
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [ WIDTH/LANE_W-1:0] wr_lane_en_i,
    input  logic [        WIDTH-1:0] wr_data_i
);

  `include "amu_assert.svh"

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LANES = WIDTH / LANE_W;
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;

`ifdef SYNTHESIS
  localparam bit UseMacro = !FLOP_ARRAY;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // PARAMETER CHECKS
  if (DEPTH < 2) begin : g_depth_check
    $error("amu_ram_1r1w needs a depth of at least 2");
  end
  if (LANES * LANE_W != WIDTH) begin : g_lane_check
    $error("amu_ram_1r1w width must be a whole number of lanes");
  end
  if (FLOP_ARRAY && DEPTH * WIDTH > FLOP_ARRAY_MAX_BITS) begin : g_flop_check
    $error("amu_ram_1r1w flop array larger than 4,096 bits");
  end

  // BEHAVIOURAL ARRAY
  // Contents are not reset. The read samples the array before the write of
  // the same edge lands, so a read of the address being written returns the
  // old data.
  if (!UseMacro) begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (wr_lane_en_i[lane]) begin
            mem_q[wr_addr_i][lane*LANE_W+:LANE_W] <= wr_data_i[lane*LANE_W+:LANE_W];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

`ifdef SYNTHESIS
  // MACRO TILES
  // Rows of 128 words and columns of 64 bits. A registered row select picks
  // the read data of the row that was read.
  if (UseMacro) begin : g_macro
    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_ADDR_W = 7;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;

    logic [       ROW_W-1:0] rd_row;
    logic [       ROW_W-1:0] wr_row;
    logic [MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [       PAD_W-1:0] wr_data_pad;
    logic [       PAD_W-1:0] wr_mask_pad;
    logic [       PAD_W-1:0] rd_data_row   [ROWS];
    logic [       ROW_W-1:0] rd_row_q;

    // Address split
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign rd_row = rd_addr_i[ADDR_W-1:MACRO_ADDR_W];
      assign wr_row = wr_addr_i[ADDR_W-1:MACRO_ADDR_W];
      assign rd_macro_addr = rd_addr_i[MACRO_ADDR_W-1:0];
      assign wr_macro_addr = wr_addr_i[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
      assign rd_macro_addr = MACRO_ADDR_W'(rd_addr_i);
      assign wr_macro_addr = MACRO_ADDR_W'(wr_addr_i);
    end

    // Bit mask from lane enables, padding never written
    for (genvar bit_idx = 0; bit_idx < PAD_W; bit_idx++) begin : g_mask
      if (bit_idx < WIDTH) begin : g_used
        assign wr_mask_pad[bit_idx] = wr_lane_en_i[bit_idx/LANE_W];
        assign wr_data_pad[bit_idx] = wr_data_i[bit_idx];
      end else begin : g_pad
        assign wr_mask_pad[bit_idx] = 1'b0;
        assign wr_data_pad[bit_idx] = 1'b0;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (rd_en_i && (rd_row == ROW_W'(row))),
            .raddr_in (rd_macro_addr),
            .rdata_out(rd_data_row[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (wr_en_i && (wr_row == ROW_W'(row))),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wr_mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_row_q <= '0;
      end else if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data_o = rd_data_row[rd_row_q][WIDTH-1:0];
  end
`endif

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(RdEnKnown, rd_en_i)
  `AMU_ASSERT_KNOWN(WrEnKnown, wr_en_i)
  `AMU_ASSERT(RdAddrKnown, rd_en_i |-> !$isunknown(rd_addr_i))
  `AMU_ASSERT(WrAddrKnown, wr_en_i |-> !$isunknown({wr_addr_i, wr_lane_en_i}))
  `AMU_ASSERT(RdAddrInRange, rd_en_i |-> ({1'b0, rd_addr_i} < (ADDR_W + 1)'(DEPTH)))
  `AMU_ASSERT(WrAddrInRange, wr_en_i |-> ({1'b0, wr_addr_i} < (ADDR_W + 1)'(DEPTH)))

endmodule
