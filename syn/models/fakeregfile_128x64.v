// Gate-level simulation model of the ASAP7 fakeregfile_128x64 macro, with the pins of its Liberty view.
module fakeregfile_128x64 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input      [ 6:0] raddr_in,
    output reg [63:0] rdata_out,
    input             wen_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in
);

  reg [63:0] mem[0:127];
  integer word;

  // WRITE
  // An unknown enable or address corrupts what it might have written.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= mem[waddr_in] ^ (wmask_in & 64'bx);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < 128; word = word + 1) begin
        mem[word] <= 64'bx;
      end
    end
  end

  // READ
  // Output holds between reads. A read of the word being written returns the
  // old data.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 64'bx;
    end
  end

endmodule
