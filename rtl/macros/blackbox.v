// ASAP7 memory macros as black boxes for elaboration and synthesis
(* blackbox *)
module fakeram7_128x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input clk;
  input ce_in;
  input we_in;
  input [6:0] addr_in;
  input [63:0] wd_in;
  output [63:0] rd_out;
endmodule

(* blackbox *)
module fakeregfile_64x64 (
    wclk,
    waddr_in,
    wdata_in,
    wen_in,
    wmask_in,
    rclk,
    raddr_in,
    ren_in,
    rdata_out
);
  input wclk;
  input [5:0] waddr_in;
  input [63:0] wdata_in;
  input wen_in;
  input [63:0] wmask_in;
  input rclk;
  input [5:0] raddr_in;
  input ren_in;
  output [63:0] rdata_out;
endmodule
