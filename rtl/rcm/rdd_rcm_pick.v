// Slot choice for one parity group in r2, taken from the heads of its two
// bank queues. A pair of same-parity lanes takes one slot from each bank
// while both queues hold one, and both from the same bank only when the
// other queue is empty. A lone lane takes the emptier bank.
module rdd_rcm_pick (
    want,
    count_lo,
    count_hi,
    head0_lo,
    head1_lo,
    head0_hi,
    head1_hi,
    prefer_hi,
    lane_hi,
    lane_row,
    pop_lo,
    pop_hi
);

  `include "rdd_defs.vh"

  parameter CNT_W = 4;

  input wire [1:0] want;
  input wire [CNT_W-1:0] count_lo;
  input wire [CNT_W-1:0] count_hi;
  input wire [RDD_ROW_W-1:0] head0_lo;
  input wire [RDD_ROW_W-1:0] head1_lo;
  input wire [RDD_ROW_W-1:0] head0_hi;
  input wire [RDD_ROW_W-1:0] head1_hi;
  input wire prefer_hi;
  output reg [1:0] lane_hi;
  output reg [2*RDD_ROW_W-1:0] lane_row;
  output reg [1:0] pop_lo;
  output reg [1:0] pop_hi;

  wire lo_empty;
  wire hi_empty;
  wire lone_hi;

  assign lo_empty = (count_lo == {CNT_W{1'b0}});
  assign hi_empty = (count_hi == {CNT_W{1'b0}});
  assign lone_hi  = lo_empty || (prefer_hi && !hi_empty);

  always @(*) begin
    lane_hi  = 2'b00;
    lane_row = {head0_lo, head0_lo};
    pop_lo   = 2'd0;
    pop_hi   = 2'd0;
    if (want == 2'b11) begin
      if (!lo_empty && !hi_empty) begin
        lane_hi  = 2'b10;
        lane_row = {head0_hi, head0_lo};
        pop_lo   = 2'd1;
        pop_hi   = 2'd1;
      end else if (hi_empty) begin
        lane_row = {head1_lo, head0_lo};
        pop_lo   = 2'd2;
      end else begin
        lane_hi  = 2'b11;
        lane_row = {head1_hi, head0_hi};
        pop_hi   = 2'd2;
      end
    end else if (want != 2'b00) begin
      lane_hi  = {lone_hi, lone_hi};
      lane_row = lone_hi ? {head0_hi, head0_hi} : {head0_lo, head0_lo};
      pop_lo   = lone_hi ? 2'd0 : 2'd1;
      pop_hi   = lone_hi ? 2'd1 : 2'd0;
    end
  end

endmodule
