// Unit reset stage: asynchronous assertion, release one clock after rst_in_n rises
module rdd_rst_stage (
    clk,
    rst_in_n,
    rst_out_n
);

  input wire clk;
  input wire rst_in_n;
  output wire rst_out_n;

  reg rst_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      rst_q <= 1'b0;
    end else begin
      rst_q <= 1'b1;
    end
  end

  assign rst_out_n = rst_q;

endmodule
