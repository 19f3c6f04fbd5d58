// The staging unit's side of one line lookup, for the store buffer's unit tests
// It decodes the buffered stores of the record register and feeds them, with
// the slot's line and load, to rdd_stg_lookup, so a test checks the pair's hit
// against its model of the buffer. rec_on gates the records the way the buffer
// takes them (the checker's follow the mode of the cycle before).
module tb_vsb_lookup (
    clk,
    rst_n,
    rec_on,
    rec_r1,
    line_load,
    line,
    keep_hit,
    next_hit,
    hit
);

  `include "rdd_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rec_on;
  input logic [2*RDD_REC_W-1:0] rec_r1;
  input logic line_load;
  input logic [RDD_LINE_W-1:0] line;
  input logic keep_hit;
  input logic next_hit;
  output logic hit;

  logic [1:0] rec_buffered;
  logic [2*RDD_LINE_W-1:0] rec_line;

  for (genvar l = 0; l < 2; l++) begin : g_rec_lane
    wire [RDD_REC_W-1:0] rec = rec_r1[l*RDD_REC_W+:RDD_REC_W];
    assign rec_buffered[l] = rec_on && rec[RDD_REC_VALID_BIT] && rec[RDD_REC_STORE_BIT] &&
        !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_ATOMIC] && !rec[RDD_REC_FLAGS_LSB+RDD_FLAG_EXCL];
    assign rec_line[l*RDD_LINE_W+:RDD_LINE_W] = rec[RDD_REC_SADDR_LSB+RDD_LINE_LSB+:RDD_LINE_W];
  end

  rdd_stg_lookup u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .rec_buffered(rec_buffered),
      .rec_line(rec_line),
      .line_load(line_load),
      .line(line),
      .vsb_keep_hit(keep_hit),
      .vsb_next_hit(next_hit),
      .hit(hit)
  );

endmodule
