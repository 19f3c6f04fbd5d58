// Reset synchronizer: asynchronous assert, deassert after two clock edges
module rdd_rst_sync (
    clk,
    rst_async_n,
    rst_sync_n
);

  input wire clk;
  input wire rst_async_n;
  output wire rst_sync_n;

  reg [1:0] sync_q;

  always @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[1];

endmodule
