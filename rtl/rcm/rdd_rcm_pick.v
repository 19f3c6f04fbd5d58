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
  wire [RDD_ROW_W-1:0] lone_row;
  reg [1:0] pair_hi;
  reg [2*RDD_ROW_W-1:0] pair_row;

  assign lo_empty = (count_lo == {CNT_W{1'b0}});
  assign hi_empty = (count_hi == {CNT_W{1'b0}});
  assign lone_hi  = lo_empty || (prefer_hi && !hi_empty);
  assign lone_row = lone_hi ? head0_hi : head0_lo;

  // Pair choice
  always @(*) begin
    if (!lo_empty && !hi_empty) begin
      pair_hi  = 2'b10;
      pair_row = {head0_hi, head0_lo};
    end else if (hi_empty) begin
      pair_hi  = 2'b00;
      pair_row = {head1_lo, head0_lo};
    end else begin
      pair_hi  = 2'b11;
      pair_row = {head1_hi, head0_hi};
    end
  end

  // The other lane's want arrives late from rdd_ivl, so it selects last
  // between the pair and the lone choice, both made from the queue state. A
  // lane that wants no slot gets whichever row, which is never used.
  always @(*) begin
    lane_hi[0] = want[1] ? pair_hi[0] : lone_hi;
    lane_hi[1] = want[0] ? pair_hi[1] : lone_hi;
    lane_row[0+:RDD_ROW_W] = want[1] ? pair_row[0+:RDD_ROW_W] : lone_row;
    lane_row[RDD_ROW_W+:RDD_ROW_W] = want[0] ? pair_row[RDD_ROW_W+:RDD_ROW_W] : lone_row;
  end

  // Pops
  always @(*) begin
    pop_lo = 2'd0;
    pop_hi = 2'd0;
    if (want == 2'b11) begin
      if (!lo_empty && !hi_empty) begin
        pop_lo = 2'd1;
        pop_hi = 2'd1;
      end else if (hi_empty) begin
        pop_lo = 2'd2;
      end else begin
        pop_hi = 2'd2;
      end
    end else if (want != 2'b00) begin
      pop_lo = lone_hi ? 2'd0 : 2'd1;
      pop_hi = lone_hi ? 2'd1 : 2'd0;
    end
  end

endmodule
