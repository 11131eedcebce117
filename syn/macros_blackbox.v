// Blackbox of the ASAP7 register-file macro, for reading the design without its model.
(* blackbox *)
module fakeregfile_128x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
endmodule

// Blackbox of the ASAP7 integrated clock gate, for reading the design without the Liberty.
(* blackbox *)
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);
endmodule

// Blackbox of the ASAP7 one-port RAM macro, for reading the design without its model.
(* blackbox *)
module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);
endmodule
