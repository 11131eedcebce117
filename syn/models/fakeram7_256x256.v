// Gate-level simulation model of the ASAP7 fakeram7_256x256 macro, with the pins of its Liberty view.
module fakeram7_256x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] mem[0:255];
  integer word;

  // WRITE
  // An unknown enable or address corrupts what it might have written.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= 256'bx;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (word = 0; word < 256; word = word + 1) begin
        mem[word] <= 256'bx;
      end
    end
  end

  // READ
  // Output holds between reads and through writes.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= ^addr_in === 1'bx ? 256'bx : mem[addr_in];
    end else if (ce_in !== 1'b0 && we_in !== 1'b1) begin
      rd_out <= 256'bx;
    end
  end

endmodule
