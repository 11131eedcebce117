// One-port RAM with a registered read and no write mask.
module amu_ram_1rw #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256,
    parameter bit FLOP_ARRAY = (DEPTH * WIDTH <= 4096)  // keep the array in flops
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     en_i,
    input  logic                     wr_i,       // write when set, else read
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    output logic [        WIDTH-1:0] rd_data_o
);

  `include "amu_assert.svh"

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_ARRAY_MAX_BITS = 4096;

`ifdef SYNTHESIS
  localparam bit UseMacro = !FLOP_ARRAY;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // PARAMETER CHECKS
  if (DEPTH < 2) begin : g_depth_check
    $error("amu_ram_1rw needs a depth of at least 2");
  end
  if (FLOP_ARRAY && DEPTH * WIDTH > FLOP_ARRAY_MAX_BITS) begin : g_flop_check
    $error("amu_ram_1rw flop array larger than 4,096 bits");
  end

  // BEHAVIOURAL ARRAY
  // Contents are not reset. The read data holds until the next read.
  if (!UseMacro) begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (en_i && wr_i) begin
        mem_q[addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !wr_i) begin
        rd_data_q <= mem_q[addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

`ifdef SYNTHESIS
  // MACRO TILES
  // Rows of 256 words and columns of 256 bits. A registered row select picks
  // the read data of the row that was read.
  if (UseMacro) begin : g_macro
    localparam int unsigned MACRO_DEPTH = 256;
    localparam int unsigned MACRO_ADDR_W = 8;
    localparam int unsigned MACRO_WIDTH = 256;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;

    logic [       ROW_W-1:0] row;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       PAD_W-1:0] wr_data_pad;
    logic [       PAD_W-1:0] rd_data_row [ROWS];
    logic [       ROW_W-1:0] rd_row_q;

    // Address split
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign row = addr_i[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row = '0;
      assign macro_addr = MACRO_ADDR_W'(addr_i);
    end

    assign wr_data_pad = PAD_W'(wr_data_i);

    for (genvar row_idx = 0; row_idx < ROWS; row_idx++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && (row == ROW_W'(row_idx))),
            .we_in  (wr_i),
            .addr_in(macro_addr),
            .wd_in  (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rd_data_row[row_idx][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_row_q <= '0;
      end else if (en_i && !wr_i) begin
        rd_row_q <= row;
      end
    end

    assign rd_data_o = rd_data_row[rd_row_q][WIDTH-1:0];
  end
`endif

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(EnKnown, en_i)
  `AMU_ASSERT(AccessKnown, en_i |-> !$isunknown({wr_i, addr_i}))
  `AMU_ASSERT(AddrInRange, en_i |-> ({1'b0, addr_i} < (ADDR_W + 1)'(DEPTH)))

endmodule
