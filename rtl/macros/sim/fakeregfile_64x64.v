// Behavioral model of the ASAP7 fakeregfile_64x64 macro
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

  localparam WORDS = 64;
  localparam BITS = 64;
  localparam ADDR_W = 6;

  input wire wclk;
  input wire [ADDR_W-1:0] waddr_in;
  input wire [BITS-1:0] wdata_in;
  input wire wen_in;
  input wire [BITS-1:0] wmask_in;
  input wire rclk;
  input wire [ADDR_W-1:0] raddr_in;
  input wire ren_in;
  output reg [BITS-1:0] rdata_out;

  reg [BITS-1:0] mem[0:WORDS-1];

  // Enables and mask bits are active high. The read port holds its data
  // while ren_in is low, and a read of the word being written returns the
  // old contents.
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
