// Line lookup of one core's head read in the store buffer. The buffer answers
// from registers: in each cycle it compares the line the slot holds and the
// line the slot may load next with its entries as they stand in the next cycle,
// and this unit picks the answer for the line the slot took. A store retired in
// the cycle before is still in the record register, which the buffer only
// sees in this cycle, so its line is compared here.
module rdd_stg_lookup (
    clk,
    rst_n,
    rec_buffered,
    rec_line,
    line_load,
    line,
    vsb_keep_hit,
    vsb_next_hit,
    hit
);

  `include "rdd_defs.vh"

  input wire clk;
  input wire rst_n;
  // Per lane of the record register: a store that the buffer takes, and its line
  input wire [1:0] rec_buffered;
  input wire [2*RDD_LINE_W-1:0] rec_line;
  // The slot loads the next line at the end of this cycle
  input wire line_load;
  input wire [RDD_LINE_W-1:0] line;
  input wire vsb_keep_hit;
  input wire vsb_next_hit;
  output wire hit;

  reg line_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_load_q <= 1'b0;
    end else begin
      line_load_q <= line_load;
    end
  end

  wire rec_hit = (rec_buffered[0] & (rec_line[0+:RDD_LINE_W] == line)) |
      (rec_buffered[1] & (rec_line[RDD_LINE_W+:RDD_LINE_W] == line));

  assign hit = (line_load_q ? vsb_next_hit : vsb_keep_hit) | rec_hit;

endmodule
