// Synchronous FIFO in flops with a combinational head
module rdd_fifo (
    clk,
    rst_n,
    clear,
    push,
    push_data,
    pop,
    pop_data,
    empty,
    full,
    count
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire [WIDTH-1:0] pop_data;
  output wire empty;
  output wire full;
  output wire [CNT_W-1:0] count;

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;

  wire wr_last = ({{(32 - PTR_W) {1'b0}}, wr_ptr_q} == DEPTH - 1);
  wire rd_last = ({{(32 - PTR_W) {1'b0}}, rd_ptr_q} == DEPTH - 1);
  wire do_pop = pop & (count_q != {CNT_W{1'b0}});
  wire do_push = push & ((count_q != FULL_COUNT) | do_pop);

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else if (clear) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= wr_last ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= rd_last ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (do_push & !do_pop) begin
        count_q <= count_q + 1'b1;
      end else if (do_pop & !do_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (do_push & !clear) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end

  assign pop_data = mem_q[rd_ptr_q];
  assign empty = (count_q == {CNT_W{1'b0}});
  assign full = (count_q == FULL_COUNT);
  assign count = count_q;

endmodule
