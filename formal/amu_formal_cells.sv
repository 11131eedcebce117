// Formal models of the ASAP7 clock gate and the line store macro.
module ICGx1_ASAP7_75t_R (
    input  logic ENA,
    input  logic SE,
    input  logic CLK,
    output logic GCLK
);

  logic enable_l;

  always_latch begin
    if (!CLK) begin
      enable_l = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_l;

endmodule

// With AMU_FORMAL_ZERO_LINES every read returns zero. The tasks that set it
// drive every operand and every granted line as zero, so the line store can
// hold nothing else.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

`ifndef AMU_FORMAL_ROWS
  `define AMU_FORMAL_ROWS 8
`endif

  localparam int unsigned ROWS = `AMU_FORMAL_ROWS;
  localparam int unsigned ROW_W = $clog2(ROWS);

  // Rows past ROWS are not modelled
  always_comb begin
    if (wen_in) begin
      write_row_modelled : assert ({1'b0, waddr_in} < 8'(ROWS));
    end
    if (ren_in) begin
      read_row_modelled : assert ({1'b0, raddr_in} < 8'(ROWS));
    end
  end

`ifdef AMU_FORMAL_ZERO_LINES
  assign rdata_out = '0;
`else
  logic [63:0] mem_q[ROWS];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in[ROW_W-1:0]] <= (mem_q[waddr_in[ROW_W-1:0]] & ~wmask_in)
          | (wdata_in & wmask_in);
    end
  end

  // Read data holds between reads. A read of the row being written returns the old data.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in[ROW_W-1:0]];
    end
  end
`endif

endmodule
